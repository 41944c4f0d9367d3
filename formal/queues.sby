[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_timebase.sv
read_slang --ignore-assertions etq_pkg.sv etq_ram_1r1w_model.sv etq_seq_pkg.sv etq_seq_dispatch.sv etq_seq_queue.sv etq_sequencer.sv --top etq_sequencer -G N_TONES=1 -G N_DRIVE=1
read_slang -D FORMAL etq_pkg.sv etq_queue_rules.sv etq_fv_queues.sv --top etq_fv_queues
prep -top etq_fv_queues

[files]
../rtl/etq_pkg.sv
../rtl/etq_timebase.sv
etq_ram_1r1w_model.sv
../rtl/etq_seq_pkg.sv
../rtl/etq_seq_dispatch.sv
../rtl/etq_seq_queue.sv
../rtl/etq_sequencer.sv
etq_queue_rules.sv
etq_fv_queues.sv
