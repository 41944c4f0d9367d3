etq_axil_rules.sv
etq_run_rules.sv
etq_window_rules.sv
etq_stream_rules.sv
etq_arm_rules.sv
etq_queue_sim_rules.sv
etq_sim_bind.sv
