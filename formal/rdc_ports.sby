[tasks]
reset
inputs
cover

[options]
reset: mode prove
reset: depth 4
inputs: mode prove
inputs: depth 4
cover: mode cover
cover: depth 18
multiclock on

[engines]
smtbmc bitwuzla

[script]
inputs: script rdc_ports_netlist.ys
reset: read_slang --unroll-limit=200000 -Werror=port-width-trunc -DFORMAL -DSYNTHESIS -I. -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_sys_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_skid_buf.sv rtl/smg_sync.sv rtl/smg_rst_sync.sv rtl/smg_apb_port.sv rtl/smg_debug.sv rtl/smg_dma_slave.sv rtl/smg_axi_master.sv smg_rdc_step.sv smg_rdc_ports_top.sv --top smg_rdc_ports_top
cover: read_slang --unroll-limit=200000 -Werror=port-width-trunc -DRDC_PORT_COVER -DFORMAL -DSYNTHESIS -I. -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_sys_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_skid_buf.sv rtl/smg_sync.sv rtl/smg_rst_sync.sv rtl/smg_apb_port.sv rtl/smg_debug.sv rtl/smg_dma_slave.sv rtl/smg_axi_master.sv smg_rdc_step.sv smg_rdc_ports_top.sv --top smg_rdc_ports_top
inputs: read_slang --unroll-limit=200000 -Werror=port-width-trunc -DRDC_PORT_INPUTS -DFORMAL -DSYNTHESIS -I. -Irtl rtl/smg_pkg.sv rtl/smg_mem_pkg.sv rtl/smg_sys_pkg.sv rtl/smg_ecc_enc.sv rtl/smg_mem_fifo.sv rtl/smg_skid_buf.sv rtl/smg_sync.sv rtl/smg_rst_sync.sv rtl/smg_apb_port.sv rtl/smg_debug.sv rtl/smg_dma_slave.sv rtl/smg_axi_master.sv smg_rdc_step.sv smg_rdc_ports_top.sv --top smg_rdc_ports_top

# A misspelt define or a lost assertion fails the count of its task.
reset: select -assert-count 26 c:*_P
inputs: select -assert-count 31 c:*_P
cover: select -assert-count 7 c:*_C
proc
formalff -clk2ff c:$driver$u_step_*
prep -top smg_rdc_ports_top

[files]
rtl ../rtl
smg_formal.svh
smg_rdc.svh
smg_rdc_step.sv
smg_rdc_ports_top.sv
rdc_ports_netlist.ys
