module smg_cover_points_dcache
  import smg_pkg::*;
  import smg_mem_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic     [            1:0] look_req_i,
    input logic     [            1:0] look_gnt_i,
    input logic     [            1:0] rd_port_i,
    input logic     [            1:0] e3_hit_i,
    input dc_look_t [            1:0] e4_look_i,
    input logic                       keep_free_i,
    input logic                       reread_valid_i,
    input dc_look_t [            1:0] reread_look_i,
    input logic                       fill_i,
    input logic     [DCACHE_WAYS-1:0] fill_valid_i,
    input logic                       update_i,
    input logic                       update_ok_i,
    input logic                       inv_i,
    input logic     [            1:0] share_i,
    input logic                       freeze_i,
    input logic                       e2_wait_i,
    input logic                       reread_check_i,
    input logic                       reread_joined_i,
    input logic     [            1:0] reread_ports_i,
    input logic                       reread_taken_i,
    input logic                       beside_i,
    input logic                       same_set_i,
    input logic                       refill_next_i,
    input logic                       refill_start_i,
    input logic                       bus_start_i,
    input logic                       debug_start_i,
    input axi_req_t                   axi_m_req_i,
    input axi_rsp_t                   axi_m_rsp_i
);

  // a refill answered with an error
  logic refill_open_q;
  logic refill_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_open_q <= 1'b0;
    end else begin
      if (axi_m_req_i.ar_valid && axi_m_rsp_i.ar_ready && axi_m_req_i.ar.id == AXI_ID_DATA) begin
        refill_open_q <= axi_m_req_i.ar.size == 3'd5 && axi_m_req_i.ar.addr[4:0] == '0;
      end
      if (axi_m_rsp_i.r_valid && axi_m_req_i.r_ready && axi_m_rsp_i.r.id == AXI_ID_DATA) begin
        refill_open_q <= 1'b0;
      end
    end
  end

  assign refill_error = refill_open_q && axi_m_rsp_i.r_valid && axi_m_req_i.r_ready &&
                        axi_m_rsp_i.r.id == AXI_ID_DATA && axi_m_rsp_i.r.resp != AXI_RESP_OKAY;

  // both ports of a line read one set together and both hit
  BothPortsHit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_port_i == 2'b11 && e3_hit_i == 2'b11);

  // two sets in one line, port 1 waits
  SetConflictWait_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) look_req_i == 2'b11 && !look_gnt_i[1]);

  // a fill that evicts a valid line
  FillEvicts_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_i && &fill_valid_i);

  // both ports miss one line, one beat serves both
  SharedBeat_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_i && share_i[1]);

  // a lookup made stale by an older fill of its set, on each port
  for (genvar p = 0; p < 2; p++) begin : g_port
    StaleLookup_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni) e4_look_i[p].stale);
  end

  // the second read of E4, hit and miss
  RereadHit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reread_valid_i && reread_look_i[0].hit);

  RereadMiss_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reread_valid_i && !reread_look_i[0].hit);

  // a lookup held off while the line in E3 holds a stale lookup
  LookupHeldOff_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) look_req_i != '0 && keep_free_i);

  // a frozen pipeline with a line waiting in E2
  FreezeWithWait_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) freeze_i && e2_wait_i);

  // store updates and refill errors
  StoreUpdate_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_i && update_ok_i);

  RefillError_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refill_error);

  Invalidate_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inv_i);

  // port 0's second read answers port 1 on another line of its set
  JoinedReread_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reread_check_i && reread_joined_i && reread_ports_i == 2'b11);

  // port 1's refill starts in the compare cycle of a joined read
  JoinedMissRefill_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reread_check_i && reread_joined_i && refill_next_i && refill_start_i && bus_start_i &&
      !debug_start_i);

  // port 1 reads its own set in the cycle port 0's second read hits
  BesideOnHit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reread_check_i && reread_look_i[0].hit && beside_i && reread_taken_i && !same_set_i);

endmodule

bind smg_core smg_cover_points_dcache u_cover_points_dcache (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .look_req_i(u_lsu.g_dcache.u_dcache.look_req_i),
    .look_gnt_i(u_lsu.g_dcache.u_dcache.look_gnt_o),
    .rd_port_i(u_lsu.g_dcache.u_dcache.rd_port_q),
    .e3_hit_i({u_lsu.g_dcache.u_dcache.e3_look[1].hit, u_lsu.g_dcache.u_dcache.e3_look[0].hit}),
    .e4_look_i(u_lsu.g_dcache.u_dcache.e4_look_o),
    .keep_free_i(u_lsu.g_dcache.u_dcache.keep_free),
    .reread_valid_i(u_lsu.g_dcache.u_dcache.reread_valid_o),
    .reread_look_i(u_lsu.g_dcache.u_dcache.reread_look_o),
    .fill_i(u_lsu.g_dcache.u_dcache.fill_i),
    .fill_valid_i(u_lsu.g_dcache.u_dcache.fill_valid),
    .update_i(u_lsu.g_dcache.u_dcache.update_i),
    .update_ok_i(u_lsu.g_dcache.u_dcache.update_ok_i),
    .inv_i(u_lsu.g_dcache.u_dcache.inv_i),
    .share_i(u_lsu.share),
    .freeze_i(u_lsu.freeze_o),
    .e2_wait_i(u_lsu.e2_wait_o),
    .reread_check_i(u_lsu.rr_check),
    .reread_joined_i(u_lsu.rr_join_q),
    .reread_ports_i(u_lsu.g_dcache.u_dcache.rd_again_ports_q),
    .reread_taken_i(u_lsu.g_dcache.u_dcache.reread),
    .beside_i(u_lsu.rr_beside),
    .same_set_i(u_lsu.e4_same_set),
    .refill_next_i(u_lsu.refill_next),
    .refill_start_i(u_lsu.refill_start),
    .bus_start_i(u_lsu.unc_state_d != u_lsu.unc_state_q),
    .debug_start_i(u_lsu.dbg_unc_start),
    .axi_m_req_i(axi_m_req_o),
    .axi_m_rsp_i(axi_m_rsp_i)
);
