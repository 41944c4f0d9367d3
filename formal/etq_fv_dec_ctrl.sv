// Engine phase controller proof harness

module etq_fv_dec_ctrl
  import etq_dec_pkg::*;
#(
    parameter int SETTLE_MAX  = 28,
    parameter bit CHECK_LIMIT = 1'b0,
    // Largest DECODE_LIMIT tried, or zero for any
    parameter int LIMIT_MAX   = 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_session_start,
    input logic               i_stop,
    input logic [LIMIT_W-1:0] i_decode_limit,
    input logic               i_window_full,
    input logic               i_last_decode,
    input logic               i_any_change,
    input logic               i_any_odd,
    input logic               i_commit_ready
);

  logic [        2:0] phase;
  logic [        2:0] phase_next;
  logic               decode_start;
  logic               slide;
  logic               overrun;
  logic               commit_valid;
  logic               busy;
  logic               done;
  logic               started_r = 1'b0;
  logic [LIMIT_W-1:0] limit_r;

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Hold DECODE_LIMIT from reset on, as the register file does within a session
  always_ff @(posedge i_clk) limit_r <= i_decode_limit;

  m_limit_held :
  assume property (@(posedge i_clk) !started_r || i_decode_limit == limit_r);

  if (LIMIT_MAX != 0) begin : g_limit
    m_limit_small :
    assume property (@(posedge i_clk) i_decode_limit <= LIMIT_W'(LIMIT_MAX));
  end

  etq_dec_engine_ctrl u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_session_start(i_session_start),
      .i_stop         (i_stop),
      .i_decode_limit (i_decode_limit),
      .i_window_full  (i_window_full),
      .i_last_decode  (i_last_decode),
      .i_any_change   (i_any_change),
      .i_any_odd      (i_any_odd),
      .o_phase        (phase),
      .o_phase_next   (phase_next),
      .o_decode_start (decode_start),
      .o_slide        (slide),
      .o_overrun      (overrun),
      .o_commit_valid (commit_valid),
      .i_commit_ready (i_commit_ready),
      .o_busy         (busy),
      .o_done         (done)
  );

  etq_dec_ctrl_rules #(
      .SETTLE_MAX (SETTLE_MAX),
      .CHECK_LIMIT(CHECK_LIMIT)
  ) u_rules (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_session_start(i_session_start),
      .i_stop         (i_stop),
      .i_decode_limit (i_decode_limit),
      .i_window_full  (i_window_full),
      .i_last_decode  (i_last_decode),
      .i_any_change   (i_any_change),
      .i_any_odd      (i_any_odd),
      .i_phase        (phase),
      .i_decode_start (decode_start),
      .i_slide        (slide),
      .i_overrun      (overrun),
      .i_commit_valid (commit_valid),
      .i_commit_ready (i_commit_ready),
      .i_busy         (busy),
      .i_done         (done)
  );

endmodule
