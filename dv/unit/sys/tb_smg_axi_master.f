-I../../../rtl
../../../rtl/smg_pkg.sv
../../../rtl/smg_sync.sv
../../../rtl/smg_rst_sync.sv
../../../rtl/smg_axi_master.sv
tb_smg_axi_master.sv
