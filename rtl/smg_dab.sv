`include "smg_assert.svh"

module smg_dab
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input row_idx_t [1:0] base_i,  // rows of the load that looks up, each less inc_i
    input logic [1:0] inc_i,
    output logic [1:0] hit_o,  // [odd]
    input logic [1:0] fill_i,  // rows of the lookup read for this DAB, granted now
    input logic [1:0] rvalid_i,
    input row_data_t [1:0] rdata_i,
    input hb_write_t [HALF_BANKS-1:0] last_write_i,  // write grants of the last cycle
    output row_data_t [1:0] data_o
);

  logic [1:0] valid, keep_q, fill_d1_q, fill_d2_q;
  row_idx_t [1:0] tag, tag_q, want_q, want;
  row_idx_t [1:0] tag_less, tag_less_q, want_less_q, want_less;
  row_data_t [1:0] data_q;
  logic [1:0] cleared;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    hb_write_t wr;

    // The lookup row comes as a base and an increment, and each tag is also kept less one,
    // so that the compare needs no adder behind the address.
    assign want[s] = base_i[s] + row_idx_t'(inc_i[s]);
    assign want_less[s] = inc_i[s] ? base_i[s] : base_i[s] - row_idx_t'(1);

    // A fill and a write granted in the last cycle are applied here rather than before the
    // registers, because both grants come late. A write to the held row clears it, and the
    // tag it is compared with changed only if the same cycle filled, which then wins.
    assign tag[s] = fill_d1_q[s] ? want_q[s] : tag_q[s];
    assign tag_less[s] = fill_d1_q[s] ? want_less_q[s] : tag_less_q[s];
    assign wr = last_write_i[hb_of(tag[s], s[0])];
    assign cleared[s] = wr.valid && (wr.row == tag[s][HB_ROW_AW-1:0]);
    assign valid[s] = fill_d1_q[s] || (keep_q[s] && !cleared[s]);
    assign hit_o[s] = valid[s] && (inc_i[s] ? tag_less[s] == base_i[s] : tag[s] == base_i[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        keep_q[s]    <= 1'b0;
        fill_d1_q[s] <= 1'b0;
        fill_d2_q[s] <= 1'b0;
      end else begin
        keep_q[s]    <= valid[s];
        fill_d1_q[s] <= fill_i[s];
        fill_d2_q[s] <= fill_d1_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      want_q[s]      <= want[s];
      want_less_q[s] <= want_less[s];
      tag_q[s]       <= tag[s];
      tag_less_q[s]  <= tag_less[s];
      if (fill_d2_q[s] && rvalid_i[s]) data_q[s] <= rdata_i[s];
    end

    `SMG_ASSERT(FillDataArrive_A, fill_d2_q[s] |-> rvalid_i[s])
    `SMG_ASSERT(TagLessOne_A, keep_q[s] || fill_d1_q[s] |-> tag_less[s] + row_idx_t'(1) == tag[s])
  end

  assign data_o = data_q;

endmodule
