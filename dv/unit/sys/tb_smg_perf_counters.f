-I../../../rtl
../../../rtl/smg_pkg.sv
../../../rtl/smg_sys_pkg.sv
../../../rtl/smg_perf_counters.sv
tb_smg_perf_counters.sv
