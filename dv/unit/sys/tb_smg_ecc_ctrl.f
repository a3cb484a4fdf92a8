-I../../../rtl
../../../rtl/smg_pkg.sv
../../../rtl/smg_mem_pkg.sv
../../../rtl/smg_ecc_ctrl.sv
tb_smg_ecc_ctrl.sv
