etq_axil_rules.sv
etq_sim_bind.sv
