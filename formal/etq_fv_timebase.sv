// Timebase proof harness

module etq_fv_timebase
  import etq_pkg::*;
#(
    parameter bit CHECK_PREROLL = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_stop
);

  logic [WORD_COUNT_W-1:0] word;
  logic                    running;
  logic                    run_start;
  logic                    preroll;
  logic                    run_stop;
  logic                    stopping;
  logic                    idle;
  logic                    start_held;

  // Start in reset
  logic                    started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_timebase u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_stop      (i_stop),
      .o_word      (word),
      .o_running   (running),
      .o_start     (run_start),
      .o_preroll   (preroll),
      .o_stop      (run_stop),
      .o_stopping  (stopping),
      .o_idle      (idle),
      .o_start_held(start_held)
  );

  etq_run_rules #(
      .CHECK_PREROLL(CHECK_PREROLL)
  ) u_rules (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_stop      (i_stop),
      .i_word      (word),
      .i_running   (running),
      .i_run_start (run_start),
      .i_preroll   (preroll),
      .i_run_stop  (run_stop),
      .i_stopping  (stopping),
      .i_idle      (idle),
      .i_start_held(start_held)
  );

endmodule
