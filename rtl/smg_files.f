+incdir+.
smg_pkg.sv
smg_mac_pkg.sv
smg_mem_pkg.sv
smg_exec_pkg.sv
smg_fetch_pkg.sv
smg_ctrl_pkg.sv
smg_sys_pkg.sv
smg_addr_calc.sv
smg_addr_unit.sv
smg_alu.sv
smg_apb_port.sv
smg_axi_master.sv
smg_bank_arb.sv
smg_btb.sv
smg_bypass.sv
smg_cblock.sv
smg_commit.sv
smg_commit_sysregs.sv
smg_core.sv
smg_dab.sv
smg_dcache.sv
smg_debug.sv
smg_decode.sv
smg_decode_slot.sv
smg_dispatch.sv
smg_dma_slave.sv
smg_dmem.sv
smg_ecc_ctrl.sv
smg_ecc_dec.sv
smg_ecc_enc.sv
smg_exec_regfile.sv
smg_fetch.sv
smg_fetch_align.sv
smg_fma_half.sv
smg_fma_lane.sv
smg_icache.sv
smg_imac.sv
smg_imem.sv
smg_intc.sv
smg_loop_ctrl.sv
smg_lsu.sv
smg_lsu_port.sv
smg_mac_unit.sv
smg_mem_fifo.sv
smg_perf_counters.sv
smg_ptcm.sv
smg_ram_2p.sv
smg_ram_sp.sv
smg_ras.sv
smg_rst_sync.sv
smg_scoreboard.sv
smg_scrub.sv
smg_sequencer.sv
smg_shifter.sv
smg_skid_buf.sv
smg_store_queue.sv
smg_sync.sv
