// Result path proof harness

module etq_fv_tone_results
  import etq_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    // Free closes, the cut of the boxcar
    input etq_result_t   [SAMPLES_PER_WORD-1:0] i_close,
    input etq_disc_cfg_t                        i_cfg,
    // Symbolic sequence number of the watched close
    input logic          [           SEQ_W-1:0] i_watch
);

  // Closes beyond one a word that may wait at once, as the rate bound allows
  localparam int BURST_EXCESS = 9;
  localparam int LEVEL_W = 5;
  localparam int COUNT_W = 8;

  typedef logic [SAMPLES_PER_WORD-1:0] mask_t;
  typedef logic [SEQ_W-1:0] seq_t;

  logic        [WORD_COUNT_W-1:0] word_r;
  etq_result_t                    fixed;
  etq_result_t                    record;

  // Start in reset
  logic                           started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Count words from reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) word_r <= '0;
    else word_r <= word_r + 1'b1;
  end

  etq_tone_results u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_word  (word_r),
      .i_start (1'b0),
      .i_close (i_close),
      .i_cfg   (i_cfg),
      .o_fixed (fixed),
      .o_record(record)
  );

  // Closes as the boxcar gives them: their own word and offset, numbered in window order,
  // their low I and Q bits and flags a function of the number, and within the rate bound
  mask_t                      closed;
  seq_t  [SAMPLES_PER_WORD:0] number;
  logic  [       LEVEL_W-1:0] level_r;
  logic  [       LEVEL_W-1:0] level_sum;
  seq_t                       in_next_r;

  always_comb begin
    number[0] = in_next_r;
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      closed[k]   = i_close[k].valid;
      number[k+1] = number[k] + seq_t'(closed[k]);
    end
    level_sum = level_r + LEVEL_W'($countones(closed));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r   <= '0;
      in_next_r <= '0;
    end else begin
      level_r   <= (level_sum == '0) ? '0 : level_sum - 1'b1;
      in_next_r <= number[SAMPLES_PER_WORD];
    end
  end

  always_comb begin
    if (!i_rst_n) assume (closed == '0);
    assume (level_sum <= LEVEL_W'(BURST_EXCESS + 1));
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      if (closed[k]) begin
        assume (i_close[k].word == word_r[TAG_W-1:0] - TAG_W'(BOXCAR_LATENCY));
        assume (i_close[k].offset == OFFSET_W'(k));
        assume (i_close[k].seq == number[k]);
        assume (i_close[k].i[SEQ_W-1:0] == number[k]);
        assume (i_close[k].q[SEQ_W-1:0] == ~number[k]);
        assume (i_close[k].truncated == number[k][0] && i_close[k].aborted == number[k][1]);
        assume (!i_close[k].state && !i_close[k].leak);
      end
    end
  end

  // Hold the watched number
  seq_t watch_r;

  always_ff @(posedge i_clk) watch_r <= i_watch;

  always_comb begin
    if (started_r) assume (i_watch == watch_r);
  end

  // Reference: records leave in window order, one per close, with the payload they came with
  seq_t               out_next_r;
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_next_r <= '0;
      held_r     <= '0;
    end else begin
      out_next_r <= out_next_r + seq_t'(record.valid);
      held_r <= held_r + COUNT_W'($countones(closed)) - COUNT_W'(record.valid);
    end
  end

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !record.valid || (record.seq == out_next_r && record.i[SEQ_W-1:0] == record.seq &&
      record.q[SEQ_W-1:0] == ~record.seq && record.truncated == record.seq[0] &&
      record.aborted == record.seq[1]));
  a_record_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record.valid || held_r != '0);

  // The watched close: its fixed result, if it was its word's last close, and its record
  logic watch_in_r;
  logic watch_last_r;
  logic watch_fixed_r;
  logic watch_state_r;
  logic watch_leak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_in_r    <= 1'b0;
      watch_last_r  <= 1'b0;
      watch_fixed_r <= 1'b0;
    end else begin
      for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
        if (closed[k] && number[k] == watch_r) begin
          watch_in_r   <= 1'b1;
          watch_last_r <= number[k+1] == number[SAMPLES_PER_WORD];
        end
      end
      if (fixed.valid && fixed.seq == watch_r) begin
        watch_fixed_r <= 1'b1;
        watch_state_r <= fixed.state;
        watch_leak_r  <= fixed.leak;
      end
    end
  end

  // The fixed path delivers exactly the last close of each word
  a_fixed_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fixed.valid && fixed.seq == watch_r) || (watch_in_r && watch_last_r && !watch_fixed_r));

  // A word's last close leaves with the fixed path's state and leakage
  a_marker_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(record.valid && record.seq == watch_r && watch_last_r) || (watch_fixed_r &&
      record.state == watch_state_r && record.leak == watch_leak_r));

  c_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_r >= COUNT_W'(BURST_EXCESS + 1));
  c_marker :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      record.valid && record.seq == watch_r && watch_last_r && watch_in_r);

endmodule
