// Window control proof harness

module etq_fv_boxcar
  import etq_pkg::*;
(
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input logic                                                  i_start,
    input logic                                                  i_stop,
    input etq_window_cmd_t                                       i_window_cmd,
    // Free products, the cut of the NCO and mixer
    input logic signed     [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_i,
    input logic signed     [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_q
);

  typedef logic [SAMPLES_PER_WORD-1:0] mask_t;

  logic        [    WORD_COUNT_W-1:0] word;
  logic                               running;
  logic                               run_start;
  logic                               preroll;
  logic                               run_stop;
  logic                               stopping;
  logic                               idle;
  logic                               start_held;
  etq_result_t [SAMPLES_PER_WORD-1:0] result;
  mask_t                              overlap;

  // Start in reset
  logic                               started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_timebase u_timebase (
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

  etq_boxcar u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (word),
      .i_running   (running),
      .i_start     (run_start),
      .i_stop      (run_stop),
      .i_window_cmd(i_window_cmd),
      .i_prod_i    (i_prod_i),
      .i_prod_q    (i_prod_q),
      .o_close     (result),
      .o_overlap   (overlap)
  );

  etq_window_rules u_rules (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_word   (word),
      .i_running(running),
      .i_start  (run_start),
      .i_stop   (run_stop),
      .i_cmd    (i_window_cmd),
      .i_result (result),
      .i_overlap(overlap)
  );

endmodule
