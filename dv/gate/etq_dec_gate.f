../../rtl/etq_pkg.sv
../../rtl/etq_dec_pkg.sv
../dec/etq_dec_harness.sv
etq_dec_top_shim.sv
