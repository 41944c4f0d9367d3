// Decoder simulation checkers

`ifndef SYNTHESIS
bind etq_dec_rounds etq_dec_rounds_rules #(
    .D(D)
) u_rounds_rules (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_session_start  (i_session_start),
    .i_running        (i_running),
    .i_basis          (i_basis),
    .i_n_rounds       (i_n_rounds),
    .i_round_timeout  (i_round_timeout),
    .i_qubit_valid    (i_qubit_valid),
    .i_qubit_offset   (i_qubit_offset),
    .i_qubit_aborted  (i_qubit_aborted),
    .i_row_valid      (o_row_valid),
    .i_row_ready      (i_row_ready),
    .i_row_last       (o_row_last),
    .i_rounds_done    (o_rounds_done),
    .i_data_valid     (o_data_valid),
    .i_backlog        (o_backlog),
    .i_timeout        (o_timeout),
    .i_count_stale    (o_count_stale),
    .i_count_early    (o_count_early),
    .i_count_duplicate(o_count_duplicate),
    .i_count_missing  (o_count_missing)
);

// The controller has no size, so its checker sits in the engine, whose array gives the bound
bind etq_dec_engine etq_dec_ctrl_rules #(
    .SETTLE_MAX(etq_dec_pkg::window_rows(
        D
    ) * etq_dec_pkg::num_stab(
        D
    ) + etq_dec_pkg::REDUCE_STAGES + 1)
) u_ctrl_rules (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_session_start(i_session_start),
    .i_stop         (i_stop),
    .i_decode_limit (i_decode_limit),
    .i_window_full  (window_full_r),
    .i_last_decode  (commit_last_r),
    .i_any_change   (any_change_r),
    .i_any_odd      (any_odd_r),
    .i_phase        (phase),
    .i_decode_start (decode_start),
    .i_slide        (slide),
    .i_overrun      (overrun),
    .i_commit_valid (commit_valid),
    .i_commit_ready (i_commit_ready),
    .i_busy         (o_busy),
    .i_done         (o_done)
);

bind etq_dec_frame etq_dec_session_rules #(
    .D(D)
) u_session_rules (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_basis         (i_basis),
    .i_session_start (o_session_start),
    .i_running       (o_running),
    .i_stopping      (o_stopping),
    .i_session       (o_session),
    .i_commit_valid  (i_commit_valid),
    .i_commit_ready  (o_commit_ready),
    .i_commit_flips  (i_commit_flips),
    .i_commit_rows   (i_commit_rows),
    .i_commit_last   (i_commit_last),
    .i_commit_overrun(i_commit_overrun),
    .i_engine_busy   (i_engine_busy),
    .i_rec_valid     (o_rec_valid),
    .i_rec_data      (o_rec_data),
    .i_decode        (o_decode),
    .i_end           (o_end)
);

bind etq_dec_out etq_dec_out_rules u_out_rules (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_rec_valid(i_rec_valid),
    .i_rec_data (i_rec_data),
    .i_drop     (o_drop),
    .i_tdata    (o_rec_tdata),
    .i_tvalid   (o_rec_tvalid),
    .i_tlast    (o_rec_tlast),
    .i_tready   (i_rec_tready)
);
`endif
