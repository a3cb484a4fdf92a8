`include "smg_assert.svh"

module smg_lsu
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter word_t DMEM_ADDR = smg_pkg::DMEM_BASE,
    parameter word_t PTCM_ADDR = smg_pkg::PTCM_BASE,
    parameter int unsigned DMEM_ROWS = smg_pkg::HB_ROWS,
    parameter int unsigned BLOCKS = 2,
    parameter bit DCACHE_EN = 1'b1,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned DCACHE_SETS = smg_pkg::DCACHE_SETS,
    parameter word_t DEVICE_BASE = smg_pkg::DEVICE_BASE
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  pipe_ctrl_t                          ctrl_i,
    input  ecc_ctrl_t                           ecc_ctrl_i,
    input  logic                                sweep_wait_i,
    input  logic                                is_issue_i,
    input  mem_pair_t    [           1:0]       is_mem_pair_i,
    input  mem_dec_t     [           1:0]       e1_mem_i,
    input  word_t        [           1:0]       e1_addr_i,
    input  word_t        [           1:0]       e1_addr_up_i,
    input  vec_t         [           1:0]       e1_st_x_i,
    input  vec_t         [           1:0]       e1_st_y_i,
    input  vec_t         [           1:0]       e1_st_z_i,
    input  vec_t         [           1:0]       e1_st_w_i,
    input  vec_t         [           1:0]       e1_st_ag_i,
    output logic                                e2_wait_o,
    output logic         [           1:0]       e2_uncached_o,
    output logic         [           1:0]       e2_external_o,
    output fault_t       [           1:0]       e4_fault_o,
    // load results of block pair 0 and 1, each with the route within its pair
    output ld_data_t     [           1:0]       e4_ld_o,
    output ld_data_t     [           1:0]       e4_ld_pair1_o,
    output ld_data_t     [           1:0]       e4_ld_next_o,
`ifndef SYNTHESIS
    output st_rec_t      [           1:0]       e4_st_o,
`endif
    input  logic                                e4_unc_go_i,
    input  logic                                e4_exc_i,
    input  logic                                dc_en_i,
    input  logic                                dc_inv_i,
    output logic                                perf_refill_o,
    output logic                                freeze_o,
    output logic                                sq_empty_o,
    input  logic         [           1:0][31:0] wp_lo_i,
    input  logic         [           1:0][31:0] wp_hi_i,
    input  logic         [           1:0]       wp_en_i,
    input  logic         [           1:0]       wp_on_load_i,
    input  logic         [           1:0]       wp_on_store_i,
    input  logic         [           1:0]       wp_fault_i,
    output logic         [           1:0]       e4_wp_halt_o,
    input  dbg_mem_req_t                        dbg_req_i,
    output logic                                dbg_gnt_o,
    output dbg_mem_rsp_t                        dbg_rsp_o,
    output unc_req_t                            unc_req_o,
    input  logic                                unc_gnt_i,
    input  unc_rsp_t                            unc_rsp_i,
    output logic                                perf_bank_dma_o,
    output port_req_t    [           1:0]       dmem_port_req_o,
    input  hb_vec_t      [           1:0]       dmem_port_gnt_i,
    input  row_data_t    [           1:0][ 1:0] dmem_port_rdata_i,
    input  row_chk_t     [           1:0][ 1:0] dmem_port_rchk_i,
    input  logic         [           1:0][ 1:0] dmem_port_rvalid_i,
    input  logic                                dmem_port_lost_dma_i,
    output sq_req_t                             dmem_sq_req_o,
    output logic                                dmem_sq_urgent_o,
    input  hb_vec_t                             dmem_sq_gnt_i,
    input  hb_write_t    [HALF_BANKS-1:0]       dmem_hb_write_i,
    input  row_pair_t                           dma_rows_i,
    output logic                                dma_overlap_o,
    output ecc_evt_t     [           2:0]       ecc_evt_o,
    output ecc_rep_t                            ecc_rep_o
);

  // e1 decode, and the fault causes of the access in E2

  mem_acc_t [1:0] e1_acc, e2_acc_q, e2_acc;
  row_pair_t [1:0] e1_rows;
  vec_t [1:0] e1_st, st_x, st_y;
  logic [1:0] e2_side;
  logic e2_two_side;
  logic [1:0][1:0] e3_pair, e4_pair;

  // A line with two bus accesses that have side effects makes neither, and port 1 reports it.
  // Cached loads have none.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e2_side[p] = e2_acc_q[p].valid && e2_acc_q[p].ext &&
                   !(e2_acc_q[p].cached && !e2_acc_q[p].store);
    end
  end

  assign e2_two_side = &e2_side;

  for (genvar p = 0; p < 2; p++) begin : g_port
    smg_lsu_port #(
        .PORT     (1'(p)),
        .DMEM_ADDR(DMEM_ADDR),
        .PTCM_ADDR(PTCM_ADDR),
        .DMEM_ROWS(DMEM_ROWS),
        .DCACHE_EN(DCACHE_EN),
        .DEV_ADDR (DEVICE_BASE)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .mem_i        (e1_mem_i[p]),
        .addr_i       (e1_addr_i[p]),
        .addr_up_i    (e1_addr_up_i[p]),
        .st_x_i       (st_x[p]),
        .st_y_i       (st_y[p]),
        .st_ag_i      (e1_st_ag_i[p]),
        .dc_en_i      (dc_en_i),
        .acc_o        (e1_acc[p]),
        .rows_o       (e1_rows[p]),
        .st_data_o    (e1_st[p]),
        .e2_acc_i     (e2_acc_q[p]),
        .e2_two_side_i(p == 1 && e2_two_side),
        .wp_lo_i      (wp_lo_i),
        .wp_hi_i      (wp_hi_i),
        .wp_en_i      (wp_en_i),
        .wp_on_load_i (wp_on_load_i),
        .wp_on_store_i(wp_on_store_i),
        .wp_fault_i   (wp_fault_i),
        .e2_acc_o     (e2_acc[p])
    );
  end

  // stage registers

  mem_acc_t [1:0] e3_acc_q, e4_acc_q;
  vec_t [1:0] e4_data_pair1_q;
  row_pair_t [1:0] e2_rows_q;
  vec_t [1:0] e2_st_q, e3_st_q;
  logic [1:0] e2_valid_q, e3_valid_q, e4_valid_q;
  logic [1:0] e2_done_q;
  logic [1:0][1:0] e2_hit_q, e3_hit_q;
  logic e2_wait_q, e2_wait_d;
  logic e3_first_q;
  logic [1:0] e3_mem_first_q, e3_cache_first_q;

  logic active, from_e2;
  logic e1_line, e2_line;

  assign active  = !ctrl_i.freeze;
  assign from_e2 = e2_wait_q;
  assign e1_line = e1_acc[0].valid || e1_acc[1].valid;
  assign e2_line = e2_valid_q[0] || e2_valid_q[1];

  // half-bank requests of the line in E1, or of the line waiting in E2. A line in E1 asks
  // before its overlap check is done, to keep that check off the arbitration path; a waiting
  // line asks only once its overlap has cleared.


  mem_acc_t  [1:0] r_acc;
  row_pair_t [1:0] r_rows;
  logic [1:0] r_done, r_load, r_need, r_ok, r_gnt_all, r_overlap;
  logic [1:0][1:0] r_hit, r_read;
  logic [1:0][1:0] dab_hit;
  row_data_t [1:0][1:0] dab_data;
  row_chk_t [1:0][1:0] dab_check;
  logic [1:0] pipe_overlap, sq_overlap;
  port_req_t [1:0] pipe_req;
  logic dbg_port_req;
  port_req_t dbg_req_rows;

  logic [1:0] c_need, c_gnt, c_overlap;

  // From an INIT write until every half-bank has started its sweep, a load makes no request and
  // waits as if overlapped, and the DABs drop their rows. The arbiter of each half-bank then
  // holds the loads until its sweep ends.
  logic sweep_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_wait_q <= 1'b0;
    else sweep_wait_q <= sweep_wait_i;
  end

  `SMG_ASSERT(NoLoadInSweepWait_A, sweep_wait_q |-> (pipe_req[0].hb | pipe_req[1].hb) == '0)

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      r_acc[p]  = from_e2 ? e2_acc_q[p] : e1_acc[p];
      r_rows[p] = from_e2 ? e2_rows_q[p] : e1_rows[p];
      r_done[p] = from_e2 && e2_done_q[p];
      r_load[p] = r_acc[p].load;
      r_need[p] = r_load[p] && !r_done[p] && active && !(from_e2 && r_overlap[p]) && !sweep_wait_q;
      c_need[p] = r_acc[p].cached && !r_done[p] && active && !(from_e2 && c_overlap[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      r_hit[p] = r_acc[p].dab ? dab_hit[p] : 2'b00;
      r_read[p] = {r_rows[p].odd && !r_hit[p][1], r_rows[p].even && !r_hit[p][0]};

      pipe_req[p] = '0;
      pipe_req[p].even_row = r_rows[p].even_idx[HB_ROW_AW-1:0];
      pipe_req[p].odd_row = r_rows[p].odd_idx[HB_ROW_AW-1:0];
      if (r_need[p] && r_read[p][0]) pipe_req[p].hb[hb_of(r_rows[p].even_idx, 1'b0)] = 1'b1;
      if (r_need[p] && r_read[p][1]) pipe_req[p].hb[hb_of(r_rows[p].odd_idx, 1'b1)] = 1'b1;
    end
  end

  always_comb begin
    dmem_port_req_o = pipe_req;
    if (dbg_port_req) dmem_port_req_o[0] = dbg_req_rows;
  end

  // loads against older stores still in the pipeline
  function automatic logic store_hits(logic valid, logic store, logic dmem, row_pair_t st_rows,
                                      row_pair_t ld_rows);
    return valid && store && dmem && rows_overlap(st_rows, ld_rows);
  endfunction

  row_pair_t [1:0] e3_rows_q, e4_rows_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pipe_overlap[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (!from_e2 && store_hits(
                e2_valid_q[s], e2_acc_q[s].store, e2_acc_q[s].dmem, e2_rows_q[s], r_rows[p]
            ))
          pipe_overlap[p] = 1'b1;
        if (store_hits(e3_valid_q[s], e3_acc_q[s].store, e3_acc_q[s].dmem, e3_rows_q[s], r_rows[p]))
          pipe_overlap[p] = 1'b1;
        if (store_hits(e4_valid_q[s], e4_acc_q[s].store, e4_acc_q[s].dmem, e4_rows_q[s], r_rows[p]))
          pipe_overlap[p] = 1'b1;
      end
      r_overlap[p] = pipe_overlap[p] || sq_overlap[p] || sweep_wait_q;
    end
  end

  // cached loads against older external stores of the same line
  typedef logic [XLEN-1:DC_LINE_W] line_t;

  function automatic logic line_hits(logic valid, logic store, logic ext, line_t st_line,
                                     line_t ld_line);
    return valid && store && ext && st_line == ld_line;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      c_overlap[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (!from_e2 && line_hits(
                e2_valid_q[s],
                e2_acc_q[s].store,
                e2_acc_q[s].ext,
                e2_acc_q[s].addr[XLEN-1:DC_LINE_W],
                r_acc[p].addr[XLEN-1:DC_LINE_W]
            ))
          c_overlap[p] = 1'b1;
        if (line_hits(
                e3_valid_q[s],
                e3_acc_q[s].store,
                e3_acc_q[s].ext,
                e3_acc_q[s].addr[XLEN-1:DC_LINE_W],
                r_acc[p].addr[XLEN-1:DC_LINE_W]
            ))
          c_overlap[p] = 1'b1;
        if (line_hits(
                e4_valid_q[s],
                e4_acc_q[s].store,
                e4_acc_q[s].ext,
                e4_acc_q[s].addr[XLEN-1:DC_LINE_W],
                r_acc[p].addr[XLEN-1:DC_LINE_W]
            ))
          c_overlap[p] = 1'b1;
      end
      if (r_acc[p].store) c_overlap[p] = 1'b0;
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      r_gnt_all[p] = (dmem_port_gnt_i[p] & pipe_req[p].hb) == pipe_req[p].hb;
      if (r_acc[p].cached) r_ok[p] = r_done[p] || (active && c_gnt[p] && !c_overlap[p]);
      else r_ok[p] = !r_load[p] || r_done[p] || (active && r_gnt_all[p] && !r_overlap[p]);
    end
  end

  always_comb begin
    e2_wait_d = e2_wait_q;
    if (active) begin
      if (from_e2) begin
        e2_wait_d = e2_line && !ctrl_i.kill[1] && !(&r_ok);
      end else begin
        e2_wait_d = e1_line && !ctrl_i.kill[0] && !(&r_ok);
      end
    end
  end

  // alignment buffers

  localparam hb_vec_t HB_EVEN = hb_vec_t'({(HALF_BANKS / 2) {2'b01}});

  hb_vec_t last_write_valid_q;
  row_t [HALF_BANKS-1:0] last_write_row_q;
  hb_write_t [HALF_BANKS-1:0] last_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_write_valid_q <= '0;
    else for (int h = 0; h < HALF_BANKS; h++) last_write_valid_q[h] <= dmem_hb_write_i[h].valid;
  end

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < HALF_BANKS; h++) last_write_row_q[h] <= dmem_hb_write_i[h].row;
  end

  always_comb begin
    for (int h = 0; h < HALF_BANKS; h++) begin
      last_write[h].valid = last_write_valid_q[h];
      last_write[h].row   = last_write_row_q[h];
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_dab
    logic [1:0] fill;
    hb_vec_t granted;

    // The request holds at most one even and one odd half bank, so no index mux on the grant.
    // A grant answers the port's own request unless debug holds port 0.
    assign granted = (r_acc[p].dab && !(p == 0 && dbg_port_req)) ? dmem_port_gnt_i[p] : '0;
    assign fill[0] = |(granted & HB_EVEN);
    assign fill[1] = |(granted & ~HB_EVEN);

    smg_dab u_dab (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .from_e2_i   (from_e2),
        .e1_idx_i    ({e1_rows[p].odd_idx, e1_rows[p].even_idx}),
        .e2_idx_i    ({e2_rows_q[p].odd_idx, e2_rows_q[p].even_idx}),
        .hit_o       (dab_hit[p]),
        .fill_i      (fill),
        .rvalid_i    (dmem_port_rvalid_i[p]),
        .rdata_i     (dmem_port_rdata_i[p]),
        .rchk_i      (dmem_port_rchk_i[p]),
        .last_write_i(last_write),
        .drop_i      (sweep_wait_q),
        .data_o      (dab_data[p]),
        .check_o     (dab_check[p])
    );
  end

  // e2, e3 and e4 registers

  logic [1:0] e4_valid_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_wait_q <= 1'b0;
      e3_first_q <= 1'b0;
      e3_mem_first_q <= '0;
      e3_cache_first_q <= '0;
      e2_done_q <= '0;
      e2_valid_q <= '0;
      e3_valid_q <= '0;
      e4_valid_q <= '0;
    end else begin
      e2_wait_q <= e2_wait_d;
      e3_first_q <= 1'b0;
      e3_mem_first_q <= '0;
      e3_cache_first_q <= '0;
      if (active) begin
        for (int p = 0; p < 2; p++) begin
          if (from_e2) begin
            if (ctrl_i.kill[1]) e2_valid_q[p] <= 1'b0;
            e2_done_q[p] <= r_ok[p] && !ctrl_i.kill[1];
          end else begin
            e2_valid_q[p] <= e1_acc[p].valid && !ctrl_i.kill[0];
            e2_done_q[p]  <= r_ok[p];
          end
          e3_valid_q[p] <= e2_valid_q[p] && !from_e2 && !ctrl_i.kill[1];
          e4_valid_q[p] <= e4_valid_next[p];
        end
        e3_first_q <= !from_e2 && !ctrl_i.kill[1] && e2_line;
        for (int p = 0; p < 2; p++) begin
          e3_mem_first_q[p]   <= !from_e2 && !ctrl_i.kill[1] && e2_line && !e2_acc_q[p].cached;
          e3_cache_first_q[p] <= !from_e2 && !ctrl_i.kill[1] && e2_line && e2_acc_q[p].cached;
        end
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_stage
    assign e4_valid_next[p] = e3_valid_q[p] && !ctrl_i.kill[2];

    always_ff @(posedge clk_i) begin
      if (active) begin
        if (!from_e2) begin
          e2_acc_q[p]  <= e1_acc[p];
          e2_rows_q[p] <= e1_rows[p];
          e2_st_q[p]   <= e1_st[p];
          e2_hit_q[p]  <= r_hit[p];
        end else if (r_ok[p] && !e2_done_q[p]) begin
          e2_hit_q[p] <= r_hit[p];
        end
        if (!from_e2) begin
          e3_acc_q[p]  <= e2_acc[p];
          e3_rows_q[p] <= e2_rows_q[p];
          e3_st_q[p]   <= e2_st_q[p];
          e3_hit_q[p]  <= e2_hit_q[p];
        end
        e4_acc_q[p]  <= e3_acc_q[p];
        e4_rows_q[p] <= e3_rows_q[p];
      end
    end
  end

  // The pair field of each access follows it from E1 to E4, and a store takes its words from
  // the pair it names.
  if (BLOCKS == 4) begin : g_pair
    logic [1:0][1:0] e1_pair_q, e2_pair_q, e3_pair_q, e4_pair_q;

    always_ff @(posedge clk_i) begin
      if (!ctrl_i.freeze && !ctrl_i.e2_wait && is_issue_i) begin
        e1_pair_q <= {is_mem_pair_i[1].pair, is_mem_pair_i[0].pair};
      end
      if (active) begin
        if (!from_e2) begin
          e2_pair_q <= e1_pair_q;
          e3_pair_q <= e2_pair_q;
        end
        e4_pair_q <= e3_pair_q;
      end
    end

    for (genvar p = 0; p < 2; p++) begin : g_store
      assign st_x[p] = e1_pair_q[p][0] ? e1_st_z_i[p] : e1_st_x_i[p];
      assign st_y[p] = e1_pair_q[p][0] ? e1_st_w_i[p] : e1_st_y_i[p];
    end

    assign e3_pair = e3_pair_q;
    assign e4_pair = e4_pair_q;
  end else begin : g_one_pair
    logic unused_pair;

    assign st_x = e1_st_x_i;
    assign st_y = e1_st_y_i;
    assign e3_pair = '0;
    assign e4_pair = '0;
    assign unused_pair = ^{is_issue_i, is_mem_pair_i, e1_st_z_i, e1_st_w_i};
  end

  // data cache

  logic dc_reread, dc_reread_valid;
  word_t [1:0] dc_reread_addr;
  logic [1:0] dc_reread_ports;
  dc_look_t [1:0] dc_reread_look;
  row_data_t [1:0] dc_reread_row;
  row_data_t [1:0] dc_e3_row;
  dc_look_t [1:0] e4_look;
  logic dc_fill, dc_update, dc_update_ok, dc_update_way;
  logic [1:0] dc_e3_cached, dc_fill_other;
  word_t dc_fill_addr, dc_update_addr;
  wmask_t dc_update_mask;
  logic [1:0] dc_touch, dc_touch_way;
  word_t [1:0] dc_touch_addr;

  // e3 load data

  // what a load found in the words it uses, word k counted from the start of the row of its
  // address
  typedef struct packed {
    logic       ce;
    logic       ue;
    logic [3:0] word;     // lowest UE word, else lowest CE word
    ecc_t       syn;
    logic [3:0] ce_word;  // lowest CE word, for the repair
  } load_ecc_t;

  function automatic logic [3:0] lowest(logic [2*ROW_WORDS-1:0] flags);
    logic [3:0] k;
    k = '0;
    for (int i = 2 * ROW_WORDS - 1; i >= 0; i--) begin
      if (flags[i]) k = 4'(i);
    end
    return k;
  endfunction

  row_data_t [1:0][1:0] rows_q;
  row_chk_t  [1:0][1:0] rows_check_q;
  vec_t [1:0] e3_result, e3_hold_q, e3_data, dc_result;
  load_ecc_t [1:0] e3_ecc_now, e3_ecc, e3_ecc_hold_q;
  row_chk_t [1:0][1:0] check_fixed;

  for (genvar p = 0; p < 2; p++) begin : g_align
    row_data_t [1:0] row, row_fixed;
    row_chk_t [1:0] row_check;
    wmask_t [1:0] row_ce, row_ue, row_used;
    ecc_t [1:0][ROW_WORDS-1:0] row_syn;
    row_data_t first, second;
    logic [2*ROW_WORDS-1:0] ce_order, ue_order;
    ecc_t [2*ROW_WORDS-1:0] syn_order;
    logic checked;

    for (genvar s = 0; s < 2; s++) begin : g_half
      assign row[s] = e3_hit_q[p][s] ? dab_data[p][s] :
                      dmem_port_rvalid_i[p][s] ? dmem_port_rdata_i[p][s] : rows_q[p][s];
      assign row_check[s] = e3_hit_q[p][s] ? dab_check[p][s] :
                            dmem_port_rvalid_i[p][s] ? dmem_port_rchk_i[p][s] : rows_check_q[p][s];

      // read data that arrive while their line still waits in E2
      always_ff @(posedge clk_i) begin
        if (dmem_port_rvalid_i[p][s]) begin
          rows_q[p][s]       <= dmem_port_rdata_i[p][s];
          rows_check_q[p][s] <= dmem_port_rchk_i[p][s];
        end
      end

      for (genvar w = 0; w < ROW_WORDS; w++) begin : g_word
        smg_ecc_dec u_dec (
            .en_i   (ecc_ctrl_i.en),
            .data_i (row[s][w*XLEN+:XLEN]),
            .check_i(row_check[s][w]),
            .data_o (row_fixed[s][w*XLEN+:XLEN]),
            .check_o(check_fixed[p][s][w]),
            .syn_o  (row_syn[s][w]),
            .ce_o   (row_ce[s][w]),
            .ue_o   (row_ue[s][w])
        );
      end
    end

    assign first = e3_acc_q[p].addr[5] ? row_fixed[1] : row_fixed[0];
    assign second = e3_acc_q[p].addr[5] ? row_fixed[0] : row_fixed[1];
    assign e3_result[p] = align_rows(first, second, e3_acc_q[p].addr[4:1]);

    // The cache row has a rotate of its own and joins on the hold side of the last select, whose
    // selects are flip-flops, so the data memory's rows meet no more logic than without the
    // cache. The tag compare runs beside the decoders.
    assign dc_result[p] = align_rows(dc_e3_row[p], dc_e3_row[p], e3_acc_q[p].addr[4:1]);
    assign e3_data[p] = e3_mem_first_q[p] ? e3_result[p] :
                        e3_cache_first_q[p] ? dc_result[p] : e3_hold_q[p];

    // a frozen line keeps its data, because the RAM outputs move on
    always_ff @(posedge clk_i) begin
      e3_hold_q[p] <= e3_data[p];
    end

    // classes of the used words in address order, which feed registers only
    assign row_used[0] = e3_rows_q[p].even_mask;
    assign row_used[1] = e3_rows_q[p].odd_mask;
    assign checked = e3_valid_q[p] && e3_acc_q[p].load && !e3_acc_q[p].fault.valid;

    always_comb begin
      if (e3_acc_q[p].addr[5]) begin
        ce_order  = {row_ce[0] & row_used[0], row_ce[1] & row_used[1]};
        ue_order  = {row_ue[0] & row_used[0], row_ue[1] & row_used[1]};
        syn_order = {row_syn[0], row_syn[1]};
      end else begin
        ce_order  = {row_ce[1] & row_used[1], row_ce[0] & row_used[0]};
        ue_order  = {row_ue[1] & row_used[1], row_ue[0] & row_used[0]};
        syn_order = {row_syn[1], row_syn[0]};
      end
      e3_ecc_now[p].ce      = checked && |ce_order;
      e3_ecc_now[p].ue      = checked && |ue_order;
      e3_ecc_now[p].ce_word = lowest(ce_order);
      e3_ecc_now[p].word    = |ue_order ? lowest(ue_order) : e3_ecc_now[p].ce_word;
      e3_ecc_now[p].syn     = syn_order[e3_ecc_now[p].word];
    end

    assign e3_ecc[p] = e3_first_q ? e3_ecc_now[p] : e3_ecc_hold_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) e3_ecc_hold_q[p] <= '0;
      else e3_ecc_hold_q[p] <= e3_ecc[p];
    end
  end

  // e4

  typedef enum logic [1:0] {
    UNC_IDLE,
    UNC_REQ,
    UNC_RSP,
    UNC_DONE
  } unc_state_e;

  unc_state_e unc_state_q, unc_state_d;
  logic unc_dbg_q;
  logic unc_err_q;
  row_data_t unc_rdata_q;
  unc_req_t unc_req_d, unc_req_q;

  vec_t [1:0] e4_data_q, e4_st_q;
  load_ecc_t [1:0] e4_ecc_q;
  logic [1:0] e4_side, e4_dmem_st, e4_memerr;
  logic e4_ext_need, e4_side_port;
  logic unc_port_q, unc_refill_q;
  logic [1:0] e4_fill;
  row_data_t [1:0] e4_fill_row;
  logic [1:0] e4_todo;
  logic e4_load_port, refill_port, refill_start, side_start;
  logic [SQ_AW:0] sq_count;
  logic sq_empty;
  logic [2:0] sq_free;
  logic freeze_sq, freeze_unc;

  // address bits 17:5 of the first (second) row of a load
  function automatic logic [ROW_IDX_W:0] row_of(row_idx_t even_idx, row_idx_t odd_idx,
                                                logic start_odd, logic second);
    logic odd;
    odd = start_odd ^ second;
    return {odd ? odd_idx : even_idx, odd};
  endfunction

  function automatic ecc_rep_t rep_of(logic [ROW_IDX_W:0] row_half);
    ecc_rep_t rep;
    rep.valid = 1'b1;
    rep.hb    = hb_of(row_half[ROW_IDX_W:1], row_half[0]);
    rep.row   = row_half[1+:HB_ROW_AW];
    return rep;
  endfunction

  logic [1:0][ROW_IDX_W+3:0] e4_waddr;
  logic [1:0][  ROW_IDX_W:0] e4_rep_row;

  // words n/2 and up of a quarter load, for block pair 1
  function automatic vec_t high_half(vec_t data, route_e route, grp_size_e n);
    vec_t words;
    words = data;
    if (route == ROUTE_QUARTER) begin
      for (int unsigned i = 0; i < VEC_WORDS; i++) begin
        words[i] = data[3'(i+((n==SZ_OCTET)?32'd4 : 32'd2))];
      end
    end
    return words;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_e4
    row_idx_t even_idx, odd_idx;
    pair_load_t [1:0] e4_view;

    for (genvar q = 0; q < 2; q++) begin : g_view
      assign e4_view[q] = pair_load(e4_acc_q[p].route, e4_acc_q[p].n, e4_pair[p], 1'(q), BLOCKS);
    end

    assign e4_side[p] = e4_valid_q[p] && e4_acc_q[p].ext && !e4_acc_q[p].fault.valid &&
                        !(e4_acc_q[p].cached && !e4_acc_q[p].store);
    assign e4_dmem_st[p] = e4_valid_q[p] && e4_acc_q[p].store && e4_acc_q[p].dmem &&
                           !e4_acc_q[p].fault.valid;
    assign e4_memerr[p] = e4_valid_q[p] && e4_ecc_q[p].ue;
    assign even_idx = e4_rows_q[p].even_idx;
    assign odd_idx = e4_rows_q[p].odd_idx;
    assign e4_waddr[p] = {
      row_of(even_idx, odd_idx, e4_acc_q[p].addr[5], e4_ecc_q[p].word[3]), e4_ecc_q[p].word[2:0]
    };
    assign e4_rep_row[p] = row_of(even_idx, odd_idx, e4_acc_q[p].addr[5], e4_ecc_q[p].ce_word[3]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) e4_ecc_q[p] <= '0;
      else if (active) e4_ecc_q[p] <= e3_ecc[p];
    end

    logic unc_fill;
    vec_t unc_data;

    assign unc_fill = e4_fill[p];
    assign unc_data = align_rows(e4_fill_row[p], e4_fill_row[p], e4_acc_q[p].addr[4:1]);

    always_ff @(posedge clk_i) begin
      if (active) begin
        e4_data_q[p] <= e3_data[p];
        e4_st_q[p]   <= e3_st_q[p];
      end else if (unc_fill) begin
        e4_data_q[p] <= unc_data;
      end
    end

    // Pair 1 has a load register of its own beside its blocks, so that the load bypass of a
    // block does not see the other pair's fan-out. A quarter load enters it from its high half.
    if (BLOCKS == 4) begin : g_pair1_data
      always_ff @(posedge clk_i) begin
        if (active) begin
          e4_data_pair1_q[p] <= high_half(e3_data[p], e3_acc_q[p].route, e3_acc_q[p].n);
        end else if (unc_fill) begin
          e4_data_pair1_q[p] <= high_half(unc_data, e4_acc_q[p].route, e4_acc_q[p].n);
        end
      end
    end else begin : g_no_pair1_data
      assign e4_data_pair1_q[p] = '0;
    end

    always_comb begin
      e4_fault_o[p] = '0;
      if (e4_valid_q[p]) begin
        e4_fault_o[p] = e4_acc_q[p].fault;
        if (unc_port_q == 1'(p) && unc_state_q == UNC_DONE && !unc_dbg_q && unc_err_q) begin
          e4_fault_o[p].valid = 1'b1;
          e4_fault_o[p].cause = EXC_AXI;
        end else if (e4_memerr[p]) begin
          e4_fault_o[p].valid  = 1'b1;
          e4_fault_o[p].cause  = EXC_MEMERR;
          e4_fault_o[p].detail = 8'(p);
          e4_fault_o[p].addr   = {e4_acc_q[p].addr[XLEN-1:ROW_IDX_W+6], e4_waddr[p], 2'b00};
        end
      end

      e4_ld_o[p]         = '0;
      e4_ld_o[p].valid   = e4_valid_q[p] && !e4_acc_q[p].store && e4_view[0].on;
      e4_ld_o[p].route   = e4_view[0].route;
      e4_ld_o[p].reg_idx = e4_acc_q[p].reg_idx;
      e4_ld_o[p].n       = e4_view[0].n;
      e4_ld_o[p].data    = e4_data_q[p];

      e4_ld_pair1_o[p]   = '0;
      if (BLOCKS == 4) begin
        e4_ld_pair1_o[p].valid   = e4_valid_q[p] && !e4_acc_q[p].store && e4_view[1].on;
        e4_ld_pair1_o[p].route   = e4_view[1].route;
        e4_ld_pair1_o[p].reg_idx = e4_acc_q[p].reg_idx;
        e4_ld_pair1_o[p].n       = e4_view[1].n;
        e4_ld_pair1_o[p].data    = e4_data_pair1_q[p];
      end

`ifndef SYNTHESIS
      e4_st_o[p]          = '0;
      e4_st_o[p].valid    = e4_valid_q[p] && e4_acc_q[p].store;
      e4_st_o[p].addr     = e4_acc_q[p].addr;
      e4_st_o[p].count    = grp_count(e4_acc_q[p].n);
      e4_st_o[p].data     = e4_st_q[p];
      e4_st_o[p].uncached = e4_acc_q[p].ext;
`endif
    end
  end

  // the loads E4 will hold next cycle, without their data, as pair 0 sees them
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pair_load_t view;
      e4_ld_next_o[p] = '0;
      if (active) begin
        view = pair_load(e3_acc_q[p].route, e3_acc_q[p].n, e3_pair[p], 1'b0, BLOCKS);
        e4_ld_next_o[p].valid = e4_valid_next[p] && !e3_acc_q[p].store && view.on;
        e4_ld_next_o[p].reg_idx = e3_acc_q[p].reg_idx;
      end else begin
        view = pair_load(e4_acc_q[p].route, e4_acc_q[p].n, e4_pair[p], 1'b0, BLOCKS);
        e4_ld_next_o[p].valid = e4_valid_q[p] && !e4_acc_q[p].store && view.on;
        e4_ld_next_o[p].reg_idx = e4_acc_q[p].reg_idx;
      end
      e4_ld_next_o[p].route = view.route;
      e4_ld_next_o[p].n     = view.n;
    end
  end

  // A load error stops the line, so an external access of the same line is never made.
  assign e4_side_port = !e4_side[0];
  assign e4_ext_need = (|e4_todo || |e4_side) && !(|e4_memerr);
  assign e4_wp_halt_o = (e4_valid_q[0] ? e4_acc_q[0].wp_halt : '0) |
                        (e4_valid_q[1] ? e4_acc_q[1].wp_halt : '0);

  // room in the store queue for the line's stores
  assign sq_free = 3'(SQ_DEPTH) - sq_count;
  assign freeze_sq = (3'(e4_dmem_st[0]) + 3'(e4_dmem_st[1])) > sq_free;

  assign freeze_unc = e4_ext_need && unc_state_q != UNC_DONE &&
                      (e4_unc_go_i || unc_state_q != UNC_IDLE || dc_reread_valid);
  assign freeze_o = freeze_sq || freeze_unc;

  // external accesses, from E4 or from debug

  typedef enum logic [2:0] {
    DBG_IDLE,
    DBG_RD,
    DBG_RD_WAIT,
    DBG_RD_DATA,
    DBG_EXT,
    DBG_RSP
  } dbg_state_e;

  dbg_state_e dbg_state_q, dbg_state_d;
  word_t dbg_addr_q;
  logic  dbg_err_q;
  word_t dbg_word;
  ecc_t dbg_check, dbg_syn;
  logic dbg_ce, dbg_ue;
  ecc_evt_t dbg_evt_d, dbg_evt_q;
  ecc_rep_t dbg_rep_d, dbg_rep_q;
  logic dbg_accept, dbg_err, dbg_dmem, dbg_hole, dbg_ext, dbg_unc_start, pipe_empty;
  dbg_mem_rsp_t dbg_rsp_d;

  function automatic unc_req_t unc_of(logic write, word_t addr, logic [3:0] count, vec_t data);
    unc_req_t req;
    wmask_t   span;
    span = 8'((9'(1) << count) - 9'(1)) << addr[4:2];
    req.valid = 1'b1;
    req.write = write;
    req.addr = addr;
    req.count = count;
    req.strb = words_to_bytes(span);
    req.wdata = rotate_to_row(data, addr[4:2]);
    return req;
  endfunction

  // A refill ends in UNC_IDLE unless it fails, so the line can go on to its next access.
  unc_state_e unc_end;

  assign unc_end = (unc_refill_q && !unc_rsp_i.err) ? UNC_IDLE : UNC_DONE;

  always_comb begin
    unc_state_d = unc_state_q;
    unc_req_d   = unc_req_q;
    case (unc_state_q)
      UNC_IDLE: begin
        if (dbg_unc_start) begin
          unc_state_d = UNC_REQ;
          unc_req_d   = unc_of(dbg_req_i.write, dbg_req_i.addr, 4'd1, vec_t'(dbg_req_i.wdata));
        end else if (refill_start) begin
          unc_state_d = UNC_REQ;
          unc_req_d =
              unc_of(1'b0, {e4_acc_q[refill_port].addr[XLEN-1:DC_LINE_W], DC_LINE_W'(0)}, 4'd8, '0);
        end else if (side_start) begin
          unc_state_d = UNC_REQ;
          unc_req_d = unc_of(
            e4_acc_q[e4_side_port].store,
            e4_acc_q[e4_side_port].addr,
            grp_count(
              e4_acc_q[e4_side_port].n
            ),
            e4_st_q[e4_side_port]
          );
        end
      end
      UNC_REQ: begin
        if (unc_gnt_i) begin
          unc_state_d     = unc_rsp_i.valid ? unc_end : UNC_RSP;
          unc_req_d.valid = 1'b0;
        end
      end
      UNC_RSP: begin
        if (unc_rsp_i.valid) unc_state_d = unc_end;
      end
      UNC_DONE: begin
        if (unc_dbg_q || active) unc_state_d = UNC_IDLE;
      end
      default: unc_state_d = UNC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_state_q     <= UNC_IDLE;
      unc_req_q.valid <= 1'b0;
      unc_dbg_q       <= 1'b0;
      unc_err_q       <= 1'b0;
      unc_port_q      <= 1'b0;
      unc_refill_q    <= 1'b0;
    end else begin
      unc_state_q <= unc_state_d;
      unc_req_q   <= unc_req_d;
      if (unc_state_q == UNC_IDLE && unc_state_d == UNC_REQ) begin
        unc_dbg_q    <= dbg_unc_start;
        unc_refill_q <= !dbg_unc_start && refill_start;
        unc_port_q   <= refill_start ? refill_port : e4_side_port;
      end
      if ((unc_state_q == UNC_REQ || unc_state_q == UNC_RSP) && unc_rsp_i.valid) begin
        unc_err_q <= unc_rsp_i.err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((unc_state_q == UNC_REQ || unc_state_q == UNC_RSP) && unc_rsp_i.valid) begin
      unc_rdata_q <= unc_rsp_i.rdata;
    end
  end

  // cache work of the line in E4: the refills of its cached loads one at a time, port 0 first,
  // then its access with side effects

  localparam int unsigned DC_SET_W = $clog2(DCACHE_SETS);

  logic [1:0] e4_cload, e4_fresh, served_q, filled_q, share;
  logic e4_same_line, e4_same_set, side_stale, e4_stale_load, rr_issue, rr_check, e4_go;
  logic rr_dbg_q;
  logic dbg_dc_q, dbg_dc_hit_q, dbg_dc_way_q, dbg_cacheable;
  logic refill_rsp, update_rsp;

  assign e4_same_line = e4_acc_q[0].addr[XLEN-1:DC_LINE_W] == e4_acc_q[1].addr[XLEN-1:DC_LINE_W];
  assign e4_same_set = e4_acc_q[0].addr[DC_LINE_W+:DC_SET_W] ==
                       e4_acc_q[1].addr[DC_LINE_W+:DC_SET_W];
  assign e4_go = e4_unc_go_i && !(|e4_memerr);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e4_cload[p] = e4_valid_q[p] && e4_acc_q[p].cached && !e4_acc_q[p].store &&
                    !e4_acc_q[p].fault.valid;
      e4_fresh[p] = e4_look[p].hit && !e4_look[p].stale;
      e4_todo[p] = e4_cload[p] && !served_q[p] && !e4_fresh[p];
    end
  end

  assign e4_load_port = !e4_todo[0];
  assign e4_stale_load = |e4_todo && e4_look[e4_load_port].stale;
  assign side_stale = |e4_side && e4_acc_q[e4_side_port].cached && e4_look[e4_side_port].stale;

  // port 1 takes its words from port 0's beat or second read when both are of one line
  assign share[0] = 1'b0;
  assign share[1] = !e4_load_port && e4_todo[1] && e4_same_line;

  // second read of a stale lookup, answered in the next cycle
  logic rr_port, rr_join, rr_join_q, rr_keep, rr_beside_ok, rr_beside, rr_beside_q;
  logic rr_beside_check, refill_next;
  logic rr_hit, rr_hit_other;

  assign rr_hit = dc_reread_look[0].hit;
  assign rr_hit_other = dc_reread_look[1].hit;
  assign rr_port = rr_beside_ok || (|e4_todo ? e4_load_port : e4_side_port);
  assign rr_check = dc_reread_valid && !rr_dbg_q && !rr_beside_q;
  assign rr_beside_check = dc_reread_valid && rr_beside_q;
  assign rr_issue = e4_go && unc_state_q == UNC_IDLE && !dbg_unc_start && !rr_check &&
                    !rr_beside_check && (|e4_todo ? e4_stale_load : side_stale);

  // A stale port 1 lookup of another line of port 0's set is compared in port 0's second read,
  // on the cache's second lane, so both ports have their answers in one cycle.
  assign rr_join = !e4_load_port && e4_todo[1] && e4_look[1].stale && !share[1] && e4_same_set;

  // A port 0 refill starts without waiting for port 1's second read, which is made in the same
  // cycle while the RAMs are free, and a port 0 second read that hits starts port 1's refill at
  // once when port 1 is known to miss. The refill may still mark port 1's answer stale.
  assign refill_next = rr_check && rr_hit && !e4_load_port && e4_todo[1] && !share[1] &&
                       (rr_join_q ? !rr_hit_other : !e4_look[1].stale);
  assign refill_port = e4_load_port || refill_next;

  always_comb begin
    refill_start = 1'b0;
    if (e4_go && |e4_todo) begin
      if (rr_check) refill_start = !rr_hit || refill_next;
      else if (rr_beside_check && !e4_todo[0]) refill_start = !rr_hit_other;
      else refill_start = !e4_look[e4_load_port].stale && !e4_look[e4_load_port].hit;
    end
  end

  // A port 1 lookup in another set reads its own set beside port 0's refill start, or in the
  // cycle port 0's second read hits.
  assign rr_beside_ok = !e4_load_port && e4_todo[1] && e4_look[1].stale && !share[1] &&
                        !(rr_check && rr_join_q) && (rr_check || !e4_look[0].stale);
  assign rr_beside = rr_beside_ok && unc_state_q == UNC_IDLE && !dbg_unc_start &&
                     (refill_start && !refill_port || e4_go && rr_check && rr_hit);

  // Port 1's answer beside a port 0 refill stays a lookup, which the refill may mark stale.
  assign rr_keep = rr_beside_check || (rr_check && rr_join_q && !rr_hit);

  // A stale access with side effects starts in the cycle its second read answers, because its
  // record of the way is written at the end of that cycle, long ahead of the response.
  assign side_start = e4_ext_need && e4_unc_go_i && sq_empty && !(|e4_todo) &&
                      (rr_check || !side_stale) && !rr_beside_check;

  always_comb begin
    dc_reread = rr_issue || rr_beside;
    dc_reread_addr[0] = e4_acc_q[rr_port].addr;
    dc_reread_addr[1] = e4_acc_q[1].addr;
    dc_reread_ports = '0;
    if (rr_beside) begin
      dc_reread_ports[1] = 1'b1;
    end else if (|e4_todo) begin
      dc_reread_ports[e4_load_port] = 1'b1;
      dc_reread_ports[1] = dc_reread_ports[1] || share[1] || rr_join;
    end else begin
      dc_reread_ports[e4_side_port] = 1'b1;
    end
    if (dbg_unc_start && dbg_cacheable) begin
      dc_reread = 1'b1;
      dc_reread_addr = {2{dbg_req_i.addr}};
      dc_reread_ports = '0;
    end
  end

  // beats and second reads that serve a load
  assign refill_rsp = unc_refill_q && unc_state_q inside {UNC_REQ, UNC_RSP} && unc_rsp_i.valid;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e4_fill_row[p] = rr_check || rr_beside_check ? dc_reread_row[p] : unc_rsp_i.rdata;
      e4_fill[p] = unc_state_q inside {UNC_REQ, UNC_RSP} && unc_rsp_i.valid && !unc_dbg_q &&
                   (unc_port_q == 1'(p) || (unc_refill_q && share[p]));
      if (rr_check && dc_reread_look[p].hit && e4_todo[p] &&
          (e4_load_port == 1'(p) || share[p] || (p == 1 && rr_join_q))) begin
        e4_fill[p] = 1'b1;
      end
    end
    if (rr_beside_check && rr_hit_other) e4_fill[1] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
      filled_q <= '0;
      rr_dbg_q <= 1'b0;
      rr_beside_q <= 1'b0;
      rr_join_q <= 1'b0;
    end else begin
      rr_dbg_q <= dbg_unc_start && dbg_cacheable;
      rr_beside_q <= rr_beside;
      rr_join_q <= rr_issue && rr_join;
      if (active) begin
        served_q <= '0;
        filled_q <= '0;
      end else begin
        if (e4_cload[0] && e4_fresh[0]) served_q[0] <= 1'b1;
        if (e4_cload[1] && e4_fresh[1] && !e4_todo[0]) served_q[1] <= 1'b1;
        for (int p = 0; p < 2; p++) begin
          if (e4_fill[p] && e4_todo[p] && !(p == 1 && rr_keep) && !(refill_rsp && unc_rsp_i.err)) begin
            served_q[p] <= 1'b1;
            filled_q[p] <= refill_rsp;
          end
        end
      end
    end
  end

  // a refill writes the victim; a store's or debug write's response updates the way it found
  logic update_store;

  assign update_store = !unc_dbg_q && !unc_refill_q && e4_side[unc_port_q] &&
                        e4_acc_q[unc_port_q].cached && e4_acc_q[unc_port_q].store &&
                        e4_look[unc_port_q].hit;
  assign update_rsp = unc_state_q inside {UNC_REQ, UNC_RSP} && unc_rsp_i.valid &&
                      (unc_dbg_q ? dbg_dc_q && dbg_dc_hit_q : update_store);

  always_comb begin
    dc_fill = refill_rsp && !unc_rsp_i.err;
    dc_fill_addr = unc_req_q.addr;
    for (int p = 0; p < 2; p++) begin
      dc_fill_other[p] = e4_valid_q[p] && e4_acc_q[p].cached &&
                         e4_acc_q[p].addr[XLEN-1:DC_LINE_W] != unc_req_q.addr[XLEN-1:DC_LINE_W];
    end
    dc_update = update_rsp;
    dc_update_ok = !unc_rsp_i.err;
    dc_update_addr = unc_req_q.addr;
    dc_update_way = unc_dbg_q ? dbg_dc_way_q : e4_look[unc_port_q].way;
    for (int w = 0; w < ROW_WORDS; w++) dc_update_mask[w] = unc_req_q.strb[4*w];
  end

  // hits make their way most recent as the line commits
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      dc_touch[p] = ctrl_i.commit && e4_cload[p] && !filled_q[p];
      dc_touch_addr[p] = e4_acc_q[p].addr;
      dc_touch_way[p] = e4_look[p].way;
    end
  end

  assign perf_refill_o = refill_rsp;

  // accesses in E3 whose lookup may be stale, which keep the cache free for their second read
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      dc_e3_cached[p] = e3_valid_q[p] && e3_acc_q[p].cached && !e3_acc_q[p].fault.valid;
    end
  end

  if (DCACHE_EN) begin : g_dcache
    word_t [1:0] look_addr;

    always_comb begin
      for (int p = 0; p < 2; p++) look_addr[p] = r_acc[p].addr;
    end

    smg_dcache #(
        .SETS(DCACHE_SETS)
    ) u_dcache (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .look_req_i    (c_need),
        .look_addr_i   (look_addr),
        .look_gnt_o    (c_gnt),
        .e3_first_i    (e3_first_q),
        .e4_load_i     (active),
        .e3_cached_i   (dc_e3_cached),
        .e3_row_o      (dc_e3_row),
        .e4_look_o     (e4_look),
        .reread_i      (dc_reread),
        .reread_addr_i (dc_reread_addr),
        .reread_ports_i(dc_reread_ports),
        .reread_valid_o(dc_reread_valid),
        .reread_look_o (dc_reread_look),
        .reread_row_o  (dc_reread_row),
        .fill_i        (dc_fill),
        .fill_addr_i   (dc_fill_addr),
        .fill_data_i   (unc_rsp_i.rdata),
        .fill_other_i  (dc_fill_other),
        .update_i      (dc_update),
        .update_ok_i   (dc_update_ok),
        .update_addr_i (dc_update_addr),
        .update_way_i  (dc_update_way),
        .update_mask_i (dc_update_mask),
        .update_data_i (unc_req_q.wdata),
        .touch_i       (dc_touch),
        .touch_addr_i  (dc_touch_addr),
        .touch_way_i   (dc_touch_way),
        .inv_i         (dc_inv_i)
    );

    `SMG_ASSERT(DbgReadFree_A, dbg_unc_start && dbg_cacheable |-> u_dcache.reread)
  end else begin : g_no_dcache
    logic unused_dcache;

    assign c_gnt = '0;
    assign dc_reread_valid = 1'b0;
    assign dc_reread_look = '0;
    assign dc_reread_row = '0;
    assign dc_e3_row = '0;
    assign e4_look = '0;
    assign unused_dcache = ^{
      c_need,
      dc_reread,
      dc_reread_addr,
      dc_reread_ports,
      dc_fill,
      dc_fill_addr,
      dc_fill_other,
      dc_e3_cached,
      dc_update,
      dc_update_ok,
      dc_update_addr,
      dc_update_way,
      dc_update_mask,
      dc_touch,
      dc_touch_addr,
      dc_touch_way,
      dc_inv_i,
      DCACHE_SETS
    };
  end


  assign unc_req_o = unc_req_q;

  // debug word accesses through port 0, only with the pipeline empty

  assign pipe_empty = !e1_line && !e2_line && !(|{e3_valid_q[0], e3_valid_q[1],
                                                  e4_valid_q[0], e4_valid_q[1]});
  assign dbg_dmem = (dbg_req_i.addr & ~(DMEM_SIZE - 1)) == DMEM_ADDR;
  assign dbg_ext = !dbg_dmem && ((dbg_req_i.addr & ~(PTCM_SIZE - 1)) != PTCM_ADDR);
  assign dbg_hole = dbg_dmem && !dmem_row_present(dbg_req_i.addr, DMEM_ROWS);
  assign dbg_err = |dbg_req_i.addr[1:0] || (!dbg_dmem && !dbg_ext) || dbg_hole;
  assign dbg_accept = dbg_req_i.valid && dbg_state_q == DBG_IDLE && pipe_empty && sq_empty &&
                      unc_state_q == UNC_IDLE && active;
  assign dbg_unc_start = dbg_accept && !dbg_err && dbg_ext;
  assign dbg_gnt_o = dbg_accept;

  always_comb begin
    dbg_req_rows = '0;
    dbg_req_rows.even_row = dbg_addr_q[6+:HB_ROW_AW];
    dbg_req_rows.odd_row = dbg_req_rows.even_row;
    dbg_req_rows.hb[{dbg_addr_q[17:16], dbg_addr_q[5]}] = 1'b1;
  end

  assign dbg_port_req = dbg_state_q == DBG_RD;

  // the one word of a debug read
  smg_ecc_dec u_dbg_dec (
      .en_i   (ecc_ctrl_i.en),
      .data_i (dmem_port_rdata_i[0][dbg_addr_q[5]][dbg_addr_q[4:2]*XLEN+:XLEN]),
      .check_i(dmem_port_rchk_i[0][dbg_addr_q[5]][dbg_addr_q[4:2]]),
      .data_o (dbg_word),
      .check_o(dbg_check),
      .syn_o  (dbg_syn),
      .ce_o   (dbg_ce),
      .ue_o   (dbg_ue)
  );

  always_comb begin
    dbg_state_d = dbg_state_q;
    dbg_rsp_d   = '0;
    case (dbg_state_q)
      DBG_IDLE: begin
        if (dbg_accept) begin
          if (dbg_err || (dbg_dmem && dbg_req_i.write)) begin
            dbg_state_d = DBG_RSP;
          end else if (dbg_dmem) begin
            dbg_state_d = DBG_RD;
          end else begin
            dbg_state_d = DBG_EXT;
          end
        end
      end
      DBG_RD: begin
        if (|dmem_port_gnt_i[0]) dbg_state_d = DBG_RD_WAIT;
      end
      DBG_RD_WAIT: dbg_state_d = DBG_RD_DATA;
      DBG_RD_DATA: begin
        dbg_state_d     = DBG_IDLE;
        dbg_rsp_d.valid = 1'b1;
        dbg_rsp_d.rdata = dbg_word;
        dbg_rsp_d.err   = dbg_ue;
      end
      DBG_EXT: begin
        if (unc_state_q == UNC_DONE) begin
          dbg_state_d     = DBG_IDLE;
          dbg_rsp_d.valid = 1'b1;
          dbg_rsp_d.err   = unc_err_q;
          dbg_rsp_d.rdata = unc_rdata_q[dbg_addr_q[4:2]*XLEN+:XLEN];
        end
      end
      DBG_RSP: begin
        dbg_state_d     = DBG_IDLE;
        dbg_rsp_d.valid = 1'b1;
        dbg_rsp_d.err   = dbg_err_q;
      end
      default:     dbg_state_d = DBG_IDLE;
    endcase
  end

  // errors of a debug read are reported with its answer
  always_comb begin
    dbg_evt_d = '0;
    dbg_rep_d = '0;
    if (dbg_state_q == DBG_RD_DATA) begin
      dbg_evt_d.ce    = dbg_ce;
      dbg_evt_d.ue    = dbg_ue;
      dbg_evt_d.waddr = dbg_addr_q[ROW_IDX_W+5:2];
      dbg_evt_d.syn   = dbg_syn;
      if (dbg_ce) dbg_rep_d = rep_of(dbg_addr_q[ROW_IDX_W+5:5]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_state_q <= DBG_IDLE;
      dbg_addr_q  <= '0;
      dbg_err_q   <= 1'b0;
      dbg_rsp_o   <= '0;
      dbg_evt_q   <= '0;
      dbg_rep_q   <= '0;
    end else begin
      dbg_state_q <= dbg_state_d;
      dbg_rsp_o   <= dbg_rsp_d;
      dbg_evt_q   <= dbg_evt_d;
      dbg_rep_q   <= dbg_rep_d;
      if (dbg_accept) begin
        dbg_addr_q <= dbg_req_i.addr;
        dbg_err_q  <= dbg_err;
      end
    end
  end

  // A debug write of a cached line reads its set as it is accepted, with the pipeline empty, and
  // the write response, two cycles later at the earliest, updates or invalidates the way it found.
  assign dbg_cacheable = DCACHE_EN && dc_en_i && dbg_ext && dbg_req_i.write &&
                         dbg_req_i.addr < DEVICE_BASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_dc_q     <= 1'b0;
      dbg_dc_hit_q <= 1'b0;
      dbg_dc_way_q <= 1'b0;
    end else begin
      if (dbg_unc_start) begin
        dbg_dc_q     <= dbg_cacheable;
        dbg_dc_hit_q <= 1'b0;
      end else if (dbg_state_q == DBG_EXT && unc_state_q == UNC_DONE) begin
        dbg_dc_q <= 1'b0;
      end
      if (dc_reread_valid && rr_dbg_q) begin
        dbg_dc_hit_q <= dc_reread_look[0].hit;
        dbg_dc_way_q <= dc_reread_look[0].way;
      end
    end
  end

  // store queue

  logic [1:0] enq;
  word_t [1:0] enq_addr;
  logic [1:0][3:0] enq_count;
  vec_t [1:0] enq_data;
  logic [1:0] load_probe;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      enq[p]        = ctrl_i.commit && e4_dmem_st[p];
      enq_addr[p]   = e4_acc_q[p].addr;
      enq_count[p]  = grp_count(e4_acc_q[p].n);
      enq_data[p]   = e4_st_q[p];
      load_probe[p] = r_load[p] && !r_done[p] && active;
    end
    if (dbg_accept && dbg_dmem && dbg_req_i.write && !dbg_err) begin
      enq[0]       = 1'b1;
      enq_addr[0]  = dbg_req_i.addr;
      enq_count[0] = 4'd1;
      enq_data[0]  = vec_t'(dbg_req_i.wdata);
    end
  end

  smg_store_queue u_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enq_i         (enq),
      .enq_addr_i    (enq_addr),
      .enq_count_i   (enq_count),
      .enq_data_i    (enq_data),
      .count_o       (sq_count),
      .empty_o       (sq_empty),
      .req_o         (dmem_sq_req_o),
      .gnt_i         (dmem_sq_gnt_i),
      .urgent_o      (dmem_sq_urgent_o),
      .load_probe_i  (load_probe),
      .load_rows_i   (r_rows),
      .load_overlap_o(sq_overlap),
      .dma_probe_i   (dma_rows_i.even || dma_rows_i.odd),
      .dma_rows_i    (dma_rows_i),
      .dma_overlap_o (dma_overlap_o)
  );

  // load errors, reported as the line leaves E4 by commit or exception

  logic report;
  ecc_rep_t load_rep;

  assign report = ctrl_i.commit || e4_exc_i;

  ecc_evt_t [2:0] ecc_evt_d, ecc_evt_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ecc_evt_d[p] = '0;
      if (report && e4_valid_q[p]) begin
        ecc_evt_d[p].ce    = e4_ecc_q[p].ce;
        ecc_evt_d[p].ue    = e4_ecc_q[p].ue;
        ecc_evt_d[p].waddr = e4_waddr[p];
        ecc_evt_d[p].syn   = e4_ecc_q[p].syn;
      end
    end
    ecc_evt_d[2] = dbg_evt_q;

    load_rep = '0;
    if (report && e4_valid_q[1] && e4_ecc_q[1].ce) begin
      load_rep = rep_of(e4_rep_row[1]);
    end
    if (report && e4_valid_q[0] && e4_ecc_q[0].ce) begin
      load_rep = rep_of(e4_rep_row[0]);
    end
    ecc_rep_o = load_rep.valid ? load_rep : dbg_rep_q;
  end

  // error events leave registered, as every source's do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_evt_q <= '0;
    end else begin
      ecc_evt_q <= ecc_evt_d;
    end
  end

  assign ecc_evt_o = ecc_evt_q;

  // fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl_i.is_stall,
    dbg_addr_q[31:18],
    dbg_addr_q[1:0],
    ecc_ctrl_i.scrub,
    ecc_ctrl_i.ilog,
    check_fixed,
    dbg_check,
    dc_reread_look[0].stale,
    dc_reread_look[1].stale
  };

  assign sq_empty_o = sq_empty;
  assign e2_wait_o = e2_wait_q;

  // the event comes from this cycle's arbitration, so the volatile counter takes it a cycle late
  logic bank_dma_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_dma_q <= 1'b0;
    else bank_dma_q <= dmem_port_lost_dma_i;
  end

  assign perf_bank_dma_o = bank_dma_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      e2_uncached_o[p] = e2_valid_q[p] && e2_acc_q[p].ext &&
                         !(e2_acc_q[p].cached && !e2_acc_q[p].store);
      e2_external_o[p] = e2_valid_q[p] && e2_acc_q[p].ext;
    end
  end


  // checks

  `SMG_ASSERT(NoRequestFrozen_A,
              ctrl_i.freeze |-> (dmem_port_req_o[0].hb == '0) && (dmem_port_req_o[1].hb == '0))
  `SMG_ASSERT(WaitMatchesCtrl_A, ctrl_i.e2_wait == e2_wait_q)
  `SMG_ASSERT(NoCommitFrozen_A, !(ctrl_i.commit && freeze_o))
  `SMG_ASSERT(UncReqStable_A, unc_req_o.valid && !unc_gnt_i |=> unc_req_o.valid && $stable
                              (unc_req_o))
  `SMG_ASSERT(UncRspExpected_A, unc_rsp_i.valid |-> unc_state_q inside {UNC_REQ, UNC_RSP})
  `SMG_ASSERT(UncHoldsE4_A, unc_state_q inside {UNC_REQ, UNC_RSP} && !unc_dbg_q |-> freeze_o)
  `SMG_ASSERT(OneSideEffect_A, !(e4_side[0] && e4_side[1]))
  `SMG_ASSERT(DbgLookBeforeResponse_A, rr_dbg_q |-> !unc_rsp_i.valid)
  `SMG_ASSERT(CommitServed_A, ctrl_i.commit |-> e4_todo == '0)
  `SMG_ASSERT(
      SharedBeat_A,
      refill_rsp && !unc_rsp_i.err && !unc_port_q && e4_todo[1] && e4_same_line |=> e4_todo == '0)
  `SMG_ASSERT(RereadOnIdleBus_A, rr_issue |-> unc_state_q == UNC_IDLE)
  `SMG_ASSERT(
      JoinedMissStarts_A,
      rr_check && rr_join_q && rr_hit && !rr_hit_other && e4_go |-> unc_state_d == UNC_REQ && refill_port)
  `SMG_ASSERT(DbgPortFree_A, dbg_port_req |-> pipe_req[0].hb == '0)
  `SMG_ASSERT(DbgReadData_A, dbg_state_q == DBG_RD_DATA |-> dmem_port_rvalid_i[0][dbg_addr_q[5]])
  `SMG_ASSERT(DbgEnqAlone_A, dbg_accept && dbg_req_i.write |-> !(ctrl_i.commit && |e4_dmem_st))
  `SMG_ASSERT(NoWaitWhileFrozenChange_A, ctrl_i.freeze |=> e2_wait_q == $past(e2_wait_q))
  for (genvar p = 0; p < 2; p++) begin : g_next_check
`ifndef SYNTHESIS
    logic e4_load;
    assign e4_load = e4_valid_q[p] && !e4_acc_q[p].store;
`endif
    `SMG_ASSERT(LoadNext_A,
                1'b1 |=> e4_ld_o[p].valid == $past(
                    e4_ld_next_o[p].valid
                ) && (!e4_ld_o[p].valid || e4_ld_o[p].reg_idx == $past(
                    e4_ld_next_o[p].reg_idx
                ) && e4_ld_o[p].route == $past(
                    e4_ld_next_o[p].route
                ) && e4_ld_o[p].n == $past(
                    e4_ld_next_o[p].n
                )))
    if (BLOCKS == 4) begin : g_quarter_check
      `SMG_ASSERT(QuarterBothPairs_A,
                  e4_load && e4_acc_q[p].route == ROUTE_QUARTER |->
                      e4_pair[p] == 2'd2 && e4_acc_q[p].n inside {SZ_QUAD, SZ_OCTET})
    end else begin : g_no_quarter_check
      `SMG_ASSERT(NoQuarter_A, e4_load |-> e4_acc_q[p].route != ROUTE_QUARTER)
    end
  end
  `SMG_ASSERT_STATIC(BlocksLegal_S, BLOCKS == 2 || BLOCKS == 4)
  for (genvar p = 0; p < 2; p++) begin : g_ecc_check
    `SMG_ASSERT(MemerrOnPerformedLoad_A,
                e4_fault_o[p].valid && e4_fault_o[p].cause == EXC_MEMERR |->
                    e4_acc_q[p].load && !e4_acc_q[p].fault.valid)
    `SMG_ASSERT(LoadEventAtBoundary_A,
                ecc_evt_d[p].ce || ecc_evt_d[p].ue |-> ctrl_i.commit || e4_exc_i)
    `SMG_ASSERT(NothingFoundWithoutEn_A,
                e3_first_q && !ecc_ctrl_i.en |-> !e3_ecc_now[p].ce && !e3_ecc_now[p].ue)
  end
  `SMG_ASSERT(MemerrCommitsNothing_A, ctrl_i.commit |-> !(|e4_memerr))
  `SMG_ASSERT(NoExternalWithMemerr_A,
              unc_state_q == UNC_IDLE && unc_state_d == UNC_REQ && !dbg_unc_start |-> !(|e4_memerr))
  `SMG_ASSERT(DbgReportAlone_A, dbg_evt_q.ce || dbg_evt_q.ue |-> !report || !(|e4_valid_q))
  `SMG_ASSERT(DbgUeAnswersError_A, dbg_evt_q.ue |-> dbg_rsp_o.valid && dbg_rsp_o.err)
  `SMG_ASSERT(RepairFromCe_A,
              ecc_rep_o.valid |-> ecc_evt_d[0].ce || ecc_evt_d[1].ce || ecc_evt_d[2].ce)
  `SMG_ASSERT_KNOWN(RepairKnown_A, ecc_rep_o.valid)
  `SMG_ASSERT_KNOWN(FreezeKnown_A, freeze_o)
  `SMG_ASSERT_KNOWN(WaitKnown_A, e2_wait_o)

endmodule
