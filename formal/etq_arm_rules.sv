// Branch arm rules against a reference decision model

module etq_arm_rules
  import etq_pkg::*;
#(
    parameter int N_TONES = 2,
    parameter int N_DRIVE = 2
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic          [ WORD_COUNT_W-1:0] i_word,
    input logic                              i_running,
    input logic                              i_start,
    input logic                              i_stop,
    input etq_result_t   [      N_TONES-1:0] i_result,
    input etq_wait_cmd_t [      N_DRIVE-1:0] i_wait_cmd,
    input etq_entry_t    [TABLE_ENTRIES-1:0] i_table,
    input etq_outcome_t  [      N_DRIVE-1:0] i_outcome,
    input etq_start_t    [      N_DRIVE-1:0] i_fb_start,
    input logic          [      N_DRIVE-1:0] i_timeout,
    input logic          [      N_DRIVE-1:0] i_collision
);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TABLE_ENTRIES-1:0] entry_set_t;

  tag_t word_tag;
  tag_t close_word;

  assign word_tag   = i_word[TAG_W-1:0];
  assign close_word = word_tag - tag_t'(RESULT_LATENCY);

  // Result vector after the results of this cycle
  logic [RV_W-1:0] rv_r;
  logic [RV_W-1:0] rv_now;
  logic [N_TONES-1:0] hit;

  always_comb begin
    rv_now = rv_r;
    for (int t = 0; t < N_TONES; t++) begin
      hit[t] = i_result[t].valid && !i_result[t].aborted;
      if (hit[t]) begin
        rv_now[t]           = i_result[t].state;
        rv_now[MAX_TONES+t] = i_result[t].leak;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) rv_r <= '0;
    else rv_r <= rv_now;
  end

  // First matching entry over the vector, for each arm's range
  entry_set_t match;

  always_comb begin
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      match[e] = i_table[e].enable && (((rv_now ^ i_table[e].value) & i_table[e].mask) == '0);
    end
  end

  // Reference arms
  logic [N_DRIVE-1:0]                  owed_r;
  tag_t [N_DRIVE-1:0]                  arm_word_r;
  logic [N_DRIVE-1:0][   OFFSET_W-1:0] arm_offset_r;
  logic [N_DRIVE-1:0][    N_TONES-1:0] left_r;
  tag_t [N_DRIVE-1:0]                  deadline_r;
  logic [N_DRIVE-1:0][ENTRY_IDX_W-1:0] first_r;
  logic [N_DRIVE-1:0][ENTRY_IDX_W-1:0] last_r;
  logic [N_DRIVE-1:0]                  decided_r;
  tag_t [N_DRIVE-1:0]                  handoff_r;
  logic [N_DRIVE-1:0]                  taken_r;
  logic [N_DRIVE-1:0]                  expired_r;
  logic [N_DRIVE-1:0][ENTRY_IDX_W-1:0] winner_r;

  logic [N_DRIVE-1:0][    N_TONES-1:0] counts;
  logic [N_DRIVE-1:0]                  reached;
  logic [N_DRIVE-1:0]                  satisfy;
  logic [N_DRIVE-1:0]                  expire;
  logic [N_DRIVE-1:0]                  found;
  logic [N_DRIVE-1:0][ENTRY_IDX_W-1:0] winner;
  logic [N_DRIVE-1:0]                  due;

  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      tag_t since;
      since = close_word - arm_word_r[d];

      // A tone counts on a result whose close sample is the arm's sample or later
      for (int t = 0; t < N_TONES; t++) begin
        counts[d][t] = hit[t] && !since[TAG_W-1] &&
            (since != '0 || i_result[t].offset >= arm_offset_r[d]);
      end

      // The arm is looked at once the results of its own word arrive
      reached[d] = !since[TAG_W-1];
      satisfy[d] = owed_r[d] && !decided_r[d] && reached[d] && ((left_r[d] & ~counts[d]) == '0);
      expire[d]  = owed_r[d] && !decided_r[d] && !satisfy[d] && (close_word == deadline_r[d]);

      found[d]   = 1'b0;
      winner[d]  = '0;
      for (int e = TABLE_ENTRIES - 1; e >= 0; e--) begin
        if (match[e] && ENTRY_IDX_W'(e) >= first_r[d] && ENTRY_IDX_W'(e) <= last_r[d]) begin
          found[d]  = 1'b1;
          winner[d] = ENTRY_IDX_W'(e);
        end
      end

      due[d] = owed_r[d] && decided_r[d] && (word_tag == handoff_r[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      if (!i_rst_n || i_stop || due[d]) begin
        owed_r[d]    <= 1'b0;
        decided_r[d] <= 1'b0;
      end else if (i_wait_cmd[d].valid) begin
        owed_r[d]       <= 1'b1;
        decided_r[d]    <= 1'b0;
        arm_word_r[d]   <= i_wait_cmd[d].word;
        arm_offset_r[d] <= i_wait_cmd[d].offset;
        left_r[d]       <= i_wait_cmd[d].tone_mask[N_TONES-1:0];
        deadline_r[d]   <= i_wait_cmd[d].word + tag_t'(i_wait_cmd[d].timeout);
        first_r[d]      <= i_wait_cmd[d].first;
        last_r[d]       <= i_wait_cmd[d].last;
      end else if (satisfy[d]) begin
        decided_r[d] <= 1'b1;
        handoff_r[d] <= close_word + tag_t'(HANDOFF);
        taken_r[d]   <= found[d];
        expired_r[d] <= 1'b0;
        winner_r[d]  <= winner[d];
      end else if (expire[d]) begin
        decided_r[d] <= 1'b1;
        handoff_r[d] <= deadline_r[d] + tag_t'(HANDOFF);
        taken_r[d]   <= 1'b0;
        expired_r[d] <= 1'b1;
      end else if (owed_r[d] && reached[d]) begin
        left_r[d] <= left_r[d] & ~counts[d];
      end
    end
  end

  // Expected starts: the lowest taken arm of a channel wins it
  etq_start_t [N_DRIVE-1:0] start_expected;
  logic       [N_DRIVE-1:0] collision_expected;

  always_comb begin
    for (int c = 0; c < N_DRIVE; c++) begin
      int requests;
      requests = 0;
      start_expected[c] = '0;
      for (int d = N_DRIVE - 1; d >= 0; d--) begin
        if (due[d] && taken_r[d] && i_table[winner_r[d]].act_enable[c]) begin
          start_expected[c].valid = 1'b1;
          start_expected[c].wave  = i_table[winner_r[d]].act_wave[c];
          requests++;
        end
      end
      collision_expected[c] = requests > 1;
    end
  end

  // Waits reach the unit only while running, never in the stop cycle, one per channel
  // until its outcome, and CMD_LEAD words ahead
`ifdef FORMAL
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_wait_rules
    m_wait :
    assume property (@(posedge i_clk)
        !i_wait_cmd[d].valid || (i_running && !i_stop && !owed_r[d] &&
        i_wait_cmd[d].word == word_tag + tag_t'(CMD_LEAD)));
  end
`endif

  // One outcome per armed wait, at its hand-off cycle, and none otherwise
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_outcome
    a_outcome_when :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_outcome[d].valid == due[d]);
    a_outcome_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !due[d] || (i_outcome[d].taken == taken_r[d] && i_outcome[d].timeout == expired_r[d]));
    a_timeout :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_timeout[d] == (due[d] && expired_r[d]));

    // An armed wait resolves by its deadline plus the hand-off
    tag_t margin;

    assign margin = tag_diff(deadline_r[d] + tag_t'(HANDOFF), word_tag);

    a_resolve_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !owed_r[d] || due[d] || (!margin[TAG_W-1] && margin != '0));

    c_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) due[d] && taken_r[d]);
    c_not_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) due[d] && !taken_r[d] && !expired_r[d]);
    c_expired :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) due[d] && expired_r[d]);
  end

  // A start only for a taken arm, on sample 0 of its fixed word
  for (genvar c = 0; c < N_DRIVE; c++) begin : g_start
    a_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fb_start[c].valid == start_expected[c].valid &&
        (!start_expected[c].valid || (i_fb_start[c].wave == start_expected[c].wave &&
        i_fb_start[c].offset == '0)));
    a_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_collision[c] == collision_expected[c]);
  end

  c_collision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) collision_expected != '0);

endmodule
