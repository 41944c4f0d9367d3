// Feedback branch unit

module etq_branch
  import etq_pkg::*;
#(
    parameter int N_TONES = 16,
    parameter int N_DRIVE = 16
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Words are compared as TAG_W-bit tags, so the upper bits are unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [ WORD_COUNT_W-1:0] i_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              i_running,
    input  logic                              i_start,
    input  logic                              i_stop,
    input  etq_result_t   [      N_TONES-1:0] i_result,
    input  etq_wait_cmd_t [      N_DRIVE-1:0] i_wait_cmd,
    input  etq_entry_t    [TABLE_ENTRIES-1:0] i_table,
    output etq_outcome_t  [      N_DRIVE-1:0] o_outcome,
    output etq_start_t    [      N_DRIVE-1:0] o_fb_start,
    output logic          [      N_DRIVE-1:0] o_timeout,
    output logic          [      N_DRIVE-1:0] o_collision
);

  localparam int SPAN_W = TIMEOUT_W + 1;

  // Register stages ahead of the hold line (word compare, vector and arm check,
  // table match, range pick). The first hold stage takes the resolved starts.
  localparam int DECIDE_STAGES = 4;
  localparam int DECISION_CYCLES = HANDOFF - RESULT_LATENCY;
  localparam int HOLD_STAGES = DECISION_CYCLES - DECIDE_STAGES;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TABLE_ENTRIES-1:0] entry_set_t;
  typedef logic [N_DRIVE-1:0] arm_set_t;

  typedef struct packed {
    etq_outcome_t [N_DRIVE-1:0] outcome;
    etq_start_t [N_DRIVE-1:0]   start;
    logic [N_DRIVE-1:0]         collision;
  } handoff_t;

  // Keep the lowest set bit, with a prefix OR of log depth
  function automatic entry_set_t lowest_entry(input entry_set_t bits);
    entry_set_t below;
    below = bits << 1;
    for (int span = 1; span < TABLE_ENTRIES; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic arm_set_t lowest_arm(input arm_set_t bits);
    arm_set_t below;
    below = bits << 1;
    for (int span = 1; span < N_DRIVE; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  tag_t word_tag;

  assign word_tag = i_word[TAG_W-1:0];

  // Wait commands
  logic       [    N_DRIVE-1:0]                                  wait_valid_r;
  logic       [    N_DRIVE-1:0]                                  wait_valid_nxt;
  tag_t       [    N_DRIVE-1:0]                                  wait_word_r;
  logic       [    N_DRIVE-1:0][   OFFSET_W-1:0]                 wait_offset_r;
  logic       [    N_DRIVE-1:0][    N_TONES-1:0]                 wait_mask_r;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 wait_first_r;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 wait_last_r;
  logic       [    N_DRIVE-1:0][     SPAN_W-1:0]                 wait_span_r;

  // Arms
  logic       [    N_DRIVE-1:0]                                  armed_r;
  logic       [    N_DRIVE-1:0]                                  armed_nxt;
  logic       [    N_DRIVE-1:0][    N_TONES-1:0]                 pending_r;
  logic       [    N_DRIVE-1:0][    N_TONES-1:0]                 pending_nxt;
  tag_t       [    N_DRIVE-1:0]                                  arm_begin_r;
  tag_t       [    N_DRIVE-1:0]                                  arm_deadline_r;
  logic       [    N_DRIVE-1:0][   OFFSET_W-1:0]                 arm_offset_r;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 arm_first_r;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 arm_last_r;

  // Word compare stage
  tag_t       [    N_DRIVE-1:0]                                  since_begin;
  tag_t       [    N_DRIVE-1:0]                                  since_deadline;
  logic       [    N_DRIVE-1:0]                                  check_r;
  logic       [    N_DRIVE-1:0]                                  check_nxt;
  logic       [    N_DRIVE-1:0]                                  after_r;
  logic       [    N_DRIVE-1:0]                                  same_r;
  logic       [    N_DRIVE-1:0]                                  due_r;
  logic       [    N_TONES-1:0]                                  hit_r;
  logic       [    N_TONES-1:0]                                  hit_nxt;
  logic       [    N_TONES-1:0][   OFFSET_W-1:0]                 hit_offset_r;
  logic       [    N_TONES-1:0]                                  hit_state_r;
  logic       [    N_TONES-1:0]                                  hit_leak_r;

  // Vector and arm check stage
  logic       [    N_DRIVE-1:0][    N_TONES-1:0]                 counted;
  logic       [    N_DRIVE-1:0][    N_TONES-1:0]                 left;
  logic       [    N_DRIVE-1:0]                                  active;
  logic       [    N_DRIVE-1:0]                                  satisfied;
  logic       [    N_DRIVE-1:0]                                  expired;
  logic       [       RV_W-1:0]                                  rv_r;
  logic       [       RV_W-1:0]                                  rv_nxt;
  logic       [    N_DRIVE-1:0]                                  satisfied_r;
  logic       [    N_DRIVE-1:0]                                  satisfied_nxt;
  logic       [    N_DRIVE-1:0]                                  expire_r;
  logic       [    N_DRIVE-1:0]                                  expire_nxt;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 satisfied_first_r;
  logic       [    N_DRIVE-1:0][ENTRY_IDX_W-1:0]                 satisfied_last_r;

  // Table match stage
  entry_set_t                                                    entry_match;
  entry_set_t [    N_DRIVE-1:0]                                  candidate_nxt;
  entry_set_t [    N_DRIVE-1:0]                                  match_candidate_r;
  logic       [    N_DRIVE-1:0]                                  match_satisfied_r;
  logic       [    N_DRIVE-1:0]                                  match_satisfied_nxt;
  logic       [    N_DRIVE-1:0]                                  match_expire_r;
  logic       [    N_DRIVE-1:0]                                  match_expire_nxt;
  entry_set_t [    N_DRIVE-1:0]                                  match_enable_r;
  entry_set_t [    N_DRIVE-1:0][ WAVE_IDX_W-1:0]                 match_wave_r;

  // Range pick stage
  entry_set_t [    N_DRIVE-1:0]                                  winner;
  logic       [    N_DRIVE-1:0]                                  pick_done_r;
  logic       [    N_DRIVE-1:0]                                  pick_done_nxt;
  logic       [    N_DRIVE-1:0]                                  pick_expire_r;
  logic       [    N_DRIVE-1:0]                                  pick_expire_nxt;
  logic       [    N_DRIVE-1:0]                                  pick_taken_r;
  logic       [    N_DRIVE-1:0]                                  pick_taken_nxt;
  logic       [    N_DRIVE-1:0][    N_DRIVE-1:0]                 pick_enable_r;
  logic       [    N_DRIVE-1:0][    N_DRIVE-1:0]                 pick_enable_nxt;
  logic       [    N_DRIVE-1:0][    N_DRIVE-1:0][WAVE_IDX_W-1:0] pick_wave_r;
  logic       [    N_DRIVE-1:0][    N_DRIVE-1:0][WAVE_IDX_W-1:0] pick_wave_nxt;

  // Start resolve stage and hold line
  arm_set_t   [    N_DRIVE-1:0]                                  request;
  arm_set_t   [    N_DRIVE-1:0]                                  chosen;
  arm_set_t   [    N_DRIVE-1:0][ WAVE_IDX_W-1:0]                 offered_wave;
  handoff_t                                                      resolved;
  handoff_t   [HOLD_STAGES-1:0]                                  hold_r;
  handoff_t                                                      handoff;

  // Capture wait commands
  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      wait_valid_nxt[d] = i_wait_cmd[d].valid && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r <= '0;
    end else begin
      wait_valid_r <= wait_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      if (i_wait_cmd[d].valid) begin
        wait_word_r[d]   <= i_wait_cmd[d].word;
        wait_offset_r[d] <= i_wait_cmd[d].offset;
        wait_mask_r[d]   <= i_wait_cmd[d].tone_mask[N_TONES-1:0];
        wait_first_r[d]  <= i_wait_cmd[d].first;
        wait_last_r[d]   <= i_wait_cmd[d].last;
        wait_span_r[d]   <= SPAN_W'(i_wait_cmd[d].timeout) + SPAN_W'(RESULT_LATENCY);
      end
    end
  end

  // Load arms
  // Words T and D are held advanced by RESULT_LATENCY, so they compare directly
  // with the timebase word in which the results of T and D arrive.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_begin_r    <= '0;
      arm_deadline_r <= '0;
      arm_offset_r   <= '0;
      arm_first_r    <= '0;
      arm_last_r     <= '0;
    end else begin
      for (int d = 0; d < N_DRIVE; d++) begin
        if (wait_valid_r[d]) begin
          arm_begin_r[d]    <= wait_word_r[d] + tag_t'(RESULT_LATENCY);
          arm_deadline_r[d] <= wait_word_r[d] + tag_t'(wait_span_r[d]);
          arm_offset_r[d]   <= wait_offset_r[d];
          arm_first_r[d]    <= wait_first_r[d];
          arm_last_r[d]     <= wait_last_r[d];
        end
      end
    end
  end

  // Compare the arrival word with each arm
  // An arm is checked only from its second cycle, because the compare of its
  // first cycle was made against the previous contents of the arm.
  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      since_begin[d]    = tag_diff(word_tag, arm_begin_r[d]);
      since_deadline[d] = tag_diff(word_tag, arm_deadline_r[d]);
      check_nxt[d]      = armed_r[d] && i_running && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      after_r[d] <= !since_begin[d][TAG_W-1] && (since_begin[d] != '0);
      same_r[d]  <= since_begin[d] == '0;
      due_r[d]   <= !since_deadline[d][TAG_W-1];
    end
  end

  // Register results
  always_comb begin
    for (int t = 0; t < N_TONES; t++) begin
      hit_nxt[t] = i_result[t].valid && !i_result[t].aborted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
      hit_r   <= '0;
    end else begin
      check_r <= check_nxt;
      hit_r   <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < N_TONES; t++) begin
      hit_offset_r[t] <= i_result[t].offset;
      hit_state_r[t]  <= i_result[t].state;
      hit_leak_r[t]   <= i_result[t].leak;
    end
  end

  // Count tones against each arm's sample
  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      for (int t = 0; t < N_TONES; t++) begin
        counted[d][t] = hit_r[t] &&
            (after_r[d] || (same_r[d] && hit_offset_r[t] >= arm_offset_r[d]));
      end
      active[d]    = armed_r[d] && check_r[d];
      left[d]      = pending_r[d] & ~counted[d];
      satisfied[d] = active[d] && (after_r[d] || same_r[d]) && (left[d] == '0);
      expired[d]   = active[d] && due_r[d] && !satisfied[d];
    end
  end

  // Update arms
  always_comb begin
    armed_nxt   = armed_r;
    pending_nxt = pending_r;
    for (int d = 0; d < N_DRIVE; d++) begin
      if (active[d]) begin
        pending_nxt[d] = left[d];
      end
      if (satisfied[d] || expired[d]) begin
        armed_nxt[d] = 1'b0;
      end
      if (wait_valid_r[d]) begin
        armed_nxt[d]   = 1'b1;
        pending_nxt[d] = wait_mask_r[d];
      end
    end
    if (i_stop) begin
      armed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= '0;
      pending_r <= '0;
    end else begin
      armed_r   <= armed_nxt;
      pending_r <= pending_nxt;
    end
  end

  // Update the result vector from each word's last close
  always_comb begin
    rv_nxt = rv_r;
    for (int t = 0; t < N_TONES; t++) begin
      if (hit_r[t]) begin
        rv_nxt[t]           = hit_state_r[t];
        rv_nxt[MAX_TONES+t] = hit_leak_r[t];
      end
    end
    if (i_start) begin
      rv_nxt = '0;
    end
  end

  // Raise arm events
  always_comb begin
    satisfied_nxt    = satisfied & ~{N_DRIVE{i_stop}};
    expire_nxt = expired & ~{N_DRIVE{i_stop}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rv_r        <= '0;
      satisfied_r <= '0;
      expire_r    <= '0;
    end else begin
      rv_r        <= rv_nxt;
      satisfied_r <= satisfied_nxt;
      expire_r    <= expire_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    satisfied_first_r <= arm_first_r;
    satisfied_last_r  <= arm_last_r;
  end

  // Match every entry on the vector after the satisfying word
  always_comb begin
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      entry_match[e] = i_table[e].enable && (((rv_r ^ i_table[e].value) & i_table[e].mask) == '0);
    end
    for (int d = 0; d < N_DRIVE; d++) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        candidate_nxt[d][e] = entry_match[e] && (ENTRY_IDX_W'(e) >= satisfied_first_r[d]) &&
            (ENTRY_IDX_W'(e) <= satisfied_last_r[d]);
      end
    end
    match_satisfied_nxt    = satisfied_r & ~{N_DRIVE{i_stop}};
    match_expire_nxt = expire_r & ~{N_DRIVE{i_stop}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_satisfied_r    <= '0;
      match_expire_r <= '0;
    end else begin
      match_satisfied_r    <= match_satisfied_nxt;
      match_expire_r <= match_expire_nxt;
    end
  end

  // Take the actions in the cycle of the match
  // Every entry's action is copied with its match, so a commit between the
  // match and the pick can never pair one entry's match with another action.
  always_ff @(posedge i_clk) begin
    if (|satisfied_r) begin
      match_candidate_r <= candidate_nxt;
      for (int c = 0; c < N_DRIVE; c++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          match_enable_r[c][e] <= i_table[e].act_enable[c];
          for (int b = 0; b < WAVE_IDX_W; b++) begin
            match_wave_r[c][b][e] <= i_table[e].act_wave[c][b];
          end
        end
      end
    end
  end

  // Pick the first match in each arm's range
  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      winner[d] = lowest_entry(match_candidate_r[d]) & {TABLE_ENTRIES{match_satisfied_r[d]}};
      pick_taken_nxt[d] = (|winner[d]) && !i_stop;
      for (int c = 0; c < N_DRIVE; c++) begin
        pick_enable_nxt[d][c] = |(winner[d] & match_enable_r[c]);
        for (int b = 0; b < WAVE_IDX_W; b++) begin
          pick_wave_nxt[d][c][b] = |(winner[d] & match_wave_r[c][b]);
        end
      end
    end
    pick_done_nxt   = (match_satisfied_r | match_expire_r) & ~{N_DRIVE{i_stop}};
    pick_expire_nxt = match_expire_r & ~{N_DRIVE{i_stop}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_done_r   <= '0;
      pick_expire_r <= '0;
      pick_taken_r  <= '0;
    end else begin
      pick_done_r   <= pick_done_nxt;
      pick_expire_r <= pick_expire_nxt;
      pick_taken_r  <= pick_taken_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_enable_r <= pick_enable_nxt;
    pick_wave_r   <= pick_wave_nxt;
  end

  // Give each channel to its lowest taken arm
  always_comb begin
    for (int c = 0; c < N_DRIVE; c++) begin
      for (int d = 0; d < N_DRIVE; d++) begin
        request[c][d] = pick_taken_r[d] && pick_enable_r[d][c];
        for (int b = 0; b < WAVE_IDX_W; b++) begin
          offered_wave[c][b][d] = pick_wave_r[d][c][b];
        end
      end
      chosen[c] = lowest_arm(request[c]);
    end
  end

  // Resolve outcomes and starts
  always_comb begin
    resolved = '0;
    for (int d = 0; d < N_DRIVE; d++) begin
      resolved.outcome[d].valid   = pick_done_r[d];
      resolved.outcome[d].taken   = pick_taken_r[d];
      resolved.outcome[d].timeout = pick_expire_r[d];
    end
    for (int c = 0; c < N_DRIVE; c++) begin
      resolved.start[c].valid = |request[c];
      for (int b = 0; b < WAVE_IDX_W; b++) begin
        resolved.start[c].wave[b] = |(chosen[c] & offered_wave[c][b]);
      end
      resolved.collision[c] = |(request[c] & ~chosen[c]);
    end
    if (i_stop) begin
      resolved = '0;
    end
  end

  // Hold to the hand-off cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r[0] <= resolved;
      for (int k = 1; k < HOLD_STAGES; k++) begin
        hold_r[k] <= i_stop ? '0 : hold_r[k-1];
      end
    end
  end

  assign handoff    = hold_r[HOLD_STAGES-1];
  assign o_outcome  = handoff.outcome;
  assign o_fb_start = handoff.start;

  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      o_timeout[d] = handoff.outcome[d].timeout;
    end
  end

  assign o_collision = handoff.collision;

  if (HOLD_STAGES < 1) begin : g_budget_check
    $error("branch decision stages exceed the hand-off budget");
  end

  for (genvar t = 0; t < N_TONES; t++) begin : g_result_check
    // Results arrive a fixed time after their close word
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result[t].valid |-> i_result[t].word == word_tag - tag_t'(RESULT_LATENCY));
  end

  for (genvar c = 0; c < N_DRIVE; c++) begin : g_collision_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_collision[c] |-> o_fb_start[c].valid);
  end

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_timeout_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout[d] |-> o_outcome[d].valid);
  end

  // Nothing leaves after a stop
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |=> o_outcome == '0 && o_fb_start == '0 && o_collision == '0);

`ifndef SYNTHESIS
  // Outcomes owed to each drive queue, for the checks alone
  logic [        N_DRIVE-1:0]              owed_r;
  tag_t [        N_DRIVE-1:0]              owed_word_r;
  tag_t [        N_DRIVE-1:0]              owed_deadline_r;
  logic [        N_DRIVE-1:0][N_TONES-1:0] owed_mask_r;
  logic [        N_TONES-1:0]              tone_hit;
  logic [        N_DRIVE-1:0]              masked_hit;
  logic [DECISION_CYCLES-1:0][N_DRIVE-1:0] masked_hit_r;
  logic [        N_DRIVE-1:0]              taken_outcome;
  tag_t                                    handoff_word;
  tag_t [        N_DRIVE-1:0]              wait_lead;
  tag_t [        N_DRIVE-1:0]              past_word;
  tag_t [        N_DRIVE-1:0]              before_deadline;

  // Track owed outcomes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int d = 0; d < N_DRIVE; d++) begin
        if (i_stop) begin
          owed_r[d] <= 1'b0;
        end else if (i_wait_cmd[d].valid) begin
          owed_r[d] <= 1'b1;
        end else if (o_outcome[d].valid) begin
          owed_r[d] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      if (i_wait_cmd[d].valid) begin
        owed_word_r[d]     <= i_wait_cmd[d].word;
        owed_deadline_r[d] <= i_wait_cmd[d].word + tag_t'(i_wait_cmd[d].timeout);
        owed_mask_r[d]     <= i_wait_cmd[d].tone_mask[N_TONES-1:0];
      end
    end
  end

  // Keep masked results for the age of a decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      masked_hit_r <= '0;
    end else begin
      masked_hit_r <= {masked_hit_r[DECISION_CYCLES-2:0], masked_hit};
    end
  end

  assign handoff_word = word_tag - tag_t'(HANDOFF);

  always_comb begin
    tone_hit = hit_nxt;
    for (int d = 0; d < N_DRIVE; d++) begin
      masked_hit[d]      = |(owed_mask_r[d] & tone_hit);
      taken_outcome[d]   = o_outcome[d].valid && o_outcome[d].taken;
      wait_lead[d]       = tag_diff(i_wait_cmd[d].word, word_tag + tag_t'(CMD_LEAD));
      past_word[d]       = tag_diff(handoff_word, owed_word_r[d]);
      before_deadline[d] = tag_diff(owed_deadline_r[d], handoff_word);
    end
  end

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_arm_check
    // Waits arrive CMD_LEAD ahead, on a channel whose last outcome has left
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wait_cmd[d].valid |-> !owed_r[d] && !wait_lead[d][TAG_W-1]);

    // One outcome per armed wait, never after the deadline hand-off
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_outcome[d].valid |-> owed_r[d]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r[d] |-> !before_deadline[d][TAG_W-1]);

    // Hand-off latency
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_outcome[d].valid && o_outcome[d].timeout |->
        !o_outcome[d].taken && handoff_word == owed_deadline_r[d]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_outcome[d].valid && !o_outcome[d].timeout && owed_mask_r[d] == '0 |->
        handoff_word == owed_word_r[d]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_outcome[d].valid && !o_outcome[d].timeout && owed_mask_r[d] != '0 |->
        !past_word[d][TAG_W-1] && masked_hit_r[DECISION_CYCLES-1][d]);
  end

  // Starts only beside a taken outcome, on sample 0
  for (genvar c = 0; c < N_DRIVE; c++) begin : g_start_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fb_start[c].valid |-> (|taken_outcome) && o_fb_start[c].offset == '0);
  end
`endif

endmodule
