[options]
mode prove
depth 72

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions etq_pkg.sv etq_timebase.sv
read_slang -D FORMAL etq_pkg.sv etq_run_rules.sv etq_fv_timebase.sv --top etq_fv_timebase -G CHECK_PREROLL=1
prep -top etq_fv_timebase
# Assume the run state checks, which timebase_state proves, so that the word count checks
# become inductive
chformal -assert2assume t:$check c:*a_idle_word c:*a_word_step c:*a_first_word %u %u %d

[files]
../rtl/etq_pkg.sv
../rtl/etq_timebase.sv
etq_run_rules.sv
etq_fv_timebase.sv
