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

`ifdef SMG_TB_ECC_RTL
  // the corrected-error output while the core runs
  CeWhileRunning_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      tb_top.u_core.ecc_ce_o
  ) && !halted_i);
`endif

endmodule

bind tb_top smg_cover_points_scrub u_cover_points_scrub (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .halted_i(halted)
);
