// Simulation checkers

`ifndef SYNTHESIS
bind etq_regs_axi etq_axil_rules u_axil_rules (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awaddr (i_s_axil_awaddr),
    .i_awvalid(i_s_axil_awvalid),
    .i_awready(o_s_axil_awready),
    .i_wdata  (i_s_axil_wdata),
    .i_wvalid (i_s_axil_wvalid),
    .i_wready (o_s_axil_wready),
    .i_bresp  (o_s_axil_bresp),
    .i_bvalid (o_s_axil_bvalid),
    .i_bready (i_s_axil_bready),
    .i_arvalid(i_s_axil_arvalid),
    .i_arready(o_s_axil_arready),
    .i_rdata  (o_s_axil_rdata),
    .i_rresp  (o_s_axil_rresp),
    .i_rvalid (o_s_axil_rvalid),
    .i_rready (i_s_axil_rready),
    .i_write  (o_write),
    .i_read   (o_read)
);

bind etq_timebase etq_run_rules u_run_rules (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (i_start),
    .i_stop      (i_stop),
    .i_word      (o_word),
    .i_running   (o_running),
    .i_run_start (o_start),
    .i_preroll   (o_preroll),
    .i_run_stop  (o_stop),
    .i_stopping  (o_stopping),
    .i_idle      (o_idle),
    .i_start_held(o_start_held)
);

bind etq_boxcar etq_window_rules u_window_rules (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_word   (i_word),
    .i_running(i_running),
    .i_start  (i_start),
    .i_stop   (i_stop),
    .i_cmd    (i_window_cmd),
    .i_result (o_close),
    .i_overlap(o_overlap)
);

// Results are numbered from zero in every run, so the record order is left to the proof
bind etq_result_stream etq_stream_rules #(
    .N_TONES    (N_TONES),
    .CHECK_ORDER(1'b0)
) u_stream_rules (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_result(i_record),
    .i_tdata (o_tdata),
    .i_tkeep (o_tkeep),
    .i_tvalid(o_tvalid),
    .i_tready(i_tready),
    .i_drop  (o_drop)
);

bind etq_branch etq_arm_rules #(
    .N_TONES(N_TONES),
    .N_DRIVE(N_DRIVE)
) u_arm_rules (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_word     (i_word),
    .i_running  (i_running),
    .i_start    (i_start),
    .i_stop     (i_stop),
    .i_result   (i_result),
    .i_wait_cmd (i_wait_cmd),
    .i_table    (i_table),
    .i_outcome  (o_outcome),
    .i_fb_start (o_fb_start),
    .i_timeout  (o_timeout),
    .i_collision(o_collision)
);

bind etq_sequencer etq_queue_sim_rules #(
    .N_TONES(N_TONES),
    .N_DRIVE(N_DRIVE)
) u_queue_rules (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_word           (i_word),
    .i_running        (i_running),
    .i_stop           (i_stop),
    .i_push_valid     (i_push_valid),
    .i_push_queue     (i_push_queue),
    .i_push_instr     (i_push_instr),
    .i_clear          (i_clear),
    .i_window_cmd     (o_window_cmd),
    .i_tone_freq_cmd  (o_tone_freq_cmd),
    .i_tone_phase_cmd (o_tone_phase_cmd),
    .i_play_cmd       (o_play_cmd),
    .i_drive_freq_cmd (o_drive_freq_cmd),
    .i_drive_phase_cmd(o_drive_phase_cmd),
    .i_wait_cmd       (o_wait_cmd),
    .i_outcome        (i_outcome),
    .i_late           (o_late),
    .i_illegal        (o_illegal)
);
`endif
