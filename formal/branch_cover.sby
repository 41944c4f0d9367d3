[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions etq_pkg.sv etq_timebase.sv
read_slang --ignore-assertions etq_pkg.sv etq_branch.sv --top etq_branch -G N_TONES=1 -G N_DRIVE=2
read_slang -D FORMAL etq_pkg.sv etq_arm_rules.sv etq_fv_branch.sv --top etq_fv_branch -G N_TONES=1 -G BUILT_IN_INPUTS=0
prep -top etq_fv_branch

[files]
../rtl/etq_pkg.sv
../rtl/etq_timebase.sv
../rtl/etq_branch.sv
etq_arm_rules.sv
etq_fv_branch.sv
