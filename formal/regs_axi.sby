[options]
mode prove
depth 8

[engines]
abc pdr

[script]
read_slang --ignore-assertions etq_pkg.sv etq_regs_axi.sv
read_slang -D FORMAL etq_pkg.sv etq_axil_rules.sv etq_fv_regs_axi.sv --top etq_fv_regs_axi
prep -top etq_fv_regs_axi

[files]
../rtl/etq_pkg.sv
../rtl/etq_regs_axi.sv
etq_axil_rules.sv
etq_fv_regs_axi.sv
