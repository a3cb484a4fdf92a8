`verilator_config
// the package serves all four builds, and a reduced build leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*/smg_pkg.sv"
// the assertion macros disable on the asynchronous reset, which is not a data path
lint_off -rule SYNCASYNCNET

// the core leaves the record unread in simulation: the testbench reads it through its monitor in
// the commit unit
lint_off -rule UNUSEDSIGNAL -file "*/smg_core.sv" -match "*'rec'*"

// Waivers below serve the synthesis view, where assertions are compiled out. None of them leaves
// logic without a reader: the signal behind each is read elsewhere in the same or the parent unit.

// modules without state take the clock and reset for their assertions only
lint_off -rule UNUSEDSIGNAL -file "*/smg_decode.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_decode.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_addr_calc.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_addr_calc.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_bypass.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_bypass.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_lsu_port.sv" -match "*'clk_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_lsu_port.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_alu.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_shifter.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_ptcm.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_exec_regfile.sv" -match "*'rst_ni'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_fma_half.sv" -match "*'rst_ni'*"

// valid inputs that qualify checks only; the parent reads the same valid bits
lint_off -rule UNUSEDSIGNAL -file "*/smg_addr_calc.sv" -match "*'valid_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_fma_half.sv" -match "*'e3_valid_i'*"

// whole control structs passed to a unit that reads some fields. The compute block reads the
// write size and enables, the MAC unit the later-stage fields and its own rounding mode input.
// The E2 arrangement fields of the ALU and shifter, and the shifter's E2 size, are read by their
// checks only, so synthesis drops those flip-flops of the compute block.
lint_off -rule UNUSEDSIGNAL -file "*/smg_alu.sv" -match "*'e2_ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_shifter.sv" -match "*'e2_ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_imac.sv" -match "*'e2_ctl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_fma_lane.sv" -match "*'e1_ctl_i'*"

// the load-store unit drives e2_wait itself and compares the pipeline copy in a check
lint_off -rule UNUSEDSIGNAL -file "*/smg_lsu.sv" -match "*'ctrl_i'*"

// one valid struct serves every stage of the compute block, and E4 reads some fields in checks only
lint_off -rule UNUSEDSIGNAL -file "*/smg_cblock.sv" -match "*'e4_valid_q'*"

// the DMA slave times its read data by its own pipe; the data memory valid bit is checked only
lint_off -rule UNUSEDSIGNAL -file "*/smg_dma_slave.sv" -match "*'dma_rsp_i'*"

// FIFO counts and the empty flag of the TCM tags are checked only, and the TCM tags share the
// type of the data memory tags whose error bit the read path uses; every FIFO keeps its count
// for its own empty flag
lint_off -rule UNUSEDSIGNAL -file "*/smg_dma_slave.sv" -match "*_level'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_dma_slave.sv" -match "*'tcm_tag_empty'*"
lint_off -rule UNUSEDSIGNAL -file "*/smg_dma_slave.sv" -match "*'tcm_tag'*"

// the boot address is word aligned, and its low bits are checked only
lint_off -rule UNUSEDSIGNAL -file "*/smg_fetch.sv" -match "*'boot_addr_i'*"

// the block behind the head is read for its words, range and flags; the head gives the address
lint_off -rule UNUSEDSIGNAL -file "*/smg_fetch_align.sv" -match "*'next'*"

// the commit record is cleared whole, and it is wider than Verilator's replication limit
lint_off -rule WIDTHCONCAT -file "*/smg_commit.sv"

// The copy of the raw core reset that the checks read starts high, so a module tested without
// the core keeps its checks, and only the core writes it.
lint_off -rule PROCASSINIT -file "*/smg_pkg.sv" -match "*'core_rst_raw_n'*"
lint_off -rule MULTIDRIVEN -file "*/smg_pkg.sv" -match "*'core_rst_raw_n'*"
