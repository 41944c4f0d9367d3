[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang --ignore-assertions etq_pkg.sv etq_dec_pkg.sv etq_dec_out.sv
read_slang -D FORMAL etq_pkg.sv etq_dec_pkg.sv etq_dec_out_rules.sv etq_fv_dec_out.sv --top etq_fv_dec_out
prep -top etq_fv_dec_out

[files]
../rtl/etq_pkg.sv
../rtl/etq_dec_pkg.sv
../rtl/etq_dec_out.sv
etq_dec_out_rules.sv
etq_fv_dec_out.sv
