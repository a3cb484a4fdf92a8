module tb_core_dcctl #(
    parameter bit DCACHE_EN = 1'b1
);
  import smg_pkg::*;
  import tb_enc_pkg::*;

  localparam word_t BOOT = 32'h0008_0200;
  localparam word_t LAST_LINE = BOOT + 'h50;
  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned MTS_LINES = 8;

  // CORE_ID of a two-block build with FP and the instruction cache
  localparam word_t CORE_ID = {28'd0, DCACHE_EN, 1'b0, 1'b1, 1'b1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dbg_rst_n = 1'b0;
  always #5 clk = ~clk;

  axi_req_t axi_m_req;
  axi_rsp_t axi_m_rsp;
  axi_req_t axi_s_req;
  axi_rsp_t axi_s_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic halted, idle;

  smg_core #(
      .DCACHE_EN(DCACHE_EN)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dbg_rst_ni (dbg_rst_n),
      .boot_addr_i(BOOT),
      .irq_i      ('0),
      .axi_m_req_o(axi_m_req),
      .axi_m_rsp_i(axi_m_rsp),
      .axi_s_req_i(axi_s_req),
      .axi_s_rsp_o(axi_s_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .halted_o   (halted),
      .idle_o     (idle)
  );

  task automatic put(word_t addr, logic [31:0] w);
    int byte_off;
    byte_off = addr - PTCM_BASE;
    dut.u_imem.u_ptcm.u_ram.mem_q[byte_off/32][32*((byte_off%32)/4)+:32] = w;
  endtask

  // MTS lines of DCCTL: the value written, and EN and the invalidate pulse that the write leaves
  typedef struct {
    word_t pc;
    word_t value;
    bit    en;
    bit    inv;
  } mts_line_t;

  mts_line_t mts_lines[MTS_LINES];

  function automatic int mts_index(word_t pc);
    for (int i = 0; i < MTS_LINES; i++) if (mts_lines[i].pc == pc) return i;
    return -1;
  endfunction

  task automatic load_program();
    for (int r = 0; r < PTCM_ROWS; r++) dut.u_imem.u_ptcm.u_ram.mem_q[r] = '0;
    mts_lines = '{
        '{BOOT + 'h1C, 32'd1, 1'b1, 1'b1},
        '{BOOT + 'h24, 32'd1, 1'b1, 1'b0},
        '{BOOT + 'h28, 32'd3, 1'b1, 1'b1},
        '{BOOT + 'h30, 32'd2, 1'b0, 1'b1},
        '{BOOT + 'h38, 32'd0, 1'b0, 1'b0},
        '{BOOT + 'h3C, 32'h7FC, 1'b0, 1'b0},
        '{BOOT + 'h44, 32'd3, 1'b1, 1'b1},
        '{BOOT + 'h4C, 32'd0, 1'b0, 1'b0}
    };
    if (!DCACHE_EN) begin
      foreach (mts_lines[i]) begin
        mts_lines[i].en  = 1'b0;
        mts_lines[i].inv = 1'b0;
      end
    end

    // reset values and the values to write
    put(BOOT + 'h00, mfs(1, SR_CORE_ID));
    put(BOOT + 'h04, mfs(2, SR_DCCTL));
    put(BOOT + 'h08, agu_i(0, 12, 10, 0, 1));
    put(BOOT + 'h0C, agu_i(0, 12, 11, 0, 2));
    put(BOOT + 'h10, agu_i(0, 12, 12, 0, 3));
    put(BOOT + 'h14, agu_i(0, 12, 13, 0, 0));
    put(BOOT + 'h18, agu_i(0, 12, 14, 0, 'h7FC));

    // EN set while clear, set again, INV with EN, INV clearing EN
    put(BOOT + 'h1C, mts(SR_DCCTL, 10));
    put(BOOT + 'h20, mfs(3, SR_DCCTL));
    put(BOOT + 'h24, mts(SR_DCCTL, 10));
    put(BOOT + 'h28, mts(SR_DCCTL, 12));
    put(BOOT + 'h2C, mfs(4, SR_DCCTL));
    put(BOOT + 'h30, mts(SR_DCCTL, 11));
    put(BOOT + 'h34, mfs(5, SR_DCCTL));

    // zero and reserved bits only, then INV and EN together from clear
    put(BOOT + 'h38, mts(SR_DCCTL, 13));
    put(BOOT + 'h3C, mts(SR_DCCTL, 14));
    put(BOOT + 'h40, mfs(6, SR_DCCTL));
    put(BOOT + 'h44, mts(SR_DCCTL, 12));
    put(BOOT + 'h48, mfs(7, SR_DCCTL));

    // clear EN again and read the refill counter, which nothing has moved
    put(BOOT + 'h4C, mts(SR_DCCTL, 13));
    put(LAST_LINE, mfs(8, SR_DC_REFILL));
    put(LAST_LINE + 4, seq(11, 'hFF));
  endtask

  word_t j_seen[32];
  bit done;
  int passed, failed, pulses, listed;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // The record of a line shows in the cycle after it commits, which is also the cycle of the
  // invalidate pulse, and EN holds the value written from then on.
  always @(posedge clk) begin
    commit_rec_t r;
    int m;
    bit inv_expected, dcctl_listed;
    word_t dcctl_value;
    r = dut.u_commit.rec_o;
    if (rst_n && !done) begin
      m = (r.valid && r.kind == REC_COMMIT) ? mts_index(r.pc) : -1;
      inv_expected = m >= 0 && mts_lines[m].inv;
      pulses += int'(dut.dc_inv);
      check(dut.dc_inv === inv_expected, $sformatf(
            "invalidate %b beside the record of %h, expected %b", dut.dc_inv, r.pc, inv_expected));
      if (m >= 0) begin
        check(dut.dc_en === mts_lines[m].en, $sformatf(
              "EN %b after the MTS at %h, expected %b", dut.dc_en, r.pc, mts_lines[m].en));
      end
      if (r.valid && r.kind == REC_COMMIT) begin
        dcctl_listed = 1'b0;
        dcctl_value  = '0;
        for (int s = 0; s < COMMIT_WR_SLOTS; s++) begin
          rf_wr_t w;
          w = r.wr[s];
          if (!w.valid) continue;
          for (int k = 0; k < int'(w.count); k++) begin
            if (w.file == RF_J) j_seen[w.index+k] = w.data[k];
          end
          if (w.file == RF_SYS && w.index == SR_DCCTL) begin
            dcctl_listed = 1'b1;
            dcctl_value  = w.data[0];
          end
        end
        if (m >= 0 && DCACHE_EN) begin
          listed++;
          check(dcctl_listed && dcctl_value == (mts_lines[m].value & 32'h1), $sformatf(
                "MTS at %h listed %b with %h, written %h",
                r.pc,
                dcctl_listed,
                dcctl_value,
                mts_lines[m].value
                ));
        end else begin
          check(!dcctl_listed, $sformatf("line at %h lists DCCTL", r.pc));
        end
      end else if (r.valid && r.kind == REC_EXCEPTION) begin
        check(r.pc == LAST_LINE + 4 && r.detail == 8'hFF, $sformatf(
              "exception at %h detail %h", r.pc, r.detail));
        done = 1'b1;
      end
    end
  end

  initial begin
    int cycles;
    passed = 0;
    failed = 0;
    pulses = 0;
    listed = 0;
    done   = 1'b0;
    foreach (j_seen[i]) j_seen[i] = 32'hDEAD_BEEF;
    axi_m_rsp = '0;
    axi_s_req = '0;
    apb_req   = '0;
    load_program();
    repeat (4) @(negedge clk);
    dbg_rst_n = 1'b1;
    rst_n = 1'b1;
    cycles = 0;
    while (!done && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end

    check(done, "the final trap ended the program");
    check(j_seen[1] == CORE_ID, $sformatf("CORE_ID reads %h, expected %h", j_seen[1], CORE_ID));
    check(j_seen[2] == 32'd0, $sformatf("DCCTL reads %h after reset", j_seen[2]));
    check(j_seen[3] == 32'(DCACHE_EN), $sformatf("DCCTL reads %h after EN set", j_seen[3]));
    check(j_seen[4] == 32'(DCACHE_EN), $sformatf("DCCTL reads %h after INV with EN", j_seen[4]));
    check(j_seen[5] == 32'd0, $sformatf("DCCTL reads %h after INV without EN", j_seen[5]));
    check(j_seen[6] == 32'd0, $sformatf("DCCTL reads %h after reserved bits", j_seen[6]));
    check(j_seen[7] == 32'(DCACHE_EN), $sformatf("DCCTL reads %h after INV and EN", j_seen[7]));
    check(j_seen[8] == 32'd0, $sformatf("DC_REFILL reads %h without refills", j_seen[8]));
    check(pulses == (DCACHE_EN ? 4 : 0), $sformatf("%0d invalidate pulses", pulses));
    check(listed == (DCACHE_EN ? MTS_LINES : 0), $sformatf("%0d MTS of DCCTL listed", listed));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core DCCTL test failed");
    $finish;
  end

endmodule
