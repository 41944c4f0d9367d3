// Test plan cover points

module etq_cover
  import etq_pkg::*;
#(
    parameter  int N_LINES        = 2,
    parameter  int TONES_PER_LINE = 8,
    parameter  int N_DRIVE        = 16,
    localparam int N_TONES        = N_LINES * TONES_PER_LINE,
    localparam int N_QUEUES       = N_TONES + N_DRIVE
) (
    input logic                                                    i_clk,
    input logic                                                    i_rst_n,
    // Register port
    input logic                                                    i_awvalid,
    input logic                                                    i_wvalid,
    input logic                                                    i_arvalid,
    input logic                                                    i_bvalid,
    input logic                                                    i_rvalid,
    input logic                                                    i_ctrl_start,
    input logic                                                    i_ctrl_stop,
    // Run state
    input logic                                                    i_running,
    input logic                                                    i_stop,
    input logic                                                    i_stopping,
    input logic                                                    i_idle,
    input logic                                                    i_start_held,
    input logic                                                    i_preroll,
    // Queues and commands
    input logic                                                    i_push_valid,
    input logic            [QUEUE_IDX_W-1:0]                       i_push_queue,
    input etq_instr_t                                              i_push_instr,
    input etq_window_cmd_t [    N_TONES-1:0]                       i_window_cmd,
    input etq_cmd_t        [    N_TONES-1:0]                       i_tone_freq_cmd,
    input etq_cmd_t        [    N_TONES-1:0]                       i_tone_phase_cmd,
    input etq_cmd_t        [    N_DRIVE-1:0]                       i_play_cmd,
    input etq_cmd_t        [    N_DRIVE-1:0]                       i_drive_freq_cmd,
    input etq_cmd_t        [    N_DRIVE-1:0]                       i_drive_phase_cmd,
    input etq_wait_cmd_t   [    N_DRIVE-1:0]                       i_wait_cmd,
    input logic            [   N_QUEUES-1:0]                       i_late,
    input logic            [   N_QUEUES-1:0]                       i_illegal,
    // Branch and players
    input etq_outcome_t    [    N_DRIVE-1:0]                       i_outcome,
    input etq_start_t      [    N_DRIVE-1:0]                       i_fb_start,
    input logic            [    N_DRIVE-1:0]                       i_branch_collision,
    input logic            [    N_DRIVE-1:0]                       i_player_collision,
    input logic                                                    i_dac_active,
    // Results and stream
    input etq_result_t     [    N_TONES-1:0]                       i_fixed,
    input etq_result_t     [    N_TONES-1:0]                       i_record,
    input logic            [    N_TONES-1:0][SAMPLES_PER_WORD-1:0] i_overlap,
    input logic                                                    i_res_tvalid,
    input logic                                                    i_res_tready
);

  // Outcome and skip classes
  localparam int OUTCOMES = 3;
  localparam int OUT_TAKEN = 0;
  localparam int OUT_NOT_TAKEN = 1;
  localparam int OUT_TIMEOUT = 2;
  localparam int SKIP_CLASSES = 5;
  localparam int SKIP_ZERO = 0;
  localparam int SKIP_ONE = 1;
  localparam int SKIP_IN_BUFFER = 2;
  localparam int SKIP_PAST_BUFFER = 3;
  localparam int SKIP_PAST_TAIL = 4;
  localparam int HEAD_SLOTS = 3;
  localparam int POS_W = QUEUE_LEVEL_W + 1;

  // Command kinds of a queue
  localparam int KIND_PLAY = 0;
  localparam int KIND_WINDOW = 1;
  localparam int KIND_FREQ = 2;
  localparam int KIND_PHASE = 3;
  localparam int KIND_WAIT = 4;
  localparam int KINDS = 5;

  // Opcodes pushed, the last one standing for every unassigned code
  localparam int OPCODES = 6;
  localparam logic [OPCODE_W-1:0] OPCODE_LIST[OPCODES] = '{
      OP_PLAY,
      OP_WINDOW,
      OP_SET_FREQ,
      OP_SET_PHASE,
      OP_WAIT_BRANCH,
      8'h00
  };

  // Window lengths minus one
  localparam int LENGTHS = 5;
  localparam logic [WINDOW_LEN_W-1:0] LENGTH_LIST[LENGTHS] = '{
      16'd0,
      16'd6,
      16'd7,
      16'd8,
      16'hFFFF
  };

  // Running-pulse phases seen by a feedback start
  localparam int PHASES = 6;
  localparam int PHASE_NONE = 0;
  localparam int PHASE_BANK0 = 1;
  localparam int PHASE_EARLY = 2;
  localparam int PHASE_BANK1_COVERED = 3;
  localparam int PHASE_LAST_WORD = 4;
  localparam int PHASE_BACK_TO_BACK = 5;

  // Collect windows
  logic [SAMPLES_PER_WORD-1:0] window_at_offset;
  logic [         LENGTHS-1:0] window_of_length;
  logic [         N_TONES-1:0] window_valid;
  logic                        several_starts;
  logic                        eight_starts;
  logic                        aborted;
  logic                        truncated_result;

  always_comb begin
    window_at_offset = '0;
    window_of_length = '0;
    window_valid     = '0;
    several_starts   = 1'b0;
    eight_starts     = 1'b0;
    aborted          = 1'b0;
    truncated_result = 1'b0;
    for (int t = 0; t < N_TONES; t++) begin
      window_valid[t]  = |i_window_cmd[t].start;
      window_at_offset = window_at_offset | i_window_cmd[t].start;
      several_starts   = several_starts || ($countones(i_window_cmd[t].start) >= 2);
      eight_starts     = eight_starts || (&i_window_cmd[t].start);
      for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
        for (int n = 0; n < LENGTHS; n++) begin
          if (i_window_cmd[t].start[o] && (i_window_cmd[t].len_m1[o] == LENGTH_LIST[n])) begin
            window_of_length[n] = 1'b1;
          end
        end
      end
      aborted = aborted || (i_record[t].valid && i_record[t].aborted);
      truncated_result = truncated_result || (i_record[t].valid && i_record[t].truncated);
    end
  end

  // Collect command valids
  logic [N_TONES-1:0] tone_freq_valid;
  logic [N_TONES-1:0] tone_phase_valid;
  logic [N_DRIVE-1:0] play_valid;
  logic [N_DRIVE-1:0] drive_freq_valid;
  logic [N_DRIVE-1:0] drive_phase_valid;
  logic [N_DRIVE-1:0] wait_valid;
  logic [N_DRIVE-1:0] outcome_valid;
  logic [N_DRIVE-1:0] fb_start_valid;

  always_comb begin
    for (int t = 0; t < N_TONES; t++) begin
      tone_freq_valid[t]  = i_tone_freq_cmd[t].valid;
      tone_phase_valid[t] = i_tone_phase_cmd[t].valid;
    end
    for (int d = 0; d < N_DRIVE; d++) begin
      play_valid[d]        = i_play_cmd[d].valid;
      drive_freq_valid[d]  = i_drive_freq_cmd[d].valid;
      drive_phase_valid[d] = i_drive_phase_cmd[d].valid;
      wait_valid[d]        = i_wait_cmd[d].valid;
      outcome_valid[d]     = i_outcome[d].valid;
      fb_start_valid[d]    = i_fb_start[d].valid;
    end
  end

  // Collect pushed opcodes by queue kind
  logic [OPCODES-1:0] pushed_tone;
  logic [OPCODES-1:0] pushed_drive;

  always_comb begin
    logic known;
    pushed_tone  = '0;
    pushed_drive = '0;
    known        = 1'b0;
    for (int n = 0; n < OPCODES - 1; n++) begin
      known = known || (i_push_instr.opcode == OPCODE_LIST[n]);
    end
    for (int n = 0; n < OPCODES; n++) begin
      logic match;
      match = (n == OPCODES - 1) ? !known : (i_push_instr.opcode == OPCODE_LIST[n]);
      pushed_tone[n] = i_push_valid && match && (int'(i_push_queue) < N_TONES);
      pushed_drive[n] = i_push_valid && match && (int'(i_push_queue) >= N_TONES);
    end
  end

  // Collect issue events of the queues
  logic [N_TONES-1:0] tone_bad_opcode;
  logic [N_DRIVE-1:0] drive_bad_opcode;
  logic [N_TONES-1:0][KINDS-1:0] tone_duplicate;
  logic [N_DRIVE-1:0][KINDS-1:0] drive_duplicate;
  logic [N_QUEUES-1:0] late_duplicate;

  for (genvar t = 0; t < N_TONES; t++) begin : g_tone_queue
    always_comb begin
      tone_bad_opcode[t] = u_sequencer.g_tone[t].u_queue.issue &&
          !u_sequencer.g_tone[t].u_queue.live.legal;
      for (int k = 0; k < KINDS; k++) begin
        tone_duplicate[t][k] = u_sequencer.g_tone[t].u_queue.issue &&
            u_sequencer.g_tone[t].u_queue.live.legal &&
            u_sequencer.g_tone[t].u_queue.live.duplicate &&
            u_sequencer.g_tone[t].u_queue.live_slot[0].kind[k];
      end
      late_duplicate[t] = u_sequencer.g_tone[t].u_queue.issue &&
          u_sequencer.g_tone[t].u_queue.live.duplicate &&
          u_sequencer.g_tone[t].u_queue.live.reach.late;
    end
  end

  // Classify each outcome by its wait's skip
  logic [OUTCOMES-1:0][SKIP_CLASSES-1:0] outcome_class;
  logic [N_DRIVE-1:0][OUTCOMES-1:0][SKIP_CLASSES-1:0] drive_outcome_class;

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_drive_queue
    logic [SKIP_W-1:0] skip;
    logic [POS_W-1:0] gap;
    logic [SKIP_CLASSES-1:0] skip_class;
    logic [OUTCOMES-1:0] kind;

    always_comb begin
      drive_bad_opcode[d] = u_sequencer.g_drive[d].u_queue.issue &&
          !u_sequencer.g_drive[d].u_queue.live.legal;
      for (int k = 0; k < KINDS; k++) begin
        drive_duplicate[d][k] = u_sequencer.g_drive[d].u_queue.issue &&
            u_sequencer.g_drive[d].u_queue.live.legal &&
            u_sequencer.g_drive[d].u_queue.live.duplicate &&
            u_sequencer.g_drive[d].u_queue.live_slot[0].kind[k];
      end
      late_duplicate[N_TONES+d] = u_sequencer.g_drive[d].u_queue.issue &&
          u_sequencer.g_drive[d].u_queue.live.duplicate &&
          u_sequencer.g_drive[d].u_queue.live.reach.late;

      // The continuation after the skip is not pushed yet when it is at or past the tail
      skip = u_sequencer.g_drive[d].u_queue.skip_r;
      gap = u_sequencer.g_drive[d].u_queue.tail_r - u_sequencer.g_drive[d].u_queue.alt_head_r;
      skip_class = '0;
      if ((skip != '0) && ((gap == '0) || gap[POS_W-1])) skip_class[SKIP_PAST_TAIL] = 1'b1;
      else if (skip == '0) skip_class[SKIP_ZERO] = 1'b1;
      else if (skip == SKIP_W'(1)) skip_class[SKIP_ONE] = 1'b1;
      else if (skip < SKIP_W'(HEAD_SLOTS)) skip_class[SKIP_IN_BUFFER] = 1'b1;
      else skip_class[SKIP_PAST_BUFFER] = 1'b1;

      kind = '0;
      kind[OUT_TAKEN] = i_outcome[d].taken && !i_outcome[d].timeout;
      kind[OUT_NOT_TAKEN] = !i_outcome[d].taken && !i_outcome[d].timeout;
      kind[OUT_TIMEOUT] = i_outcome[d].timeout;
      for (int o = 0; o < OUTCOMES; o++) begin
        for (int s = 0; s < SKIP_CLASSES; s++) begin
          drive_outcome_class[d][o][s] = u_sequencer.g_drive[d].u_queue.resume &&
              i_outcome[d].valid && kind[o] && skip_class[s];
        end
      end
    end
  end

  always_comb begin
    outcome_class = '0;
    for (int d = 0; d < N_DRIVE; d++) outcome_class = outcome_class | drive_outcome_class[d];
  end

  // Collect winning table entries
  logic [TABLE_ENTRIES-1:0] entry_won;

  always_comb begin
    entry_won = '0;
    for (int d = 0; d < N_DRIVE; d++) entry_won = entry_won | u_branch.winner[d];
  end

  // Classify feedback starts by the running pulse of their channel
  logic [N_DRIVE-1:0] fb_decoded_r;
  logic [N_DRIVE-1:0][PHASES-1:0] drive_phase;
  logic [PHASES-1:0] fb_phase;
  logic [N_DRIVE-1:0] play_early;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_DRIVE; c++) fb_decoded_r[c] <= i_fb_start[c].valid;
  end

  for (genvar c = 0; c < N_DRIVE; c++) begin : g_player
    always_comb begin
      logic start;
      logic reading;
      logic more;
      logic bank;
      start = fb_decoded_r[c] && g_drive[c].u_player.decoded_valid_r;
      reading = g_drive[c].u_player.pulse_read_r;
      more = g_drive[c].u_player.pulse_more_r;
      bank = g_drive[c].u_player.pulse_addr_r[0];
      drive_phase[c] = '0;
      drive_phase[c][PHASE_NONE] = start && !reading && !g_drive[c].u_player.starting_valid_r;
      drive_phase[c][PHASE_BANK0] = start && reading && more && !bank;
      drive_phase[c][PHASE_EARLY] = start && g_drive[c].u_player.early_read;
      drive_phase[c][PHASE_BANK1_COVERED] = start && reading && more && bank &&
          !g_drive[c].u_player.early_read && !g_drive[c].u_player.starting_valid_r;
      drive_phase[c][PHASE_LAST_WORD] = start && reading && !more;
      drive_phase[c][PHASE_BACK_TO_BACK] = start && g_drive[c].u_player.starting_valid_r;
      play_early[c] = !fb_decoded_r[c] && g_drive[c].u_player.early_read;
    end
  end

  always_comb begin
    fb_phase = '0;
    for (int c = 0; c < N_DRIVE; c++) fb_phase = fb_phase | drive_phase[c];
  end

  // Collect open windows and waiting arms for the resets
  logic [N_TONES-1:0] tone_open;
  logic [N_DRIVE-1:0] drive_waiting;

  for (genvar line = 0; line < N_LINES; line++) begin : g_line_open
    for (genvar t = 0; t < TONES_PER_LINE; t++) begin : g_tone
      assign tone_open[line*TONES_PER_LINE+t] = |g_line[line].u_line.g_tone[t].u_boxcar.open_r;
    end
  end

  for (genvar d = 0; d < N_DRIVE; d++) begin : g_drive_waiting
    assign drive_waiting[d] = u_sequencer.g_drive[d].u_queue.waiting_r;
  end

  // Collect the result paths of each tone. A close waits when another sits ahead of it in the
  // cells, the serial path is busy while it holds closes or records of an earlier word, and a
  // last close's decision waits while serial records that are not its marker leave.
  logic [N_TONES-1:0] close_waiting;
  logic [N_TONES-1:0] serial_busy_at_fixed;
  logic [N_TONES-1:0] last_behind_serial;

  for (genvar line = 0; line < N_LINES; line++) begin : g_line_results
    for (genvar t = 0; t < TONES_PER_LINE; t++) begin : g_tone
      localparam int TONE = line * TONES_PER_LINE + t;
      assign close_waiting[TONE] =
          g_line[line].u_line.g_tone[t].u_results.u_close_buffer.count_r >= 2;
      assign serial_busy_at_fixed[TONE] = g_line[line].u_line.g_tone[t].u_results.fixed.valid &&
          (g_line[line].u_line.g_tone[t].u_results.queued.valid ||
           (g_line[line].u_line.g_tone[t].u_results.u_close_buffer.count_r != '0));
      assign last_behind_serial[TONE] =
          (g_line[line].u_line.g_tone[t].u_results.decision_count_r != '0) &&
          g_line[line].u_line.g_tone[t].u_results.serial.valid &&
          !g_line[line].u_line.g_tone[t].u_results.decision_pop;
    end
  end

  logic stream_stall;
  assign stream_stall = i_res_tvalid && !i_res_tready;

  // Windows
  for (genvar o = 0; o < SAMPLES_PER_WORD; o++) begin : g_window_offset
    c_window_offset :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) window_at_offset[o]);
  end

  for (genvar n = 0; n < LENGTHS; n++) begin : g_window_length
    c_window_length :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) window_of_length[n]);
  end

  c_window_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (|i_overlap) && truncated_result);
  c_window_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aborted);

  // Opcodes in each queue kind, and the commands that reach the units
  for (genvar n = 0; n < OPCODES; n++) begin : g_opcode
    c_tone_push :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) pushed_tone[n]);
    c_drive_push :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) pushed_drive[n]);
  end

  c_deliver_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |window_valid);
  c_deliver_tone_freq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |tone_freq_valid);
  c_deliver_tone_phase :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |tone_phase_valid);
  c_deliver_play :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |play_valid);
  c_deliver_drive_freq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |drive_freq_valid);
  c_deliver_drive_phase :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |drive_phase_valid);
  c_deliver_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |wait_valid);

  // LATE and ILLEGAL causes in each queue kind
  c_late_tone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_late[N_TONES-1:0]);
  c_late_drive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_late[N_QUEUES-1:N_TONES]);
  c_late_and_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |late_duplicate);
  c_illegal_opcode_tone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |tone_bad_opcode);
  c_illegal_opcode_drive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |drive_bad_opcode);

  for (genvar k = 0; k < KINDS; k++) begin : g_duplicate
    logic tone_hit;
    logic drive_hit;
    always_comb begin
      tone_hit  = 1'b0;
      drive_hit = 1'b0;
      for (int t = 0; t < N_TONES; t++) tone_hit = tone_hit || tone_duplicate[t][k];
      for (int d = 0; d < N_DRIVE; d++) drive_hit = drive_hit || drive_duplicate[d][k];
    end
    if ((k == KIND_WINDOW) || (k == KIND_FREQ) || (k == KIND_PHASE)) begin : g_tone_kind
      c_duplicate_tone :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) tone_hit);
    end
    // A queue issues nothing while its WAIT_BRANCH waits, and that command is delivered
    // before its outcome returns, so a second WAIT_BRANCH for one word never meets a pending
    // one and has no cover point.
    if ((k != KIND_WINDOW) && (k != KIND_WAIT)) begin : g_drive_kind
      c_duplicate_drive :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) drive_hit);
    end
  end

  // Every error of the error table
  for (genvar b = 0; b < ERR_W; b++) begin : g_error
    c_error_raised :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(u_regs.error[b]));
  end

  c_push_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_regs.push3 && u_regs.push_full);

  // Outcomes with every skip class
  for (genvar o = 0; o < OUTCOMES; o++) begin : g_outcome
    for (genvar s = 0; s < SKIP_CLASSES; s++) begin : g_skip
      c_outcome_skip :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) outcome_class[o][s]);
    end
  end

  // Table entries and collisions
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_entry
    c_entry_wins :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) entry_won[e]);
  end

  c_collision_arms :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_branch_collision);
  c_collision_play :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_player_collision);

  // Feedback starts against the running pulse. The early read slot takes only a start whose
  // offset lies above the running pulse's, and a feedback start always has offset 0, so that
  // phase has no feedback point. A PLAY start covers the slot instead.
  for (genvar p = 0; p < PHASES; p++) begin : g_fb_phase
    if (p != PHASE_EARLY) begin : g_reachable
      c_feedback_phase :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) fb_phase[p]);
    end
  end

  c_play_early_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |play_early);

  // Stream stall at a branch decision
  c_stall_at_outcome :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stream_stall && (|outcome_valid));
  c_stall_at_satisfy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stream_stall && (|u_branch.satisfied_r));

  // Resets in mid-traffic, and an access in the first cycle after one
  c_reset_running :
  cover property (@(posedge i_clk) !i_rst_n && i_running && !i_stop);
  c_reset_stopping :
  cover property (@(posedge i_clk) !i_rst_n && i_stopping);
  c_reset_window_open :
  cover property (@(posedge i_clk) !i_rst_n && (|tone_open));
  c_reset_arm_waiting :
  cover property (@(posedge i_clk) !i_rst_n && (|drive_waiting));
  c_reset_playing :
  cover property (@(posedge i_clk) !i_rst_n && i_dac_active);
  c_reset_stream :
  cover property (@(posedge i_clk) !i_rst_n && i_res_tvalid);
  c_reset_write :
  cover property (@(posedge i_clk) !i_rst_n && (i_awvalid || i_wvalid || i_bvalid));
  c_reset_read :
  cover property (@(posedge i_clk) !i_rst_n && (i_arvalid || i_rvalid));
  c_write_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) && i_awvalid);
  c_read_after_reset :
  cover property (@(posedge i_clk) i_rst_n && !$past(i_rst_n) && i_arvalid);

  // START and STOP in every run state. The register port takes a write every second cycle
  // at most, so no CTRL write after a STOP reaches the timebase in the stop cycle.
  c_start_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_start && i_idle);
  c_start_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_start && i_running && !i_stop);
  c_start_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_start && i_stopping);
  c_start_held_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_start && i_start_held);
  c_start_held_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_start_held) && i_running);
  c_stop_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_stop && i_idle);
  c_stop_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_stop && i_running && !i_stop);
  c_stop_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_stop && i_stopping);
  c_stop_start_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_stop && i_start_held);
  c_start_and_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_regs.ctrl_write && u_regs.write_data[0] && u_regs.write_data[1]);

  // Several window starts of one tone in one word
  c_several_starts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) several_starts);
  c_eight_starts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) eight_starts);

  // START and STOP in the pre-roll
  c_start_preroll :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_start && i_preroll);
  c_stop_preroll :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_stop && i_preroll);

  // Result paths of each tone
  c_close_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |close_waiting);
  c_serial_busy_at_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |serial_busy_at_fixed);
  c_last_behind_serial :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |last_behind_serial);

  // Envelope accesses refused after their wait
  c_env_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_regs.write_refused);
  c_env_read_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_regs.read_refused);

endmodule

bind etq_top etq_cover #(
    .N_LINES       (N_LINES),
    .TONES_PER_LINE(TONES_PER_LINE),
    .N_DRIVE       (N_DRIVE)
) u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_awvalid         (i_s_axil_awvalid),
    .i_wvalid          (i_s_axil_wvalid),
    .i_arvalid         (i_s_axil_arvalid),
    .i_bvalid          (axil_bvalid),
    .i_rvalid          (axil_rvalid),
    .i_ctrl_start      (ctrl_start),
    .i_ctrl_stop       (ctrl_stop),
    .i_running         (running),
    .i_stop            (run_stop),
    .i_stopping        (stopping),
    .i_idle            (idle),
    .i_start_held      (start_held),
    .i_preroll         (preroll),
    .i_push_valid      (push_valid),
    .i_push_queue      (push_queue),
    .i_push_instr      (push_instr),
    .i_window_cmd      (window_starts),
    .i_tone_freq_cmd   (tone_freq_cmd),
    .i_tone_phase_cmd  (tone_phase_cmd),
    .i_play_cmd        (play_cmd),
    .i_drive_freq_cmd  (drive_freq_cmd),
    .i_drive_phase_cmd (drive_phase_cmd),
    .i_wait_cmd        (wait_cmd),
    .i_late            (late),
    .i_illegal         (illegal),
    .i_outcome         (outcome),
    .i_fb_start        (fb_start),
    .i_branch_collision(branch_collision),
    .i_player_collision(player_collision),
    .i_dac_active      (dac_tdata != '0),
    .i_fixed           (fixed),
    .i_record          (record),
    .i_overlap         (overlap),
    .i_res_tvalid      (res_tvalid),
    .i_res_tready      (i_res_tready)
);
