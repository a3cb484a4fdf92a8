`timescale 1ns / 1ps

module tb_ecc_codec #(
    parameter int unsigned RANDOM_ENCODES = 5000,
    parameter int unsigned RANDOM_FLIP_WORDS = 200
);
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned DATA_BITS = 32;
  localparam int unsigned CHECK_BITS = 7;
  localparam int unsigned CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam int unsigned SYNDROMES = 1 << CHECK_BITS;
  localparam int unsigned DOUBLE_FLIPS = CODE_BITS * (CODE_BITS - 1) / 2;

  // parity-check columns of the data bits, bit 0 first
  localparam logic [CHECK_BITS-1:0] COLUMN[DATA_BITS] = '{
      7'h07,
      7'h0B,
      7'h0D,
      7'h0E,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1A,
      7'h1C,
      7'h23,
      7'h25,
      7'h29,
      7'h2A,
      7'h2C,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4A,
      7'h4C,
      7'h51,
      7'h52,
      7'h54,
      7'h62,
      7'h64,
      7'h68,
      7'h70
  };

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [CHECK_BITS-1:0] check_t;

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL: %s", what);
    end
  endtask

  // devices under test
  data_t  enc_data;
  check_t enc_check;

  logic   dec_en;
  data_t  dec_data_in;
  check_t dec_check_in;
  data_t  dec_data;
  check_t dec_check;
  check_t dec_syn;
  logic   dec_ce;
  logic   dec_ue;

  smg_ecc_enc u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  smg_ecc_dec u_dec (
      .en_i   (dec_en),
      .data_i (dec_data_in),
      .check_i(dec_check_in),
      .data_o (dec_data),
      .check_o(dec_check),
      .syn_o  (dec_syn),
      .ce_o   (dec_ce),
      .ue_o   (dec_ue)
  );

  // reference code
  function automatic check_t encode(data_t data);
    check_t result = '0;
    for (int i = 0; i < DATA_BITS; i++) if (data[i]) result ^= COLUMN[i];
    return result;
  endfunction

  // column of code bit b: data bits 0..31, then check bits 0..6
  function automatic check_t code_column(int unsigned bit_index);
    if (bit_index < DATA_BITS) return COLUMN[bit_index];
    return check_t'(1 << (bit_index - DATA_BITS));
  endfunction

  function automatic logic [CODE_BITS-1:0] flip_mask(int unsigned bit_index);
    return {{(CODE_BITS - 1) {1'b0}}, 1'b1} << bit_index;
  endfunction

  // cases checked, by kind
  int unsigned encodes = 0;
  int unsigned cleans = 0;
  int unsigned singles = 0;
  int unsigned doubles = 0;
  int unsigned disabled = 0;
  int unsigned syndrome_sweeps = 0;
  int unsigned correctable_syndromes = 0;
  int unsigned uncorrectable_syndromes = 0;

  task automatic check_encode(input data_t data);
    enc_data = data;
    #1;
    check(enc_check === encode(data), $sformatf(
          "encode %08h: check bits %02h, expected %02h", data, enc_check, encode(data)));
    encodes++;
  endtask

  // decode a stored (data, check) and compare every output
  task automatic check_decode(input logic en, input data_t stored_data, input check_t stored_check,
                              input data_t want_data, input check_t want_check, input bit want_ce,
                              input bit want_ue, input string what);
    check_t want_syn;
    dec_en = en;
    dec_data_in = stored_data;
    dec_check_in = stored_check;
    #1;
    want_syn = encode(stored_data) ^ stored_check;
    check(
        dec_data === want_data && dec_check === want_check && dec_ce === want_ce &&
            dec_ue === want_ue && (!en || dec_syn === want_syn),
        $sformatf(
        "%s, en %0b, stored %08h/%02h: got %08h/%02h syn %02h ce %b ue %b, expected %08h/%02h syn %02h ce %0b ue %0b",
        what,
        en,
        stored_data,
        stored_check,
        dec_data,
        dec_check,
        dec_syn,
        dec_ce,
        dec_ue,
        want_data,
        want_check,
        want_syn,
        want_ce,
        want_ue
        ));
  endtask

  // every single and double flip of the 39 bits, with and without EN, and every syndrome
  task automatic check_flips(input data_t data);
    check_t code_check = encode(data);
    logic [CODE_BITS-1:0] word = {code_check, data};
    logic [CODE_BITS-1:0] flipped;

    check_decode(1'b1, data, code_check, data, code_check, 1'b0, 1'b0, "clean");
    check_decode(1'b0, data, code_check, data, code_check, 1'b0, 1'b0, "clean");
    cleans += 2;

    for (int unsigned b = 0; b < CODE_BITS; b++) begin
      flipped = word ^ flip_mask(b);
      check_decode(1'b1, flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS], data, code_check,
                   1'b1, 1'b0, $sformatf("single flip of bit %0d", b));
      check(dec_syn === code_column(b), $sformatf(
            "single flip of bit %0d of %08h: syndrome %02h, expected column %02h",
            b,
            data,
            dec_syn,
            code_column(
                b
            )
            ));
      singles++;
      check_decode(1'b0, flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS],
                   flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS], 1'b0, 1'b0, $sformatf(
                   "single flip of bit %0d", b));
      disabled++;
    end

    for (int unsigned a = 0; a < CODE_BITS; a++) begin
      for (int unsigned b = a + 1; b < CODE_BITS; b++) begin
        flipped = word ^ flip_mask(a) ^ flip_mask(b);
        check_decode(1'b1, flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS],
                     flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS], 1'b0, 1'b1, $sformatf(
                     "double flip of bits %0d and %0d", a, b));
        doubles++;
        check_decode(1'b0, flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS],
                     flipped[DATA_BITS-1:0], flipped[CODE_BITS-1:DATA_BITS], 1'b0, 1'b0, $sformatf(
                     "double flip of bits %0d and %0d", a, b));
        disabled++;
      end
    end

    // all 128 syndromes through the check bits: odd weight matching no column is a UE too
    for (int unsigned s = 0; s < SYNDROMES; s++) begin
      int column = -1;
      for (int unsigned b = 0; b < CODE_BITS; b++) if (code_column(b) == check_t'(s)) column = b;
      if (s == 0) begin
        check_decode(1'b1, data, code_check, data, code_check, 1'b0, 1'b0, "syndrome 00");
        correctable_syndromes++;
      end else if (column >= 0) begin
        flipped = word ^ flip_mask(column);
        check_decode(1'b1, data, code_check ^ check_t'(s), flipped[DATA_BITS-1:0],
                     flipped[CODE_BITS-1:DATA_BITS] ^ check_t'(s), 1'b1, 1'b0, $sformatf(
                     "syndrome %02h", s));
        correctable_syndromes++;
      end else begin
        check_decode(1'b1, data, code_check ^ check_t'(s), data, code_check ^ check_t'(s), 1'b0,
                     1'b1, $sformatf("syndrome %02h", s));
        uncorrectable_syndromes++;
      end
      syndrome_sweeps++;
    end
  endtask

  // the reference table itself: 32 distinct weight-3 columns, none of the three left out
  task automatic check_table();
    for (int i = 0; i < DATA_BITS; i++) begin
      check($countones(COLUMN[i]) == 3, $sformatf("column %0d is not of weight 3", i));
      check(COLUMN[i] != 7'h26 && COLUMN[i] != 7'h58 && COLUMN[i] != 7'h61, $sformatf(
            "column %0d is one of the unused values", i));
      if (i > 0) check(COLUMN[i] > COLUMN[i-1], $sformatf("column %0d out of order", i));
    end
  endtask

  initial begin
    int unsigned flip_words;
    data_t data;

    {enc_data, dec_en, dec_data_in, dec_check_in} = '0;
    check_table();

    // fixed points of the code
    check_encode(32'h0000_0000);
    check(enc_check === 7'h00, "code of 0 is 0");
    check_encode(32'hFFFF_FFFF);
    check(enc_check === 7'h60, "code of all ones is 60");

    // encoder on random words, and each data bit alone
    for (int i = 0; i < DATA_BITS; i++) check_encode(data_t'(1) << i);
    for (int unsigned n = 0; n < RANDOM_ENCODES; n++) check_encode($urandom());

    // decoder around 0, all ones and random words
    check_flips(32'h0000_0000);
    check_flips(32'hFFFF_FFFF);
    flip_words = 2;
    for (int unsigned n = 0; n < RANDOM_FLIP_WORDS; n++) begin
      data = $urandom();
      check_encode(data);
      check_flips(data);
      flip_words++;
    end

    $display(
        "encodes %0d, flipped words %0d: clean %0d, single flips %0d, double flips %0d, EN clear %0d, syndromes %0d (%0d correctable, %0d uncorrectable)",
        encodes, flip_words, cleans, singles, doubles, disabled, syndrome_sweeps,
        correctable_syndromes, uncorrectable_syndromes);

    // the run counts only if it reached every case it should
    check(encodes == 2 + DATA_BITS + RANDOM_ENCODES + RANDOM_FLIP_WORDS, "encode cases");
    check(
        flip_words == 2 + RANDOM_FLIP_WORDS && singles == flip_words * CODE_BITS &&
            doubles == flip_words * DOUBLE_FLIPS && cleans == flip_words * 2 &&
            disabled == flip_words * (CODE_BITS + DOUBLE_FLIPS) &&
            syndrome_sweeps == flip_words * SYNDROMES,
        "flip cases");
    check(correctable_syndromes == flip_words * 40 && uncorrectable_syndromes == flip_words * 88,
          "40 clean or correctable and 88 uncorrectable syndromes");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ecc_codec failed");
    $finish;
  end

endmodule
