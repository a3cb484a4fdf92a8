# Rules of the port reset on the gate netlist of each port unit. The netlist is mapped to
# single-bit gates and nets, so that a cone follows exactly the bits that drive it and ends at
# a flip-flop. A failure lists the output bits of the offending flip-flops or gates.

# The APB port of the debug unit. Its port reset is the output of the flip-flop that the one
# flip-flop cleared by dbg_rst_ni clears, and the debug reset is the output of the flip-flop
# behind the one whose D input takes dbg_rst_ni through logic.
read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -F rtl/smg_files.f --top smg_debug
proc
memory -nomap
memory_map
opt_clean
opt_dff -nodffe -nosdff
techmap
opt_clean
splitnets

select -set storage t:$_*FF*
select -set apb_in w:apb_req_i
select -set apb_out w:apb_rsp_o
select -set core_out o:* @apb_out %d
select -assert-count 1 @apb_in
select -assert-count 1 @apb_out
select -assert-count 20 @core_out

select -set raw_cone w:dbg_rst_ni %co*:-[Q]
select -set raw_clear w:dbg_rst_ni %co1:+[R] @storage %i
select -set raw_sample @raw_cone @storage %i @raw_clear %d
select -set debug_reset @raw_sample %co1:+[Q] w:* %i %co1:+[D] @storage %i %co1:+[Q] w:* %i
select -set apb_reset @raw_clear %co1:+[Q] w:* %i %co1:+[R] @storage %i %co1:+[Q] w:* %i
select -set apb_layer @apb_reset %co1:+[R] @storage %i
select -set debug_layer @debug_reset %co1:+[R] @storage %i

# every flip-flop that takes an APB input, or that drives an APB output, is in the port layer
select -assert-none @apb_in %co*:-[Q] @storage %i @apb_layer %d %co1:+[Q] w:* %i
select -assert-none @apb_out %ci*:-[C,D,E,R,S,L,AD] @storage %i @apb_layer %d %co1:+[Q] w:* %i

# dbg_rst_ni reaches one asynchronous clear and the synchronizer's D input, and the port reset
# leaves one flip-flop and reaches only asynchronous clears
select -assert-count 2 @raw_cone @storage %i
select -assert-count 1 @raw_clear
select -assert-count 1 @debug_reset
select -assert-count 1 @apb_reset
select -assert-none @apb_reset %co1:-[R] c:* %i %co1 w:* %i

# The first stage takes a port-layer output through logic and the second a first-stage output.
# Both are cleared by the debug reset, and no output toward the core takes an APB input, a
# port-layer flip-flop or a first-stage flip-flop through logic alone.
select -set first_stage @apb_layer %co1:+[Q] w:* %i %co*:-[Q] @storage %i @apb_layer %d
select -set second_stage @first_stage %co1:+[Q] w:* %i %co*:-[Q] @storage %i @apb_layer %d
select -assert-any @first_stage
select -assert-none @first_stage @debug_layer %d %co1:+[Q] w:* %i
select -assert-none @second_stage @debug_layer %d %co1:+[Q] w:* %i
select -set behind_core_out @core_out %ci*:-[C,D,E,R,S,L,AD]
select -assert-none @behind_core_out @apb_in %i
select -assert-none @behind_core_out @apb_layer %i %co1:+[Q] w:* %i
select -assert-none @behind_core_out @first_stage %i %co1:+[Q] w:* %i

design -reset

# The AXI port units, with their port reset as an input.
read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_skid_buf.sv rtl/smg_dma_slave.sv rtl/smg_axi_master.sv --top smg_dma_slave --top smg_axi_master
proc
memory -nomap
memory_map
opt_clean
opt_dff -nodffe -nosdff
techmap
opt_clean
splitnets

select -set storage t:$_*FF*
select -set port_layer w:port_rst_ni %co1:+[R] @storage %i
select -set axi_in w:axi_*_i
select -set axi_out w:axi_*_o
select -set core_out o:* @axi_out %d
select -assert-count 2 @axi_in
select -assert-count 2 @axi_out
select -assert-count 6 @core_out

# the port reset reaches only the asynchronous clears of flip-flops
select -assert-none w:port_rst_ni %co1:-[R] c:* %i %co1 w:* %i
select -assert-any @port_layer smg_dma_slave/c:* %i
select -assert-any @port_layer smg_axi_master/c:* %i

# every flip-flop that takes an AXI input, or that drives an AXI output, is in the port layer
select -assert-none @axi_in %co*:-[Q] @storage %i @port_layer %d %co1:+[Q] w:* %i
select -assert-none @axi_out %ci*:-[C,D,E,R,S,L,AD] @storage %i @port_layer %d %co1:+[Q] w:* %i

# the outputs toward the core take neither an AXI input nor a port-layer flip-flop through logic
select -set behind_core_out @core_out %ci*:-[C,D,E,R,S,L,AD]
select -assert-none @behind_core_out @axi_in %i
select -assert-none @behind_core_out @port_layer %i %co1:+[Q] w:* %i

design -reset

# The core's wiring: each raw reset reaches, through logic, one asynchronous clear and the D
# input of its synchronizer's first flip-flop, and nothing else. The port reset of both AXI
# units, and that of the APB port, leaves one flip-flop and reaches only asynchronous clears.
read_slang --unroll-limit=2000000 -DSYNTHESIS -F rtl/smg_core.f
proc
opt_clean
opt_dff -nodffe -nosdff
opt_clean

select -set raw_cone w:rst_ni %co*:-[Q]
select -assert-count 2 @raw_cone t:$*ff* %i
select -assert-count 1 @raw_cone t:$*ff* %i w:rst_ni %co1:+[ARST] %i
select -assert-count 1 @raw_cone w:u_debug.u_core_rst.u_sync.meta_q %ci1:+[Q] %i
select -set port_reset c:$driver$u_dma.u_w_slice.ready_q %ci1:+[ARST] w:* %i
select -assert-count 1 @port_reset %ci1:+[Q] t:$*ff* %i
select -assert-none @port_reset %co1:-[ARST] c:* %i
select -assert-any @port_reset %co1 c:$driver$u_axi.* %i

select -set dbg_raw_cone w:dbg_rst_ni %co*:-[Q]
select -assert-count 2 @dbg_raw_cone t:$*ff* %i
select -assert-count 1 @dbg_raw_cone t:$*ff* %i w:dbg_rst_ni %co1:+[ARST] %i
select -assert-count 1 @dbg_raw_cone w:u_debug.u_dbg_rst.u_sync.meta_q %ci1:+[Q] %i
select -set apb_reset c:$driver$u_debug.u_apb_port.pready_q %ci1:+[ARST] w:* %i
select -assert-count 1 @apb_reset %ci1:+[Q] t:$*ff* %i
select -assert-none @apb_reset %co1:-[ARST] c:* %i

design -reset
