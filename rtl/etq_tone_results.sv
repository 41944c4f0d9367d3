// Result paths, one tone

module etq_tone_results
  import etq_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Words are compared as TAG_W-bit tags, so the upper bits are unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [    WORD_COUNT_W-1:0] i_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 i_start,
    input  etq_result_t   [SAMPLES_PER_WORD-1:0] i_close,
    input  etq_disc_cfg_t                        i_cfg,
    output etq_result_t                          o_fixed,
    output etq_result_t                          o_record
);

  localparam int STAGES = RESULT_LATENCY - BOXCAR_LATENCY;
  localparam int CLOSE_DEPTH = 12;
  localparam int FIXED_DEPTH = 16;
  localparam int FIXED_PTR_W = $clog2(FIXED_DEPTH);
  localparam int FIXED_COUNT_W = $clog2(FIXED_DEPTH + 1);

  // The live set reaches the line two cycles after its COMMIT write is accepted and the
  // discriminators take it a cycle later. A result whose close word is 32 or more words before
  // that write must see the old set, so the serial path must take a close no later than 34
  // cycles after its close word. It is held to 32.
  localparam int COMMIT_OLD = 32;

  typedef struct packed {
    logic [TAG_W-1:0]    word;
    logic [OFFSET_W-1:0] offset;
    logic [SEQ_W-1:0]    seq;
    logic                state;
    logic                leak;
  } decision_t;

  // Fixed path
  logic        [SAMPLES_PER_WORD-1:0] close_valid;
  logic        [SAMPLES_PER_WORD-1:0] any_valid;
  etq_result_t [SAMPLES_PER_WORD-1:0] candidate;
  etq_result_t                        last_close;
  etq_result_t                        fixed;

  // Serial path
  etq_result_t                        queued;
  logic                               queued_last;
  etq_result_t                        serial;
  logic        [          STAGES-1:0] marker_r;

  // Decisions of the fixed path, waiting for their records
  decision_t   [     FIXED_DEPTH-1:0] decision_r;
  logic        [     FIXED_PTR_W-1:0] decision_head_r;
  logic        [     FIXED_PTR_W-1:0] decision_tail_r;
  logic        [   FIXED_COUNT_W-1:0] decision_count_r;
  logic                               decision_push;
  logic                               decision_pop;
  decision_t                          decision;

  // Records
  logic signed [           TAG_W-1:0] serial_age;
  etq_result_t                        record_nxt;
  etq_result_t                        record_r;

  // Pick the word's last close by a tree of two-way choices, each taking the upper side when
  // any of its closes is valid
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      close_valid[k] = i_close[k].valid;
    end
    candidate = i_close;
    any_valid = close_valid;
    for (int span = 1; span < SAMPLES_PER_WORD; span = span * 2) begin
      for (int g = 0; g < SAMPLES_PER_WORD / (2 * span); g++) begin
        candidate[g] = any_valid[2*g+1] ? candidate[2*g+1] : candidate[2*g];
        any_valid[g] = any_valid[2*g+1] || any_valid[2*g];
      end
    end
    last_close = candidate[0];
  end

  // Each discriminator registers its own copy of the live set, whole, a cycle ahead of its
  // results, because one copy for both paths missed the clock
  etq_discriminator u_fixed (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_result(last_close),
      .i_cfg   (i_cfg),
      .o_result(fixed)
  );

  assign o_fixed = fixed;

  // Queue every close of the word, the last one as a marker
  etq_close_buffer #(
      .DEPTH(CLOSE_DEPTH)
  ) u_close_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_close(i_close),
      .o_close(queued),
      .o_last (queued_last)
  );

  etq_discriminator u_serial (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_result(queued),
      .i_cfg   (i_cfg),
      .o_result(serial)
  );

  // Carry the marker beside the serial discriminator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) marker_r <= '0;
    else marker_r <= {marker_r[STAGES-2:0], queued_last};
  end

  // Keep the fixed path's decisions until their markers leave
  assign decision_push = fixed.valid;
  assign decision_pop  = marker_r[STAGES-1];
  assign decision      = decision_r[decision_head_r];

  always_ff @(posedge i_clk) begin
    if (decision_push) begin
      decision_r[decision_tail_r].word   <= fixed.word;
      decision_r[decision_tail_r].offset <= fixed.offset;
      decision_r[decision_tail_r].seq    <= fixed.seq;
      decision_r[decision_tail_r].state  <= fixed.state;
      decision_r[decision_tail_r].leak   <= fixed.leak;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_head_r  <= '0;
      decision_tail_r  <= '0;
      decision_count_r <= '0;
    end else begin
      decision_head_r <= decision_head_r + FIXED_PTR_W'(decision_pop);
      decision_tail_r <= decision_tail_r + FIXED_PTR_W'(decision_push);
      decision_count_r <= decision_count_r + FIXED_COUNT_W'(decision_push) -
          FIXED_COUNT_W'(decision_pop);
    end
  end

  // Give a marker the bits that the branch unit used
  always_comb begin
    record_nxt = serial;
    if (decision_pop) begin
      record_nxt.state = decision.state;
      record_nxt.leak  = decision.leak;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) record_r.valid <= 1'b0;
    else record_r.valid <= record_nxt.valid;
  end

  always_ff @(posedge i_clk) begin
    record_r.word      <= record_nxt.word;
    record_r.offset    <= record_nxt.offset;
    record_r.seq       <= record_nxt.seq;
    record_r.truncated <= record_nxt.truncated;
    record_r.aborted   <= record_nxt.aborted;
    record_r.state     <= record_nxt.state;
    record_r.leak      <= record_nxt.leak;
    record_r.i         <= record_nxt.i;
    record_r.q         <= record_nxt.q;
  end

  assign o_record = record_r;

  // Closes of one word share their word tag
  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_word_check
    a_close_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_close[k].valid |-> i_close[k].word == last_close.word);
  end

  // Fixed results arrive RESULT_LATENCY cycles after their close word
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fixed.valid |-> fixed.word == TAG_W'(i_word - WORD_COUNT_W'(RESULT_LATENCY)));

  // The serial path samples the set inside the commit window
  assign serial_age = tag_diff(i_word[TAG_W-1:0], queued.word);

  a_serial_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queued.valid |-> serial_age >= 0 && int'(serial_age) <= COMMIT_OLD);

  // A marker meets the decision of its own window
  a_marker_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision_pop |->
        decision_count_r != '0 && serial.valid && decision.word == serial.word &&
        decision.offset == serial.offset && decision.seq == serial.seq);

  // Decisions never overflow
  a_decision_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decision_push && !decision_pop |-> decision_count_r < FIXED_COUNT_W'(FIXED_DEPTH));

  // One fixed result and one marker per word with closes
  a_fixed_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|close_valid) |-> ##STAGES fixed.valid);

endmodule
