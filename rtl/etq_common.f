etq_pkg.sv
etq_sine_pkg.sv
etq_ram_1r1w.sv
etq_ram_1rw.sv
etq_timebase.sv
etq_seq_pkg.sv
etq_seq_dispatch.sv
etq_seq_queue.sv
etq_sequencer.sv
etq_nco.sv
etq_mixer.sv
etq_boxcar.sv
etq_discriminator.sv
etq_close_buffer.sv
etq_tone_results.sv
etq_readout_line.sv
etq_branch.sv
etq_pulse_player.sv
etq_result_stream.sv
etq_regs_axi.sv
etq_sat_count.sv
etq_regs_counters.sv
etq_regs_env.sv
etq_regs.sv
etq_top.sv
-F ../formal/etq_sim.f
