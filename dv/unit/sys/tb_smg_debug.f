-I../../../rtl
../../../rtl/smg_pkg.sv
../../../rtl/smg_sys_pkg.sv
../../../rtl/smg_sync.sv
../../../rtl/smg_rst_sync.sv
../../../rtl/smg_apb_port.sv
../../../rtl/smg_debug.sv
tb_smg_debug.sv
