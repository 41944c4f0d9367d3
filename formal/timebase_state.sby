[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang --ignore-assertions etq_pkg.sv etq_timebase.sv
read_slang -D FORMAL etq_pkg.sv etq_run_rules.sv etq_fv_timebase.sv --top etq_fv_timebase -G CHECK_PREROLL=1
prep -top etq_fv_timebase
# Leave the word count checks to timebase_word
chformal -assert -remove c:*a_idle_word c:*a_word_step c:*a_first_word

[files]
../rtl/etq_pkg.sv
../rtl/etq_timebase.sv
etq_run_rules.sv
etq_fv_timebase.sv
