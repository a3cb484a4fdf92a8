`include "smg_assert.svh"

module smg_dab
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic from_e2_i,  // the load that looks up waits in E2
    input row_idx_t [1:0] e1_idx_i,  // rows of the load in E1
    input row_idx_t [1:0] e2_idx_i,  // rows of the load waiting in E2
    output logic [1:0] hit_o,  // [odd]
    input logic [1:0] fill_i,  // rows of idx_i read for this DAB, granted now
    input logic [1:0] rvalid_i,
    input row_data_t [1:0] rdata_i,
    input row_chk_t [1:0] rchk_i,
    input hb_write_t [HALF_BANKS-1:0] last_write_i,  // write grants of the last cycle
    input logic drop_i,
    output row_data_t [1:0] data_o,
    output row_chk_t [1:0] check_o
);

  logic [1:0] valid, keep_q, fill_d1_q, fill_d2_q;
  row_idx_t [1:0] tag, tag_q, want_q;
  row_data_t [1:0] data_q;
  row_chk_t [1:0] check_q;
  logic [1:0] cleared;
  row_idx_t [1:0] want;

  assign want = from_e2_i ? e2_idx_i : e1_idx_i;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    hb_write_t wr;

    // A fill and a write granted in the last cycle are applied here rather than before the
    // registers, because both grants come late. A write to the held row clears it, and the
    // tag it is compared with changed only if the same cycle filled, which then wins.
    assign tag[s] = fill_d1_q[s] ? want_q[s] : tag_q[s];
    assign wr = last_write_i[hb_of(tag[s], s[0])];
    assign cleared[s] = wr.valid && (wr.row == tag[s][HB_ROW_AW-1:0]);
    assign valid[s] = fill_d1_q[s] || (keep_q[s] && !cleared[s]);
    // both rows are compared, so that the stage select follows the compare
    assign hit_o[s] = valid[s] && (from_e2_i ? tag[s] == e2_idx_i[s] : tag[s] == e1_idx_i[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        keep_q[s]    <= 1'b0;
        fill_d1_q[s] <= 1'b0;
        fill_d2_q[s] <= 1'b0;
      end else begin
        keep_q[s]    <= valid[s] && !drop_i;
        fill_d1_q[s] <= fill_i[s];
        fill_d2_q[s] <= fill_d1_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      want_q[s] <= want[s];
      tag_q[s]  <= tag[s];
      // rows are kept raw, so that every use is decoded with the EN of its own cycle
      if (fill_d2_q[s] && rvalid_i[s]) begin
        data_q[s]  <= rdata_i[s];
        check_q[s] <= rchk_i[s];
      end
    end

    `SMG_ASSERT(FillDataArrive_A, fill_d2_q[s] |-> rvalid_i[s])
    `SMG_ASSERT(DropEmpties_A, drop_i |=> !keep_q[s])
  end

  assign data_o  = data_q;
  assign check_o = check_q;

endmodule
