module smg_cover_points_b4
  import smg_pkg::*;
  import smg_ctrl_pkg::*;
  import smg_mem_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             de_valid_i,
    input logic                             de_ready_i,
    input logic                             de_fault_i,
    input slot_dec_t    [LINE_MAX-1:0]      slot_i,
    input logic         [LINE_MAX-1:0]      slot_valid_i,
    input logic         [LINE_MAX-1:0][1:0] pair_field_i,
    input logic                             is_issue_i,
    input dec_line_t                        is_line_i,
    input logic                             flush_i,
    input logic         [         1:0]      e4_valid_i,
    input mem_acc_t     [         1:0]      e4_acc_i,
    input ld_data_t     [         1:0]      e4_ld_i,
    input ld_data_t     [         1:0]      e4_ld_pair1_i,
    input fault_t       [         1:0]      e4_fault_i,
    input logic                             halted_i,
    input dbg_reg_req_t [         1:0]      dbg_reg_req_i
);

  // what a legal line with PAIR holds, by row of the pair-field table
  typedef struct packed {
    logic       compute_one;
    logic       compute_both;
    logic       movxy_one;
    logic       movxy_both;
    logic       movp_one;
    logic       movp_both;
    logic       movp_exchange;
    logic [3:0] load_one;
    logic [3:0] load_both;
    logic [2:0] store_one;
    logic       addr_route;
    logic       field_zero;
  } pair_line_t;

  pair_line_t de_pair;
  pair_line_t is_pair_q;
  pair_line_t issued;

  always_comb begin
    slot_dec_t s;
    logic      one;
    logic      both;
    logic      move;

    de_pair = '0;
    s = '0;
    one = 1'b0;
    both = 1'b0;
    move = 1'b0;
    if (slot_valid_i[0] && slot_i[0].is_pair && !de_fault_i) begin
      for (int k = 1; k < LINE_MAX; k++) begin
        s    = slot_i[k];
        one  = slot_valid_i[k] && pair_field_i[k] == 2'd1;
        both = slot_valid_i[k] && pair_field_i[k] == 2'd2;
        move = s.is_alu && s.alu.op inside {ALU_MOVXY, ALU_MOVP};

        if ((s.is_alu && !move) || s.is_shf || s.is_mac) begin
          de_pair.compute_one |= one;
          de_pair.compute_both |= both;
        end
        if (s.is_alu && s.alu.op == ALU_MOVXY) begin
          de_pair.movxy_one |= one;
          de_pair.movxy_both |= both;
        end
        if (s.is_alu && s.alu.op == ALU_MOVP) begin
          de_pair.movp_one |= one;
          de_pair.movp_both |= both;
          de_pair.movp_exchange |= both && s.blocks == 4'b1111;
        end

        if (s.is_mem && !s.mem.store && s.mem.route <= ROUTE_BCAST) begin
          de_pair.load_one[s.mem.route[1:0]] |= one;
          de_pair.load_both[s.mem.route[1:0]] |= both;
        end
        if (s.is_mem && s.mem.store && s.mem.route <= ROUTE_SPLIT) begin
          de_pair.store_one[s.mem.route[1:0]] |= one;
        end
        if (s.is_mem && s.mem.route inside {ROUTE_J, ROUTE_K}) begin
          de_pair.addr_route |= slot_valid_i[k];
        end

        if (s.is_seq || s.is_agu || s.immx) begin
          de_pair.field_zero |= slot_valid_i[k] && pair_field_i[k] == 2'd0;
        end
      end
    end
  end

  // follow the line through the IS register as dispatch holds it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) is_pair_q <= '0;
    else if (de_ready_i && de_valid_i) is_pair_q <= de_pair;
  end

  assign issued = is_issue_i ? is_pair_q : '0;

  PairComputeOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.compute_one);
  PairComputeBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.compute_both);
  PairMovxyOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.movxy_one);
  PairMovxyBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.movxy_both);
  PairMovpOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.movp_one);
  PairMovpBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.movp_both);
  MovpExchange_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.movp_exchange);

  PairLoadXOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_one[0]);
  PairLoadXBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_both[0]);
  PairLoadYOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_one[1]);
  PairLoadYBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_both[1]);
  PairLoadSplitOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_one[2]);
  PairLoadSplitBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_both[2]);
  PairLoadBcastOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_one[3]);
  PairLoadBcastBoth_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.load_both[3]);

  PairStoreXOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.store_one[0]);
  PairStoreYOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.store_one[1]);
  PairStoreSplitOne_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.store_one[2]);
  PairAddrRoute_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.addr_route);
  PairFieldZero_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued.field_zero);

  // a quarter load in E4 that fills the load registers of both pairs
  logic [1:0] quarter_quad;
  logic [1:0] quarter_octet;

  for (genvar p = 0; p < 2; p++) begin : g_quarter
    logic quarter;

    assign quarter = e4_valid_i[p] && !e4_acc_i[p].store && e4_acc_i[p].route == ROUTE_QUARTER &&
        !e4_fault_i[p].valid && e4_ld_i[p].valid && e4_ld_pair1_i[p].valid;
    assign quarter_quad[p] = quarter && e4_acc_i[p].n == SZ_QUAD;
    assign quarter_octet[p] = quarter && e4_acc_i[p].n == SZ_OCTET;
  end

  QuarterQuadBothPairs_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |quarter_quad);
  QuarterOctetBothPairs_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |quarter_octet);

  // a BR on ZF or WF in the line issued right after the compare that writes the flag
  logic [1:0] compare;
  logic [1:0] compare_q;
  logic [1:0] branch;

  for (genvar b = 0; b < 2; b++) begin : g_compare
    alu_dec_t alu;
    mac_dec_t mac;
    logic     alu_compare;
    logic     mac_compare;

    assign alu = is_line_i.pair1.alu[b];
    assign mac = is_line_i.pair1.mac[b];
    assign alu_compare = alu_is_cmp(alu.op);
    assign mac_compare = mac_writes_flags(mac.op);
    assign compare[b] = (alu.valid && alu_compare) || (mac.valid && mac_compare);
    assign branch[b] = is_line_i.seq.valid && is_line_i.seq.op == SEQ_BR &&
        is_line_i.seq.cond_pair && is_line_i.seq.cond[3:2] == 2'(b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) compare_q <= '0;
    else if (flush_i) compare_q <= '0;
    else if (is_issue_i) compare_q <= compare;
  end

  BranchZfAfterCompare_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_issue_i && branch[0] && compare_q[0]);
  BranchWfAfterCompare_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_issue_i && branch[1] && compare_q[1]);

  // 16-bit MACs on all four blocks in lines issued on consecutive cycles
  logic [3:0] mac_on;
  logic       mac_all_q;

  for (genvar b = 0; b < 4; b++) begin : g_mac
    mac_dec_t mac;

    assign mac = line_mac(is_line_i, b);
    assign mac_on[b] = mac.valid && !is_fp_op(mac.op) && !mac_acc_read(mac.op);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mac_all_q <= 1'b0;
    else mac_all_q <= is_issue_i && &mac_on;
  end

  MacFourBlocksBackToBack_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) is_issue_i && &mac_on && mac_all_q);

  // register access of Z and W through the debug port while halted
  logic pair1_read;
  logic pair1_write;

  assign pair1_read  = halted_i && dbg_reg_req_i[1].valid && !dbg_reg_req_i[1].write;
  assign pair1_write = halted_i && dbg_reg_req_i[1].valid && dbg_reg_req_i[1].write;

  DebugReadZ_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair1_read && dbg_reg_req_i[1].file == DREG_X);
  DebugWriteZ_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair1_write && dbg_reg_req_i[1].file == DREG_X);
  DebugReadW_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair1_read && dbg_reg_req_i[1].file == DREG_Y);
  DebugWriteW_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair1_write && dbg_reg_req_i[1].file == DREG_Y);

endmodule

bind smg_core smg_cover_points_b4 u_cover_points_b4 (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .de_valid_i   (de_line.valid),
    .de_ready_i   (de_ready),
    .de_fault_i   (de_dec.illegal || de_dec.fetch_err),
    .slot_i       (u_decode.slot),
    .slot_valid_i (u_decode.slot_valid),
    .pair_field_i (u_decode.pair_field),
    .is_issue_i   (is_issue),
    .is_line_i    (is_line),
    .flush_i      (flush),
    .e4_valid_i   (u_lsu.e4_valid_q),
    .e4_acc_i     (u_lsu.e4_acc_q),
    .e4_ld_i      (e4_ld),
    .e4_ld_pair1_i(e4_ld_pair1),
    .e4_fault_i   (e4_fault),
    .halted_i     (halted),
    .dbg_reg_req_i(dbg_reg_req)
);
