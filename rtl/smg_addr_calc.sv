`include "smg_assert.svh"

module smg_addr_calc
  import smg_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  addr_mode_e mode_i,
    input  word_t      imm_offset_i,
    input  word_t      pointer_i,
    input  word_t      modifier_i,
    input  word_t      base_i,
    input  word_t      length_i,
    output word_t      addr_o,
    output word_t      addr_up_o,
    output logic       ptr_update_o,
    output word_t      ptr_next_o
);

  function automatic word_t bit_reverse(word_t value);
    word_t reversed;
    for (int i = 0; i < XLEN; i++) reversed[i] = value[XLEN-1-i];
    return reversed;
  endfunction

  word_t modifier;
  word_t stepped;
  word_t stepped_down;
  word_t stepped_up;
  word_t wrapped;
  logic [XLEN:0] step_sum;
  logic [XLEN:0] end_sum;
  logic [XLEN:0] end_diff;
  logic [XLEN:0] base_diff;
  logic past_end;
  logic before_base;
  word_t reversed;
  logic reg_modifier;
  logic offset_mode;

  assign reg_modifier = mode_i inside {AM_POST_REG, AM_CIRC_REG, AM_BITREV_REG, AM_OFFS_REG};
  assign offset_mode  = mode_i inside {AM_OFFS_IMM, AM_OFFS_REG};
  // immediate offsets count halfwords
  assign modifier     = reg_modifier ? modifier_i : (imm_offset_i << 1);

  // The address needs one add at most. The circular candidates and the compares against base
  // + length and base are each one carry-save step and one add, and only the pointer update
  // waits for the compares.
  assign step_sum     = {1'b0, pointer_i} + {1'b0, modifier};
  assign stepped      = step_sum[XLEN-1:0];
  assign reversed     = bit_reverse(bit_reverse(pointer_i) + bit_reverse(modifier));

  logic [XLEN:0] pm_base_sum, pm_base_carry, pm_end_sum, pm_end_carry;
  word_t pm_len_sum, pm_len_carry, pm_neg_len_sum, pm_neg_len_carry;

  // p + m - b, then - l, over 33 bits; each negation adds its one in a free carry bit
  always_comb begin
    logic [XLEN:0] p33, m33, nb33, nl33;
    p33 = {1'b0, pointer_i};
    m33 = {1'b0, modifier};
    nb33 = ~{1'b0, base_i};
    nl33 = ~{1'b0, length_i};
    pm_base_sum = p33 ^ m33 ^ nb33;
    pm_base_carry = {
      ((p33[XLEN-1:0] & m33[XLEN-1:0]) | (p33[XLEN-1:0] & nb33[XLEN-1:0]) |
                      (m33[XLEN-1:0] & nb33[XLEN-1:0])),
      1'b1
    };
    pm_end_sum = pm_base_sum ^ pm_base_carry ^ nl33;
    pm_end_carry = {
      ((pm_base_sum[XLEN-1:0] & pm_base_carry[XLEN-1:0]) |
                     (pm_base_sum[XLEN-1:0] & nl33[XLEN-1:0]) |
                     (pm_base_carry[XLEN-1:0] & nl33[XLEN-1:0])),
      1'b1
    };
  end

  // p + m + l and p + m - l over 32 bits
  always_comb begin
    word_t nl;
    nl = ~length_i;
    pm_len_sum = pointer_i ^ modifier ^ length_i;
    pm_len_carry = {
      ((pointer_i[XLEN-2:0] & modifier[XLEN-2:0]) |
                     (pointer_i[XLEN-2:0] & length_i[XLEN-2:0]) |
                     (modifier[XLEN-2:0] & length_i[XLEN-2:0])),
      1'b0
    };
    pm_neg_len_sum = pointer_i ^ modifier ^ nl;
    pm_neg_len_carry = {
      ((pointer_i[XLEN-2:0] & modifier[XLEN-2:0]) |
                         (pointer_i[XLEN-2:0] & nl[XLEN-2:0]) |
                         (modifier[XLEN-2:0] & nl[XLEN-2:0])),
      1'b1
    };
  end

  assign stepped_up   = pm_len_sum + pm_len_carry;
  assign stepped_down = pm_neg_len_sum + pm_neg_len_carry;

  // The compares take the sign of the 33-bit differences, corrected by the carries out of the
  // two 32-bit sums, instead of comparing the sums.
  assign end_sum      = {1'b0, base_i} + {1'b0, length_i};
  assign end_diff     = pm_end_sum + pm_end_carry;
  assign base_diff    = pm_base_sum + pm_base_carry;
  assign past_end     = !(end_diff[XLEN] ^ step_sum[XLEN] ^ end_sum[XLEN]);
  assign before_base  = base_diff[XLEN] ^ step_sum[XLEN];

  always_comb begin
    if (past_end) wrapped = stepped_down;
    else if (before_base) wrapped = stepped_up;
    else wrapped = stepped;
  end

  // pointer update
  assign ptr_update_o = mode_i inside {AM_POST_IMM, AM_POST_REG, AM_CIRC_IMM, AM_CIRC_REG,
                                       AM_BITREV_REG};

  always_comb begin
    unique case (mode_i)
      AM_CIRC_IMM, AM_CIRC_REG: ptr_next_o = wrapped;
      AM_BITREV_REG:            ptr_next_o = reversed;
      default:                  ptr_next_o = stepped;
    endcase
  end

  assign addr_o = offset_mode ? stepped : pointer_i;

  // The address plus 32 gives the load-store unit the row of the even half without an
  // increment behind the address. It is one carry-save step and one add beside the address.
  word_t offset, up_sum, up_carry;

  assign offset = offset_mode ? modifier : '0;

  always_comb begin
    word_t c32;
    c32 = word_t'(32);
    up_sum = pointer_i ^ offset ^ c32;
    up_carry = {
      ((pointer_i[XLEN-2:0] & offset[XLEN-2:0]) | (pointer_i[XLEN-2:0] & c32[XLEN-2:0]) |
                 (offset[XLEN-2:0] & c32[XLEN-2:0])),
      1'b0
    };
  end

  assign addr_up_o = up_sum + up_carry;

  `SMG_ASSERT(ModeLegal_A, valid_i |-> mode_i != 3'd7)
  `SMG_ASSERT(AddressKnown_A, valid_i |-> !$isunknown(addr_o))
  `SMG_ASSERT(AddressUp_A, valid_i |-> addr_up_o == addr_o + word_t'(32))

endmodule
