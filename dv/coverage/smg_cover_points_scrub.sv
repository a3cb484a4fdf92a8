module smg_cover_points_scrub (
    input logic clk_i,
    input logic rst_ni,
    input logic halted_i
);

  // one point for each scrub-side case, on what the case saw happen
  PatrolRepair_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.patrol_repaired));

  RepairRaceStore_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.race_store_met));

  RepairRaceDma_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.race_dma_met));

  RepairRaceDebug_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.race_debug_met));

  InitUnderDma_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.init_under_dma));

  InitOverRepair_C :
  cover property (@(posedge clk_i) $rose(tb_top.u_cases_scrub.init_over_repair));

  // the reset falls while the case holds a repair or a sweep under way
  ResetInRepair_C :
  cover property (@(posedge clk_i) $fell(rst_ni) && tb_top.u_cases_scrub.reset_in_repair);

  ResetInSweep_C :
  cover property (@(posedge clk_i) $fell(rst_ni) && tb_top.u_cases_scrub.reset_in_sweep);

  // the corrected-error output while the core runs
  CeWhileRunning_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(tb_top.ecc_ce) && !halted_i);

endmodule

bind tb_top smg_cover_points_scrub u_cover_points_scrub (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .halted_i(halted)
);

// the half-bank arbiter under the scrub cases, through its ports
module smg_cover_points_arb_scrub
  import smg_mem_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  sq_req_i,
    input logic                  dma_req_i,
    input logic                  sweep_req_i,
    input logic [REQUESTERS-1:0] gnt_o,
    input logic                  repair_write_o,
    input logic                  lock_o
);

  // a store or DMA write waits through the locked cycle of a repair
  RepairLockAgainstWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) repair_write_o && (sq_req_i || dma_req_i));

  // DMA served in its due slot while the half-bank sweeps
  DmaInSweep_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_req_i && gnt_o[REQ_DMA]);

  // a core reset in a held lock and in a sweep
  ResetInLock_C :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(lock_o));

  ResetInSweepRow_C :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(sweep_req_i));

endmodule

bind smg_bank_arb smg_cover_points_arb_scrub u_cover_points_scrub (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sq_req_i      (sq_req_i),
    .dma_req_i     (dma_req_i),
    .sweep_req_i   (sweep_req_i),
    .gnt_o         (gnt_o),
    .repair_write_o(repair_write_o),
    .lock_o        (lock_o)
);
