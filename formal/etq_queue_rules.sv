// Queue accounting rules for one instruction queue

module etq_queue_rules
  import etq_pkg::*;
#(
    parameter bit DRIVE = 1'b0
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic            [ WORD_COUNT_W-1:0] i_word,
    input logic                                i_running,
    input logic                                i_stop,
    // Accepted pushes, tagged with their push number in arg[31:16], windows also in arg[15:0]
    input logic                                i_push,
    input etq_instr_t                          i_push_instr,
    input logic            [QUEUE_LEVEL_W-1:0] i_level,
    // Command buses of the queue, PLAY, SET_FREQ, SET_PHASE, WAIT_BRANCH and the window
    // starts, each window tagged with its push number in its length
    input etq_cmd_t        [              2:0] i_cmd,
    input etq_wait_cmd_t                       i_wait_cmd,
    input etq_window_cmd_t                     i_window_cmd,
    input etq_outcome_t                        i_outcome,
    input logic                                i_illegal,
    input logic                                i_late,
    // Skip count that every WAIT_BRANCH of the trace carries
    input logic            [       SKIP_W-1:0] i_skip
);

  localparam int TAG_COUNT_W = 16;
  localparam int BUSES = 5;
  localparam int WAIT_BUS = 3;
  localparam int WINDOW_BUS = 4;

  typedef logic [TAG_COUNT_W-1:0] count_t;
  typedef logic [TAG_W-1:0] tag_t;

  tag_t                          word_tag;
  count_t                        pushed_r;
  count_t                        next_r;
  count_t                        next_nxt;
  logic                          owed_r;
  logic                          late_seen_r;
  logic                          on_time;
  count_t                        wait_number_r;
  logic   [           BUSES-1:0] delivered;
  count_t [           BUSES-1:0] number;
  tag_t   [           BUSES-1:0] target;
  count_t [SAMPLES_PER_WORD-1:0] window_number;
  logic                          window_order;
  logic                          one_bus;
  logic   [     QUEUE_LEVEL_W:0] unissued;
  count_t                        waiting;

  assign word_tag = i_word[TAG_W-1:0];

  // Gather the deliveries of this cycle
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      delivered[k] = i_cmd[k].valid;
      number[k]    = i_cmd[k].arg[ARG_W-1-:TAG_COUNT_W];
      target[k]    = i_cmd[k].word;
    end
    delivered[WAIT_BUS]   = i_wait_cmd.valid;
    number[WAIT_BUS]      = i_wait_cmd.timeout;
    target[WAIT_BUS]      = i_wait_cmd.word;
    delivered[WINDOW_BUS] = i_window_cmd.start != '0;
    number[WINDOW_BUS]    = next_r;
    target[WINDOW_BUS]    = i_window_cmd.word;
    one_bus               = (delivered & (delivered - 1'b1)) == '0;
  end

  // Number the window starts of a word in sample order
  always_comb begin
    window_order = 1'b1;
    window_number[0] = next_r;
    for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
      if (o > 0) window_number[o] = window_number[o-1] + count_t'(i_window_cmd.start[o-1]);
      if (i_window_cmd.start[o] && i_window_cmd.len_m1[o] != WINDOW_LEN_W'(window_number[o])) begin
        window_order = 1'b0;
      end
    end
  end

  // Step the next expected push number past each delivery, and past the skip of a
  // taken outcome
  always_comb begin
    next_nxt = next_r;
    for (int k = 0; k < WINDOW_BUS; k++) begin
      if (delivered[k]) next_nxt = number[k] + 1'b1;
    end
    if (delivered[WINDOW_BUS]) next_nxt = next_r + count_t'($countones(i_window_cmd.start));
    if (i_outcome.valid && i_outcome.taken) next_nxt = wait_number_r + 1'b1 + count_t'(i_skip);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r    <= '0;
      next_r      <= '0;
      owed_r      <= 1'b0;
      late_seen_r <= 1'b0;
    end else begin
      late_seen_r <= late_seen_r || i_late;
      pushed_r <= pushed_r + count_t'(i_push);
      // A STOP discards every instruction pushed so far
      if (i_stop) next_r <= pushed_r;
      else next_r <= next_nxt;
      if (i_stop || i_outcome.valid) owed_r <= 1'b0;
      else if (i_wait_cmd.valid) owed_r <= 1'b1;
      if (i_wait_cmd.valid) wait_number_r <= number[WAIT_BUS];
    end
  end

  assign unissued = {1'b0, i_level};
  assign on_time  = !late_seen_r && !i_late;
  assign waiting  = pushed_r - next_r;

`ifdef FORMAL
  // Check that the harness numbers its pushes and answers only a delivered wait
  a_push_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_push || i_push_instr.arg[ARG_W-1-:TAG_COUNT_W] == pushed_r);
  a_window_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_push || i_push_instr.opcode != OP_WINDOW ||
      i_push_instr.arg[WINDOW_LEN_W-1:0] == WINDOW_LEN_W'(pushed_r));
  a_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_outcome.valid || (owed_r && !i_wait_cmd.valid &&
      !(i_outcome.taken && i_outcome.timeout)));
`endif

  // Commands of a program on time leave in push order, one a cycle, none lost, repeated
  // or skipped without cause. A late instruction can share a word with the next one.
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !on_time || ((!delivered[0] || number[0] == next_r) && (!delivered[1] ||
      number[1] == next_r) && (!delivered[2] || number[2] == next_r) && (!delivered[3] ||
      number[3] == next_r) && window_order));
  a_one_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !on_time || one_bus);
  a_no_illegal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !on_time || !i_illegal);

  // Commands reach their units CMD_LEAD words ahead, only while running, never in the
  // stop cycle
  for (genvar k = 0; k < BUSES; k++) begin : g_bus
    a_lead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !delivered[k] || (i_running && !i_stop && target[k] == word_tag + tag_t'(CMD_LEAD)));
  end

  // Remember the word and sample of the first pushes, enough for a proof's depth
  localparam int NOTED = 8;
  localparam int NOTED_W = $clog2(NOTED);

  tag_t [NOTED-1:0]               noted_word_r;
  logic [NOTED-1:0][OFFSET_W-1:0] noted_offset_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      noted_word_r[pushed_r[NOTED_W-1:0]]   <= i_push_instr.sample[OFFSET_W+:TAG_W];
      noted_offset_r[pushed_r[NOTED_W-1:0]] <= i_push_instr.sample[OFFSET_W-1:0];
    end
  end

  // A command on time is for its own word, and a window start on its own sample
  for (genvar k = 0; k < WINDOW_BUS; k++) begin : g_own_word
    a_own_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !on_time || !delivered[k] || number[k] >= count_t'(NOTED) ||
        target[k] == noted_word_r[number[k][NOTED_W-1:0]]);
  end

  for (genvar o = 0; o < SAMPLES_PER_WORD; o++) begin : g_own_sample
    a_own_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !on_time || !i_window_cmd.start[o] || window_number[o] >= count_t'(NOTED) ||
        (i_window_cmd.word == noted_word_r[window_number[o][NOTED_W-1:0]] &&
        noted_offset_r[window_number[o][NOTED_W-1:0]] == OFFSET_W'(o)));
  end

  // Every pushed instruction is unissued, pending or gone
  a_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting[TAG_COUNT_W-1] || (count_t'(unissued) <= waiting &&
      waiting <= count_t'(unissued) + count_t'(PENDING_DEPTH)));

  // A queue that waits delivers nothing
  a_wait_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_r || delivered == '0);

  c_delivered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) delivered != '0 && next_r >= 2);
  if (DRIVE) begin : g_wait_cover
    c_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_outcome.valid && i_outcome.taken && i_skip != '0);
    c_resumed :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        delivered != '0 && wait_number_r != '0 &&
        next_r == wait_number_r + 1'b1 + count_t'(i_skip) && i_skip != '0);
  end

endmodule
