// Window open and close pairing for one tone

module etq_window_rules
  import etq_pkg::*;
#(
    // Cycles from the word's own cycle to its close mask
    parameter int CLOSE_LATENCY = BOXCAR_LATENCY
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    // Words are compared as tags, so the upper bits go unread
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            [    WORD_COUNT_W-1:0] i_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   i_running,
    input logic                                   i_start,
    input logic                                   i_stop,
    // Window starts as delivered, CMD_LEAD cycles ahead of their word
    input etq_window_cmd_t                        i_cmd,
    // Closes of word W in cycle W + CLOSE_LATENCY, one entry per close sample. Only the
    // control fields are checked, so I and Q go unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input etq_result_t     [SAMPLES_PER_WORD-1:0] i_result,
    /* verilator lint_on UNUSEDSIGNAL */
    // Truncated closes of word W in cycle W + 1
    input logic            [SAMPLES_PER_WORD-1:0] i_overlap
);

  localparam int AGES = CMD_LEAD;
  localparam int SPAN_W = WINDOW_LEN_W + 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SAMPLES_PER_WORD-1:0] mask_t;

  typedef struct packed {
    mask_t                                         start;
    logic [SAMPLES_PER_WORD-1:0][WINDOW_LEN_W-1:0] len_m1;
  } starts_t;

  tag_t  word_tag;
  logic  cmd_valid;
  mask_t closed;
  mask_t closed_truncated;
  mask_t closed_aborted;

  assign word_tag  = i_word[TAG_W-1:0];
  assign cmd_valid = i_cmd.start != '0;

  // Read the close vector as masks
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      closed[k]           = i_result[k].valid;
      closed_truncated[k] = i_result[k].valid && i_result[k].truncated;
      closed_aborted[k]   = i_result[k].valid && i_result[k].aborted;
    end
  end

  // Carry the starts to their word, one age a cycle
  starts_t [AGES-1:0] age_r;
  starts_t            incoming;

  always_comb begin
    incoming = '0;
    if (cmd_valid) begin
      incoming.start  = i_cmd.start;
      incoming.len_m1 = i_cmd.len_m1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_running || i_stop) begin
      age_r <= '0;
    end else begin
      age_r[0] <= incoming;
      for (int a = 1; a < AGES; a++) age_r[a] <= age_r[a-1];
    end
  end

  // Reference window control: the word of this cycle and the first start of the next
  starts_t              now;
  logic                 next_first;
  logic                 open_r;
  logic    [SPAN_W-1:0] left_r;
  logic                 open_nxt;
  logic    [SPAN_W-1:0] left_nxt;
  mask_t                close_model;
  mask_t                truncated_model;
  mask_t                aborted_model;
  mask_t                cut;

  assign now        = age_r[CMD_LEAD-1];
  assign next_first = age_r[CMD_LEAD-2].start[0];

  always_comb begin
    open_nxt        = open_r;
    left_nxt        = left_r;
    close_model     = '0;
    truncated_model = '0;
    aborted_model   = '0;
    cut             = '0;
    if (i_running) begin
      for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
        if (now.start[o]) begin
          open_nxt = 1'b1;
          left_nxt = SPAN_W'(now.len_m1[o]);
        end
        if (o == SAMPLES_PER_WORD - 1) cut[o] = next_first && !i_stop;
        else cut[o] = now.start[o+1];
        if (open_nxt) begin
          if (left_nxt == '0) begin
            close_model[o] = 1'b1;
            open_nxt       = 1'b0;
          end else if (cut[o]) begin
            close_model[o]     = 1'b1;
            truncated_model[o] = 1'b1;
            open_nxt           = 1'b0;
          end else if (i_stop && o == SAMPLES_PER_WORD - 1) begin
            close_model[o]   = 1'b1;
            aborted_model[o] = 1'b1;
            open_nxt         = 1'b0;
          end else begin
            left_nxt = left_nxt - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      left_r <= '0;
    end else begin
      open_r <= open_nxt && !i_stop;
      left_r <= left_nxt;
    end
  end

  // Delay the expected closes to the cycle of the unit's close mask
  mask_t [CLOSE_LATENCY-1:0] close_r;
  mask_t [CLOSE_LATENCY-1:0] truncated_r;
  mask_t [CLOSE_LATENCY-1:0] aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_r     <= '0;
      truncated_r <= '0;
      aborted_r   <= '0;
    end else begin
      close_r[0]     <= close_model;
      truncated_r[0] <= truncated_model;
      aborted_r[0]   <= aborted_model;
      for (int k = 1; k < CLOSE_LATENCY; k++) begin
        close_r[k]     <= close_r[k-1];
        truncated_r[k] <= truncated_r[k-1];
        aborted_r[k]   <= aborted_r[k-1];
      end
    end
  end

  // Pair opens and closes in sample order, as start and end of packet
  starts_t [CLOSE_LATENCY-1:0] opened_r;
  logic                        paired_open_r;
  logic                        pair_error;
  logic                        paired_open_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= '0;
    end else begin
      opened_r[0] <= now;
      if (!i_running) opened_r[0] <= '0;
      for (int k = 1; k < CLOSE_LATENCY; k++) opened_r[k] <= opened_r[k-1];
    end
  end

  always_comb begin
    paired_open_nxt = paired_open_r;
    pair_error      = 1'b0;
    for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
      // A second open before a close
      if (opened_r[CLOSE_LATENCY-1].start[o]) begin
        if (paired_open_nxt) pair_error = 1'b1;
        paired_open_nxt = 1'b1;
      end
      // A close without an open
      if (closed[o]) begin
        if (!paired_open_nxt) pair_error = 1'b1;
        paired_open_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) paired_open_r <= 1'b0;
    else paired_open_r <= paired_open_nxt;
  end

  // One command per word, CMD_LEAD ahead, while running and not in the stop cycle
`ifdef FORMAL
  m_cmd :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !cmd_valid || (i_running && !i_stop && i_cmd.word == word_tag + tag_t'(CMD_LEAD)));
`else
  a_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !cmd_valid || (i_running && !i_stop && i_cmd.word == word_tag + tag_t'(CMD_LEAD)));
`endif

  // Every open is closed before the next, and nothing closes unopened
  a_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pair_error);

  // Closes, and so results, fall exactly on the samples of the reference, none lost
  a_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed == close_r[CLOSE_LATENCY-1]);
  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      closed_truncated == truncated_r[CLOSE_LATENCY-1] && closed_aborted == aborted_r[CLOSE_LATENCY-1]);

  a_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_overlap == truncated_r[0]);

  // Closes carry their word and offset, and sequence numbers in window order from START
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] seq_below[SAMPLES_PER_WORD];

  always_comb begin
    seq_below[0] = seq_r;
    for (int k = 1; k < SAMPLES_PER_WORD; k++) seq_below[k] = seq_below[k-1] + SEQ_W'(closed[k-1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) seq_r <= '0;
    else seq_r <= seq_r + SEQ_W'($countones(closed));
  end

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_sample
    a_close_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !closed[k] || (i_result[k].word == word_tag - tag_t'(CLOSE_LATENCY) &&
        i_result[k].offset == OFFSET_W'(k) && !i_result[k].state && !i_result[k].leak));
    a_sequence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !closed[k] || i_result[k].seq == seq_below[k]);
  end

  c_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) closed_truncated != '0);
  c_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) closed_aborted != '0);
  c_two_closes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) closed[0] && closed[SAMPLES_PER_WORD-1]);

endmodule
