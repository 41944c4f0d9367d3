[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_timebase.sv
read_slang --ignore-assertions etq_pkg.sv etq_boxcar.sv
read_slang -D FORMAL etq_pkg.sv etq_window_rules.sv etq_fv_boxcar.sv --top etq_fv_boxcar
prep -top etq_fv_boxcar

[files]
../rtl/etq_pkg.sv
../rtl/etq_timebase.sv
../rtl/etq_boxcar.sv
etq_window_rules.sv
etq_fv_boxcar.sv
