// Instruction queue proof harness

module etq_fv_queues
  import etq_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_start,
    input logic                           i_stop,
    input logic                           i_push_valid,
    input logic         [QUEUE_IDX_W-1:0] i_push_queue,
    input etq_instr_t                     i_push_instr,
    input etq_outcome_t                   i_outcome,
    input logic         [     SKIP_W-1:0] i_skip
);

  localparam int N_QUEUES = 2;
  localparam int TONE = 0;
  localparam int DRIVE = 1;
  localparam int NUMBER_W = 16;
  // Words stay below 2^40, far from the 61-bit wrap
  localparam int PUSH_WORD_W = 40;

  logic            [WORD_COUNT_W-1:0]                    word;
  logic                                                  running;
  logic                                                  run_start;
  logic                                                  preroll;
  logic                                                  run_stop;
  logic                                                  stopping;
  logic                                                  idle;
  logic                                                  start_held;
  logic            [    N_QUEUES-1:0]                    full;
  logic            [    N_QUEUES-1:0][QUEUE_LEVEL_W-1:0] level;
  etq_window_cmd_t                                       window_cmd;
  etq_cmd_t                                              tone_freq_cmd;
  etq_cmd_t                                              tone_phase_cmd;
  etq_cmd_t                                              play_cmd;
  etq_cmd_t                                              drive_freq_cmd;
  etq_cmd_t                                              drive_phase_cmd;
  etq_wait_cmd_t                                         wait_cmd;
  logic            [    N_QUEUES-1:0]                    late;
  logic            [    N_QUEUES-1:0]                    illegal;
  logic                                                  owed_r;
  etq_outcome_t                                          outcome;

  // Reset in the first step only. A later reset would lead to a state that the first
  // one reaches with more steps left, since it resets the design, the checkers and the
  // harness alike.
  logic                                                  started_r = 1'b0;
  logic                                                  rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r;

  // Pushes as the register file gives them: never back to back, never in the stop
  // cycle, never to a full queue, legal opcodes only, and words rising within each queue.
  // Only window starts share a word, on rising samples. Each carries its push number in
  // arg[31:16], and a WINDOW also in its length. An input outside these rules pushes
  // nothing, so the solver never has to refute it.
  logic       [   N_QUEUES-1:0]                  push;
  logic       [   N_QUEUES-1:0]                  allowed;
  logic                                          push_valid;
  etq_instr_t                                    push_instr;
  logic                                          push_r;
  logic       [   N_QUEUES-1:0]                  pushed_any_r;
  logic       [   N_QUEUES-1:0][PUSH_WORD_W-1:0] last_word_r;
  logic       [   N_QUEUES-1:0][   OFFSET_W-1:0] last_offset_r;
  logic       [   N_QUEUES-1:0]                  last_window_r;
  logic       [   N_QUEUES-1:0][   NUMBER_W-1:0] number_r;
  logic       [PUSH_WORD_W-1:0]                  push_word;
  logic       [   OFFSET_W-1:0]                  push_offset;
  logic                                          push_window;
  logic       [     SKIP_W-1:0]                  skip_r;

  assign push_word   = i_push_instr.sample[OFFSET_W+:PUSH_WORD_W];
  assign push_offset = i_push_instr.sample[OFFSET_W-1:0];
  assign push_window = i_push_instr.opcode == OP_WINDOW;

  always_comb begin
    allowed[TONE] = i_push_instr.opcode inside {OP_WINDOW, OP_SET_FREQ, OP_SET_PHASE};
    allowed[DRIVE] = i_push_instr.opcode inside {OP_PLAY, OP_SET_FREQ, OP_SET_PHASE, OP_WAIT_BRANCH};
    for (int q = 0; q < N_QUEUES; q++) begin
      allowed[q] = allowed[q] && !full[q] && (!pushed_any_r[q] || push_word > last_word_r[q] ||
          (push_word == last_word_r[q] && push_window && last_window_r[q] &&
           push_offset > last_offset_r[q]));
      push[q] = i_push_valid && !push_r && !run_stop && i_push_queue == QUEUE_IDX_W'(q) &&
          allowed[q];
    end
    push_valid = |push;
  end

  always_comb begin
    push_instr = i_push_instr;
    push_instr.sample[SAMPLE_COUNT_W-1:OFFSET_W+PUSH_WORD_W] = '0;
    push_instr.arg[ARG_W-1-:NUMBER_W] = number_r[i_push_queue==QUEUE_IDX_W'(DRIVE)];
    if (push_window) push_instr.arg[WINDOW_LEN_W-1:0] = number_r[TONE];
    if (i_push_queue == QUEUE_IDX_W'(DRIVE)) push_instr.skip = skip_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      push_r       <= 1'b0;
      pushed_any_r <= '0;
      number_r     <= '0;
    end else begin
      push_r <= push_valid;
      for (int q = 0; q < N_QUEUES; q++) begin
        if (push[q]) begin
          pushed_any_r[q]  <= 1'b1;
          last_word_r[q]   <= push_word;
          last_offset_r[q] <= push_offset;
          last_window_r[q] <= push_window;
          number_r[q]      <= number_r[q] + 1'b1;
        end
      end
    end
  end

  // Take one skip count for every WAIT_BRANCH of the trace
  always_ff @(posedge i_clk) begin
    if (!started_r) skip_r <= i_skip;
  end

  // Answer only a delivered wait, before a STOP, and never both taken and timed out
  always_ff @(posedge i_clk) begin
    if (!rst_n || run_stop || outcome.valid) owed_r <= 1'b0;
    else if (wait_cmd.valid) owed_r <= 1'b1;
  end

  always_comb begin
    outcome         = i_outcome;
    outcome.valid   = i_outcome.valid && owed_r && !wait_cmd.valid;
    outcome.timeout = i_outcome.timeout && !i_outcome.taken;
  end

  etq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_start     (i_start),
      .i_stop      (i_stop),
      .o_word      (word),
      .o_running   (running),
      .o_start     (run_start),
      .o_preroll   (preroll),
      .o_stop      (run_stop),
      .o_stopping  (stopping),
      .o_idle      (idle),
      .o_start_held(start_held)
  );

  // The sequencer is elaborated alone with one tone and one drive queue
  etq_sequencer u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_word           (word),
      .i_running        (running),
      .i_stop           (run_stop),
      .i_idle           (idle),
      .i_push_valid     (push_valid),
      .i_push_queue     (i_push_queue),
      .i_push_instr     (push_instr),
      .i_clear          ('0),
      .o_full           (full),
      .o_level          (level),
      .o_window_cmd     (window_cmd),
      .o_tone_freq_cmd  (tone_freq_cmd),
      .o_tone_phase_cmd (tone_phase_cmd),
      .o_play_cmd       (play_cmd),
      .o_drive_freq_cmd (drive_freq_cmd),
      .o_drive_phase_cmd(drive_phase_cmd),
      .o_wait_cmd       (wait_cmd),
      .i_outcome        (outcome),
      .o_late           (late),
      .o_illegal        (illegal)
  );

  // Check each queue
  etq_queue_rules #(
      .DRIVE(1'b0)
  ) u_tone_rules (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_word      (word),
      .i_running   (running),
      .i_stop      (run_stop),
      .i_push      (push[TONE]),
      .i_push_instr(push_instr),
      .i_level     (level[TONE]),
      .i_cmd       ({tone_phase_cmd, tone_freq_cmd, etq_cmd_t'('0)}),
      .i_wait_cmd  ('0),
      .i_window_cmd(window_cmd),
      .i_outcome   ('0),
      .i_illegal   (illegal[TONE]),
      .i_late      (late[TONE]),
      .i_skip      ('0)
  );

  etq_queue_rules #(
      .DRIVE(1'b1)
  ) u_drive_rules (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_word      (word),
      .i_running   (running),
      .i_stop      (run_stop),
      .i_push      (push[DRIVE]),
      .i_push_instr(push_instr),
      .i_level     (level[DRIVE]),
      .i_cmd       ({drive_phase_cmd, drive_freq_cmd, play_cmd}),
      .i_wait_cmd  (wait_cmd),
      .i_window_cmd('0),
      .i_outcome   (outcome),
      .i_illegal   (illegal[DRIVE]),
      .i_late      (late[DRIVE]),
      .i_skip      (skip_r)
  );

endmodule
