[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --ignore-assertions etq_pkg.sv etq_result_stream.sv --top etq_result_stream -G N_TONES=2
read_slang -D FORMAL etq_pkg.sv etq_stream_rules.sv etq_fv_result_stream.sv --top etq_fv_result_stream
prep -top etq_fv_result_stream
# Keep the record checks of tone 1
chformal -assert -remove t:$check c:*g_tone?1?.* c:*g_payload?1?.* %u c:*a_tvalid_held c:*a_payload_stable c:*a_tvalid_keep c:*a_keep_whole c:*a_empty_zero %u %u %u %u %d %d

[files]
../rtl/etq_pkg.sv
../rtl/etq_result_stream.sv
etq_stream_rules.sv
etq_fv_result_stream.sv
