[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_dec_pkg.sv etq_dec_frame.sv --top etq_dec_frame -G D=3
read_slang -D FORMAL etq_pkg.sv etq_dec_pkg.sv etq_dec_session_rules.sv etq_fv_dec_frame.sv --top etq_fv_dec_frame
prep -top etq_fv_dec_frame

[files]
../rtl/etq_pkg.sv
../rtl/etq_dec_pkg.sv
../rtl/etq_dec_frame.sv
etq_dec_session_rules.sv
etq_fv_dec_frame.sv
