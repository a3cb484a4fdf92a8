# Rules of the port reset on the gate netlist of each port unit. The netlist is mapped to
# single-bit gates and nets, so that a cone follows exactly the bits that drive it and ends at
# a flip-flop. A failure lists the output bits of the offending flip-flops or gates.

read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_axi_master.sv --top smg_dma_slave --top smg_axi_master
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

# The first stage takes port-layer outputs. No port-layer or first-stage flip-flop reaches an
# output toward the core through logic alone.
select -set first_stage @port_layer %co1:+[Q] %co*:-[Q] @storage %i @port_layer %d
select -assert-none @core_out %ci*:-[C,D,E,R,S,L,AD] @storage %i @port_layer @first_stage %u %i %co1:+[Q] w:* %i

design -reset
