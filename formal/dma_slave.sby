[tasks]
write traffic
read traffic
accept traffic slots
limit slots
progress

[options]
mode bmc
traffic: depth 11
limit: depth 14
progress: depth 13

[engines]
smtbmc bitwuzla

[script]
traffic: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
limit: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -DFV_DMA_LIMIT -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
progress: read_slang --unroll-limit=200000 -DFORMAL -DSYNTHESIS -DFV_DMA_PROGRESS -I. smg_pkg.sv smg_mem_pkg.sv smg_ecc_enc.sv smg_mem_fifo.sv smg_skid_buf.sv smg_dma_slave.sv smg_dma_slave_props.sv smg_dma_slave_bind.sv --top smg_dma_slave
prep -top smg_dma_slave

# The traffic tasks split the assertions among them. A new assertion fails this count until it
# joins the list of one of them, and a list fails its own count if a name matches nothing.
traffic: select -assert-count 21 smg_dma_slave/c:u_props.*_P
write: select -set keep smg_dma_slave/c:u_props.WriteResponse_P smg_dma_slave/c:u_props.DmemWrite_P smg_dma_slave/c:u_props.TcmWrite_P smg_dma_slave/c:u_props.WriteBeatRoom_P smg_dma_slave/c:u_props.WriteCheck_P smg_dma_slave/c:u_props.WReadyKept_P smg_dma_slave/c:u_props.WReadyFirst_P smg_dma_slave/c:u_props.BHeld_P smg_dma_slave/c:u_props.BIdleZero_P
write: select -assert-count 9 @keep
read: select -set keep smg_dma_slave/c:u_props.ReadResponse_P smg_dma_slave/c:u_props.ReadData_P smg_dma_slave/c:u_props.ReadStrobe_P smg_dma_slave/c:u_props.RHeld_P smg_dma_slave/c:u_props.RIdleZero_P
read: select -assert-count 5 @keep
slots: select -set keep smg_dma_slave/c:u_props.Limit_P smg_dma_slave/c:u_props.Accept_P smg_dma_slave/c:u_props.AcceptLast_P smg_dma_slave/c:u_props.RefuseFull_P smg_dma_slave/c:u_props.LastSlotWaiting_P smg_dma_slave/c:u_props.LastSlotTurn_P smg_dma_slave/c:u_props.PortIdle_P
slots: select -assert-count 7 @keep
progress: select -set keep smg_dma_slave/c:u_props.WProgress_P
progress: select -assert-count 1 @keep
chformal -assert -remove smg_dma_slave/c:u_props.* @keep %d

# without output ports, only the logic that the kept assertions and the assumptions read is left
delete -output smg_dma_slave/o:*
opt_clean

[files]
../rtl/smg_assert.svh
../rtl/smg_pkg.sv
../rtl/smg_mem_pkg.sv
../rtl/smg_ecc_enc.sv
../rtl/smg_mem_fifo.sv
../rtl/smg_skid_buf.sv
../rtl/smg_dma_slave.sv
smg_formal.svh
smg_dma_slave_props.sv
smg_dma_slave_bind.sv
