// Window control proof harness

module etq_fv_boxcar
  import etq_pkg::*;
(
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_start,
    input logic                                              i_stop,
    input etq_cmd_t                                          i_window_cmd,
    // Free products, the cut of the NCO and mixer
    input logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_i,
    input logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_q
);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SAMPLES_PER_WORD-1:0] mask_t;

  logic            [WORD_COUNT_W-1:0] word;
  logic                               running;
  logic                               run_start;
  logic                               run_stop;
  logic                               stopping;
  logic                               idle;
  logic                               start_held;
  etq_result_t     [             1:0] result;
  logic                               overlap;
  etq_window_cmd_t                    window_starts;
  mask_t                              close;
  mask_t                              truncated;
  mask_t                              aborted;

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
      .o_result    (result),
      .o_overlap   (overlap)
  );

  // Map the one-start command onto the start bus, and the results onto close masks
  always_comb begin
    window_starts                             = '0;
    window_starts.word                        = i_window_cmd.word;
    window_starts.start[i_window_cmd.offset]  = 1'b1;
    window_starts.len_m1[i_window_cmd.offset] = i_window_cmd.arg[WINDOW_LEN_W-1:0];
    close                                     = '0;
    truncated                                 = '0;
    aborted                                   = '0;
    for (int l = 0; l < 2; l++) begin
      if (result[l].valid) begin
        close[result[l].offset]     = 1'b1;
        truncated[result[l].offset] = result[l].truncated;
        aborted[result[l].offset]   = result[l].aborted;
      end
    end
  end

  etq_window_rules u_rules (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_word     (word),
      .i_running  (running),
      .i_stop     (run_stop),
      .i_cmd_valid(i_window_cmd.valid),
      .i_cmd      (window_starts),
      .i_close    (close),
      .i_truncated(truncated),
      .i_aborted  (aborted)
  );

  // Results carry their close word, and sequence numbers in window order from START
  logic [SEQ_W-1:0] seq_r;
  logic [      1:0] valid;
  logic             later_first;

  assign valid       = {result[1].valid, result[0].valid};
  assign later_first = valid == 2'b11 && result[0].offset > result[1].offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_start) seq_r <= '0;
    else seq_r <= seq_r + SEQ_W'(valid[0]) + SEQ_W'(valid[1]);
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    a_close_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !result[l].valid || result[l].word == word[TAG_W-1:0] - tag_t'(BOXCAR_LATENCY));
  end

  a_distinct_offsets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid != 2'b11 || result[0].offset != result[1].offset);
  a_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!valid[0] || result[0].seq == seq_r + SEQ_W'(later_first)) &&
      (!valid[1] || result[1].seq == seq_r + SEQ_W'(valid[0] && !later_first)));

endmodule
