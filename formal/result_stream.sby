[options]
mode bmc
depth 14

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions etq_pkg.sv etq_result_stream.sv --top etq_result_stream -G N_TONES=2
read_slang -D FORMAL etq_pkg.sv etq_stream_rules.sv etq_fv_result_stream.sv --top etq_fv_result_stream
prep -top etq_fv_result_stream

[files]
../rtl/etq_pkg.sv
../rtl/etq_result_stream.sv
etq_stream_rules.sv
etq_fv_result_stream.sv
