etq_dec_rounds_rules.sv
etq_dec_ctrl_rules.sv
etq_dec_session_rules.sv
etq_dec_out_rules.sv
etq_dec_sim_bind.sv
