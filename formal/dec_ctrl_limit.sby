[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_dec_pkg.sv etq_dec_engine_ctrl.sv
read_slang -D FORMAL etq_pkg.sv etq_dec_pkg.sv etq_dec_ctrl_rules.sv etq_fv_dec_ctrl.sv --top etq_fv_dec_ctrl -G CHECK_LIMIT=1 -G LIMIT_MAX=12
prep -top etq_fv_dec_ctrl

[files]
../rtl/etq_pkg.sv
../rtl/etq_dec_pkg.sv
../rtl/etq_dec_engine_ctrl.sv
etq_dec_ctrl_rules.sv
etq_fv_dec_ctrl.sv
