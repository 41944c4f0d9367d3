[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_dec_pkg.sv etq_dec_fifo.sv etq_dec_count.sv etq_dec_data.sv etq_dec_rounds.sv --top etq_dec_rounds -G D=3
read_slang -D FORMAL etq_pkg.sv etq_dec_pkg.sv etq_dec_rounds_rules.sv etq_fv_dec_rounds.sv --top etq_fv_dec_rounds -G DATA_RECORDS=1
prep -top etq_fv_dec_rounds

[files]
../rtl/etq_pkg.sv
../rtl/etq_dec_pkg.sv
../rtl/etq_dec_fifo.sv
../rtl/etq_dec_count.sv
../rtl/etq_dec_data.sv
../rtl/etq_dec_rounds.sv
etq_dec_rounds_rules.sv
etq_fv_dec_rounds.sv
