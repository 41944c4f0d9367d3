etq_pkg.sv
etq_dec_pkg.sv
etq_regs_axi.sv
etq_sat_count.sv
etq_dec_regs.sv
etq_dec_intake.sv
etq_dec_fifo.sv
etq_dec_count.sv
etq_dec_data.sv
etq_dec_rounds.sv
etq_dec_pe.sv
etq_dec_engine_ctrl.sv
etq_dec_engine.sv
etq_dec_frame.sv
etq_dec_out.sv
etq_dec_top.sv
-F ../formal/etq_dec_sim.f
