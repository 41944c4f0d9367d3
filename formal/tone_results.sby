[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_discriminator_cut.sv etq_close_buffer.sv etq_tone_results.sv --top etq_tone_results
read_slang -D FORMAL etq_pkg.sv etq_fv_tone_results.sv --top etq_fv_tone_results
prep -top etq_fv_tone_results

[files]
../rtl/etq_pkg.sv
etq_discriminator_cut.sv
../rtl/etq_close_buffer.sv
../rtl/etq_tone_results.sv
etq_fv_tone_results.sv
