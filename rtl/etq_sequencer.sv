// Instruction queues

module etq_sequencer
  import etq_pkg::*;
#(
    parameter int N_TONES = 16,
    parameter int N_DRIVE = 16
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic            [   WORD_COUNT_W-1:0]                    i_word,
    input  logic                                                     i_running,
    input  logic                                                     i_stop,
    input  logic                                                     i_idle,
    input  logic                                                     i_push_valid,
    input  logic            [    QUEUE_IDX_W-1:0]                    i_push_queue,
    input  etq_instr_t                                               i_push_instr,
    input  logic            [N_TONES+N_DRIVE-1:0]                    i_clear,
    output logic            [N_TONES+N_DRIVE-1:0]                    o_full,
    output logic            [N_TONES+N_DRIVE-1:0][QUEUE_LEVEL_W-1:0] o_level,
    output etq_window_cmd_t [        N_TONES-1:0]                    o_window_cmd,
    output etq_cmd_t        [        N_TONES-1:0]                    o_tone_freq_cmd,
    output etq_cmd_t        [        N_TONES-1:0]                    o_tone_phase_cmd,
    output etq_cmd_t        [        N_DRIVE-1:0]                    o_play_cmd,
    output etq_cmd_t        [        N_DRIVE-1:0]                    o_drive_freq_cmd,
    output etq_cmd_t        [        N_DRIVE-1:0]                    o_drive_phase_cmd,
    output etq_wait_cmd_t   [        N_DRIVE-1:0]                    o_wait_cmd,
    input  etq_outcome_t    [        N_DRIVE-1:0]                    i_outcome,
    output logic            [N_TONES+N_DRIVE-1:0]                    o_late,
    output logic            [N_TONES+N_DRIVE-1:0]                    o_illegal
);

  localparam int N_QUEUES = N_TONES + N_DRIVE;

  // One push register feeds the RAMs of four queues
  localparam int PUSH_GROUP_W = 2;
  localparam int PUSH_GROUP = 1 << PUSH_GROUP_W;
  localparam int PUSH_COPIES = (N_QUEUES + PUSH_GROUP - 1) / PUSH_GROUP;

  localparam int LOW_W = 32;
  localparam int HIGH_W = WORD_COUNT_W - LOW_W;
  localparam int NEAR_W = 6;
  localparam logic [WORD_COUNT_W-1:0] NEXT_IDLE = WORD_COUNT_W'(1) - WORD_COUNT_W'(LEAD);
  localparam logic [WORD_COUNT_W-1:0] BEYOND_IDLE = WORD_COUNT_W'((1 << NEAR_W) + 1 - LEAD);

  logic       [       LOW_W-1:0] word_next_low_r;
  logic       [      HIGH_W-1:0] word_next_high_r;
  logic       [       LOW_W-1:0] word_beyond_low_r;
  logic       [      HIGH_W-1:0] word_beyond_high_r;
  logic       [WORD_COUNT_W-1:0] word_next;
  logic       [WORD_COUNT_W-1:0] word_beyond;
  logic                          word_next_negative_r;
  logic       [       TAG_W-1:0] word_lead_r;
  logic                          issue_enable;
  logic                          dispatch_enable;
  logic       [    N_QUEUES-1:0] push_valid;
  logic       [ PUSH_COPIES-1:0] push_copy;
  etq_instr_t                    push_instr_r         [PUSH_COPIES];

  // Issue until the stop cycle, dispatch only while the word advances
  assign issue_enable    = !i_stop;
  assign dispatch_enable = i_running && !i_stop;

  // Count W+1, W+65 and W+LEAD alongside the timebase, so no queue adds to W in its issue
  // path. Outside a run they hold the first pre-roll cycle's values, because the queues
  // issue while idle and draining as if W were -LEAD. W+65 gives the queues the successor
  // of the high bits of W+1, and the counters are split at 32 bits, so no carry chain is
  // long. A flag marks W+1 as negative, which holds until the low half wraps in the
  // pre-roll.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_next_low_r      <= NEXT_IDLE[LOW_W-1:0];
      word_next_high_r     <= NEXT_IDLE[WORD_COUNT_W-1:LOW_W];
      word_beyond_low_r    <= BEYOND_IDLE[LOW_W-1:0];
      word_beyond_high_r   <= BEYOND_IDLE[WORD_COUNT_W-1:LOW_W];
      word_next_negative_r <= 1'b1;
      word_lead_r          <= '0;
    end else if (!dispatch_enable) begin
      word_next_low_r      <= NEXT_IDLE[LOW_W-1:0];
      word_next_high_r     <= NEXT_IDLE[WORD_COUNT_W-1:LOW_W];
      word_beyond_low_r    <= BEYOND_IDLE[LOW_W-1:0];
      word_beyond_high_r   <= BEYOND_IDLE[WORD_COUNT_W-1:LOW_W];
      word_next_negative_r <= 1'b1;
      word_lead_r          <= '0;
    end else begin
      word_next_low_r   <= word_next_low_r + 1'b1;
      word_beyond_low_r <= word_beyond_low_r + 1'b1;
      word_lead_r       <= word_lead_r + 1'b1;
      if (&word_next_low_r) begin
        word_next_high_r     <= word_next_high_r + 1'b1;
        word_next_negative_r <= 1'b0;
      end
      if (&word_beyond_low_r) word_beyond_high_r <= word_beyond_high_r + 1'b1;
    end
  end

  assign word_next   = {word_next_high_r, word_next_low_r};
  assign word_beyond = {word_beyond_high_r, word_beyond_low_r};

  // Route pushes
  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) begin
      push_valid[q] = i_push_valid && (int'(i_push_queue) == q);
    end
    for (int c = 0; c < PUSH_COPIES; c++) begin
      push_copy[c] = i_push_valid && ((int'(i_push_queue) >> PUSH_GROUP_W) == c);
    end
  end

  // Register the pushed instruction for the RAM writes, one copy for each group of queues.
  // A copy holds until the next push to its group, at least two cycles, which covers the
  // queue that takes the instruction from here in the cycle after its RAM write.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < PUSH_COPIES; c++) begin
      if (push_copy[c]) push_instr_r[c] <= i_push_instr;
    end
  end

  // Build one queue per tone
  for (genvar t = 0; t < N_TONES; t++) begin : g_tone
    // Only the valid bits of unused kinds are checked
    // verilator lint_off UNUSEDSIGNAL
    etq_cmd_t      play_cmd;
    etq_wait_cmd_t wait_cmd;
    // verilator lint_on UNUSEDSIGNAL

    etq_seq_queue #(
        .DRIVE (1'b0),
        .NEAR_W(NEAR_W)
    ) u_queue (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_issue_enable       (issue_enable),
        .i_dispatch_enable    (dispatch_enable),
        .i_stop               (i_stop),
        .i_word_advancing     (dispatch_enable),
        .i_word_next          (word_next),
        .i_word_next_negative (word_next_negative_r),
        .i_word_next_high_plus(word_beyond[WORD_COUNT_W-1:NEAR_W]),
        .i_word_lead          (word_lead_r),
        .i_push_valid         (push_valid[t]),
        .i_push_instr         (push_instr_r[t/PUSH_GROUP]),
        .i_clear              (i_clear[t]),
        .o_full               (o_full[t]),
        .o_level              (o_level[t]),
        .o_play_cmd           (play_cmd),
        .o_window_cmd         (o_window_cmd[t]),
        .o_freq_cmd           (o_tone_freq_cmd[t]),
        .o_phase_cmd          (o_tone_phase_cmd[t]),
        .o_wait_cmd           (wait_cmd),
        .i_outcome            ('0),
        .o_late               (o_late[t]),
        .o_illegal            (o_illegal[t])
    );
  end

  // Build one queue per drive channel
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_drive
    localparam int Q = N_TONES + d;

    // Only the starts of the unused kind are checked
    // verilator lint_off UNUSEDSIGNAL
    etq_window_cmd_t window_cmd;
    // verilator lint_on UNUSEDSIGNAL

    etq_seq_queue #(
        .DRIVE (1'b1),
        .NEAR_W(NEAR_W)
    ) u_queue (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_issue_enable       (issue_enable),
        .i_dispatch_enable    (dispatch_enable),
        .i_stop               (i_stop),
        .i_word_advancing     (dispatch_enable),
        .i_word_next          (word_next),
        .i_word_next_negative (word_next_negative_r),
        .i_word_next_high_plus(word_beyond[WORD_COUNT_W-1:NEAR_W]),
        .i_word_lead          (word_lead_r),
        .i_push_valid         (push_valid[Q]),
        .i_push_instr         (push_instr_r[Q/PUSH_GROUP]),
        .i_clear              (i_clear[Q]),
        .o_full               (o_full[Q]),
        .o_level              (o_level[Q]),
        .o_play_cmd           (o_play_cmd[d]),
        .o_window_cmd         (window_cmd),
        .o_freq_cmd           (o_drive_freq_cmd[d]),
        .o_phase_cmd          (o_drive_phase_cmd[d]),
        .o_wait_cmd           (o_wait_cmd[d]),
        .i_outcome            (i_outcome[d]),
        .o_late               (o_late[Q]),
        .o_illegal            (o_illegal[Q])
    );
  end

  // Tone queues never play or wait, drive queues never open windows
  for (genvar t = 0; t < N_TONES; t++) begin : g_tone_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !g_tone[t].play_cmd.valid && !g_tone[t].wait_cmd.valid);
  end

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_drive_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_drive[d].window_cmd.start == '0);
  end

  // Check the pushes and the timebase view
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_push_valid || (int'(i_push_queue) < N_QUEUES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |=> !i_push_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_stop || i_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_idle && i_running));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_idle || (i_word == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_running || (word_next == i_word + 1'b1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_beyond == word_next + WORD_COUNT_W'(1 << NEAR_W));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_running || (word_lead_r == TAG_W'(i_word + WORD_COUNT_W'(LEAD))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_idle || (word_lead_r == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_running || (word_next_negative_r == word_next[WORD_COUNT_W-1]));

endmodule
