-I../../../rtl
../../../rtl/smg_pkg.sv
../../../rtl/smg_sys_pkg.sv
../../../rtl/smg_sync.sv
../../../rtl/smg_intc.sv
tb_smg_intc.sv
