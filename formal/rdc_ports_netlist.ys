# Rules of the port reset on the gate netlist of each port unit. The netlist is mapped to
# single-bit gates and nets, so that a cone follows exactly the bits that drive it and ends at
# a flip-flop. A failure lists the output bits of the offending flip-flops or gates.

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

# The core's wiring: the raw reset reaches, through logic, one asynchronous clear and the D
# input of the synchronizer's first flip-flop, and nothing else. The port reset of both units
# leaves one flip-flop and reaches only asynchronous clears.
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

design -reset
