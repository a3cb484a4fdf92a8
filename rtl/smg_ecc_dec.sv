`include "smg_assert.svh"

module smg_ecc_dec
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input  logic  en_i,
    input  word_t data_i,
    input  ecc_t  check_i,
    output word_t data_o,
    output ecc_t  check_o,
    output ecc_t  syn_o,
    output logic  ce_o,
    output logic  ue_o
);

  ecc_dec_t dec;

  assign dec     = ecc_decode(data_i, check_i, en_i);
  assign data_o  = dec.data;
  assign check_o = dec.check;
  assign syn_o   = dec.syn;
  assign ce_o    = dec.ce;
  assign ue_o    = dec.ue;

  // every data column has weight three and no two are equal, so a single flip is never
  // taken for another and a double flip never looks single
  function automatic logic columns_ok();
    for (int i = 0; i < XLEN; i++) begin
      if ($countones(ECC_COL[i]) != 3) return 1'b0;
      for (int k = 0; k < i; k++) if (ECC_COL[i] == ECC_COL[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  `SMG_ASSERT_STATIC(HsiaoColumns_A, columns_ok())

endmodule
