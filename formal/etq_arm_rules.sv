// Branch arm rules against a reference decision model

module etq_arm_rules
  import etq_pkg::*;
#(
    parameter int N_TONES = 2,
    parameter int N_DRIVE = 2
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    // Words are compared as tags, so the upper bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [ WORD_COUNT_W-1:0] i_word,
    /* verilator lint_on UNUSEDSIGNAL */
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
  logic [N_DRIVE-1:0]                  expired_r;

  logic [N_DRIVE-1:0][    N_TONES-1:0] counts;
  logic [N_DRIVE-1:0]                  reached;
  logic [N_DRIVE-1:0]                  satisfy;
  logic [N_DRIVE-1:0]                  expire;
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
      due[d]     = owed_r[d] && decided_r[d] && (word_tag == handoff_r[d]);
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
        expired_r[d] <= 1'b0;
      end else if (expire[d]) begin
        decided_r[d] <= 1'b1;
        handoff_r[d] <= deadline_r[d] + tag_t'(HANDOFF);
        expired_r[d] <= 1'b1;
      end else if (owed_r[d] && reached[d]) begin
        left_r[d] <= left_r[d] & ~counts[d];
      end
    end
  end

  // Checks of the decision, true when nothing is due
  logic [N_DRIVE-1:0] kind_ok;
  logic [N_DRIVE-1:0] start_ok;
  logic [N_DRIVE-1:0] collision_ok;

`ifdef FORMAL
  // The proof holds the table for the whole trace, so the decision is taken from it at
  // the satisfying word
  entry_set_t                                match;
  logic       [N_DRIVE-1:0]                  found;
  logic       [N_DRIVE-1:0][ENTRY_IDX_W-1:0] winner;
  logic       [N_DRIVE-1:0]                  taken_r;
  logic       [N_DRIVE-1:0][ENTRY_IDX_W-1:0] winner_r;

  logic                                      collision_seen;

  always_comb begin
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      match[e] = i_table[e].enable && (((rv_now ^ i_table[e].value) & i_table[e].mask) == '0);
    end
    for (int d = 0; d < N_DRIVE; d++) begin
      found[d]  = 1'b0;
      winner[d] = '0;
      for (int e = TABLE_ENTRIES - 1; e >= 0; e--) begin
        if (match[e] && ENTRY_IDX_W'(e) >= first_r[d] && ENTRY_IDX_W'(e) <= last_r[d]) begin
          found[d]  = 1'b1;
          winner[d] = ENTRY_IDX_W'(e);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      if (i_rst_n && !i_stop && !due[d] && !i_wait_cmd[d].valid) begin
        if (satisfy[d]) begin
          taken_r[d]  <= found[d];
          winner_r[d] <= winner[d];
        end else if (expire[d]) begin
          taken_r[d] <= 1'b0;
        end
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

  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      kind_ok[d] = !due[d] ||
          (i_outcome[d].taken == taken_r[d] && i_outcome[d].timeout == expired_r[d]);
    end
    for (int c = 0; c < N_DRIVE; c++) begin
      start_ok[c] = i_fb_start[c].valid == start_expected[c].valid &&
          (!start_expected[c].valid || (i_fb_start[c].wave == start_expected[c].wave &&
          i_fb_start[c].offset == '0));
      collision_ok[c] = i_collision[c] == collision_expected[c];
    end
  end

  assign collision_seen = collision_expected != '0;

  // Waits reach the unit only while running, never in the stop cycle, one per channel
  // until its outcome, and CMD_LEAD words ahead
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_wait_rules
    m_wait :
    assume property (@(posedge i_clk)
        !i_wait_cmd[d].valid || (i_running && !i_stop && !owed_r[d] &&
        i_wait_cmd[d].word == word_tag + tag_t'(CMD_LEAD)));
  end
`else
  // In simulation the table changes under the decisions. An arm satisfied at word W may
  // see any value an entry held from the cycle after W's ADC word to the hand-off cycle,
  // because a commit accepted in that span may or may not be seen. The check therefore
  // runs on the values of the hand-off cycle and is reported one cycle later.
  localparam int SPAN = HANDOFF - 1;

  typedef struct {
    longint     cycle;
    int         entry;
    etq_entry_t old;
  } change_t;

  etq_entry_t [TABLE_ENTRIES-1:0]           table_r;
  longint                                   cycle_r;
  change_t                                  changes        [$];
  logic       [      N_DRIVE-1:0][RV_W-1:0] rv_decision_r;
  logic       [      N_DRIVE-1:0]           kind_ok_r;
  logic       [      N_DRIVE-1:0]           start_ok_r;
  logic       [      N_DRIVE-1:0]           collision_ok_r;

  // The actions of an entry take no part in its match
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_matches(input etq_entry_t entry, input logic [RV_W-1:0] rv);
    return entry.enable && (((rv ^ entry.value) & entry.mask) == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep the vector of each satisfying word
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DRIVE; d++) begin
      if (satisfy[d] && !i_wait_cmd[d].valid) rv_decision_r[d] <= rv_now;
    end
  end

  // Log every change at the table port over the span
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      changes.delete();
    end else begin
      if (i_table != table_r) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (i_table[e] != table_r[e])
            changes.push_back('{cycle: cycle_r, entry: e, old: table_r[e]});
        end
      end
      while (changes.size() > 0 && changes[0].cycle + longint'(SPAN) < cycle_r) begin
        void'(changes.pop_front());
      end
    end
    table_r <= i_table;
    cycle_r <= cycle_r + 1;
  end

  // Judge the outcomes and starts of the hand-off cycle against every value in the span
  always @(posedge i_clk) begin
    logic       [N_DRIVE-1:0] kind_ok_now;
    logic       [N_DRIVE-1:0] start_ok_now;
    logic       [N_DRIVE-1:0] collision_ok_now;
    etq_entry_t               versions         [N_DRIVE][$];

    kind_ok_now      = '1;
    start_ok_now     = '1;
    collision_ok_now = '1;

    // Gather the values that each taken arm's winner may have had
    for (int d = 0; d < N_DRIVE; d++) begin
      logic may_before;
      logic must_before;

      versions[d].delete();
      if (due[d] && !expired_r[d]) begin
        may_before  = 1'b0;
        must_before = 1'b0;
        for (int e = int'(first_r[d]); e <= int'(last_r[d]); e++) begin
          etq_entry_t seen [$];
          logic       may;
          logic       must;

          seen.delete();
          seen.push_back(i_table[e]);
          seen.push_back(table_r[e]);
          foreach (changes[k]) begin
            if (changes[k].entry == e && changes[k].cycle + longint'(SPAN) - 1 >= cycle_r) begin
              seen.push_back(changes[k].old);
            end
          end
          may  = 1'b0;
          must = 1'b1;
          foreach (seen[k]) begin
            if (entry_matches(seen[k], rv_decision_r[d])) may = 1'b1;
            else must = 1'b0;
          end
          if (!must_before) begin
            foreach (seen[k]) begin
              if (entry_matches(seen[k], rv_decision_r[d])) versions[d].push_back(seen[k]);
            end
          end
          may_before  = may_before || may;
          must_before = must_before || must;
        end
        kind_ok_now[d] = !i_outcome[d].timeout && (i_outcome[d].taken ? may_before : !must_before);
      end else if (due[d]) begin
        kind_ok_now[d] = !i_outcome[d].taken && i_outcome[d].timeout;
      end
    end

    // A channel goes to its lowest taken arm, so only the arms up to the first one that
    // surely requests it can give its waveform
    for (int c = 0; c < N_DRIVE; c++) begin
      int               may_count;
      int               must_count;
      logic             decided;
      logic [WAVES-1:0] waves;

      may_count  = 0;
      must_count = 0;
      decided    = 1'b0;
      waves      = '0;
      for (int d = 0; d < N_DRIVE; d++) begin
        if (due[d] && i_outcome[d].taken && versions[d].size() > 0) begin
          logic req_may;
          logic req_must;

          req_may  = 1'b0;
          req_must = 1'b1;
          for (int k = 0; k < versions[d].size(); k++) begin
            if (versions[d][k].act_enable[c]) begin
              req_may = 1'b1;
              if (!decided) waves[versions[d][k].act_wave[c]] = 1'b1;
            end else begin
              req_must = 1'b0;
            end
          end
          if (req_may) may_count++;
          if (req_must) must_count++;
          decided = decided || req_must;
        end
      end
      start_ok_now[c] = i_fb_start[c].valid ?
          (may_count > 0 && waves[i_fb_start[c].wave] && i_fb_start[c].offset == '0) :
          must_count == 0;
      collision_ok_now[c] = i_collision[c] ? may_count > 1 : must_count < 2;
    end

    if (!i_rst_n) begin
      kind_ok_r      <= '1;
      start_ok_r     <= '1;
      collision_ok_r <= '1;
    end else begin
      kind_ok_r      <= kind_ok_now;
      start_ok_r     <= start_ok_now;
      collision_ok_r <= collision_ok_now;
    end
  end

  assign kind_ok      = kind_ok_r;
  assign start_ok     = start_ok_r;
  assign collision_ok = collision_ok_r;

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_wait_rules
    a_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_wait_cmd[d].valid || (i_running && !i_stop && !owed_r[d] &&
        i_wait_cmd[d].word == word_tag + tag_t'(CMD_LEAD)));
  end
`endif

  // One outcome per armed wait, at its hand-off cycle, and none otherwise
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_outcome
    a_outcome_when :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_outcome[d].valid == due[d]);
    a_outcome_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) kind_ok[d]);
    a_timeout :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_timeout[d] == (due[d] && expired_r[d]));

    // An armed wait resolves by its deadline plus the hand-off
    tag_t margin;

    assign margin = tag_diff(deadline_r[d] + tag_t'(HANDOFF), word_tag);

    a_resolve_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !owed_r[d] || due[d] || (!margin[TAG_W-1] && margin != '0));

`ifdef FORMAL
    c_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) due[d] && i_outcome[d].taken);
    c_not_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        due[d] && !i_outcome[d].taken && !expired_r[d]);
    c_expired :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) due[d] && expired_r[d]);
`endif
  end

  // A start only for a taken arm, on sample 0 of its fixed word
  for (genvar c = 0; c < N_DRIVE; c++) begin : g_start
    a_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ok[c]);
    a_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) collision_ok[c]);
  end

  // The covers serve the cover proof, and the simulations keep to the coverage plan's own
  // cover points
`ifdef FORMAL
  c_collision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) collision_seen);
`endif

endmodule
