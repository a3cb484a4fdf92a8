`include "smg_assert.svh"

module smg_ecc_enc
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input  word_t data_i,
    output ecc_t  check_o
);

  assign check_o = ecc_encode(data_i);

  `SMG_ASSERT_STATIC(ZeroCodesZero_A, ecc_encode('0) == '0)

endmodule
