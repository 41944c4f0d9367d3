// Instruction queue proof harness

module etq_fv_queues
  import etq_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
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

  // Start in reset
  logic                                                  started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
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
      .i_rst_n          (i_rst_n),
      .i_word           (word),
      .i_running        (running),
      .i_stop           (run_stop),
      .i_idle           (idle),
      .i_push_valid     (i_push_valid),
      .i_push_queue     (i_push_queue),
      .i_push_instr     (i_push_instr),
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
      .i_outcome        (i_outcome),
      .o_late           (late),
      .o_illegal        (illegal)
  );

  // Pushes as the register file gives them: never back to back, never in the stop
  // cycle, never to a full queue, legal opcodes only, and words rising within each queue.
  // Only window starts share a word, on rising samples.
  logic [    N_QUEUES-1:0]                   push;
  logic                                      push_r;
  logic [    N_QUEUES-1:0]                   pushed_any_r;
  logic [    N_QUEUES-1:0][WORD_COUNT_W-1:0] last_word_r;
  logic [    N_QUEUES-1:0][    OFFSET_W-1:0] last_offset_r;
  logic [    N_QUEUES-1:0]                   last_window_r;
  logic [WORD_COUNT_W-1:0]                   push_word;
  logic [    OFFSET_W-1:0]                   push_offset;
  logic                                      push_window;

  assign push_word   = i_push_instr.sample[SAMPLE_COUNT_W-1:OFFSET_W];
  assign push_offset = i_push_instr.sample[OFFSET_W-1:0];
  assign push_window = i_push_instr.opcode == OP_WINDOW;

  always_comb begin
    for (int q = 0; q < N_QUEUES; q++) push[q] = i_push_valid && i_push_queue == QUEUE_IDX_W'(q);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r       <= 1'b0;
      pushed_any_r <= '0;
    end else begin
      push_r <= i_push_valid;
      for (int q = 0; q < N_QUEUES; q++) begin
        if (push[q]) begin
          pushed_any_r[q]  <= 1'b1;
          last_word_r[q]   <= push_word;
          last_offset_r[q] <= push_offset;
          last_window_r[q] <= push_window;
        end
      end
    end
  end

  always_comb begin
    if (i_push_valid) begin
      assume (!push_r && !run_stop && i_push_queue < QUEUE_IDX_W'(N_QUEUES));
      assume (!full[i_push_queue]);
      assume (!pushed_any_r[i_push_queue] || push_word > last_word_r[i_push_queue] ||
              (push_word == last_word_r[i_push_queue] && push_window &&
               last_window_r[i_push_queue] && push_offset > last_offset_r[i_push_queue]));
      // Keep words below 2^40, far from the 61-bit wrap
      assume (push_word[WORD_COUNT_W-1:40] == '0);
      if (i_push_queue == QUEUE_IDX_W'(TONE)) begin
        assume (i_push_instr.opcode inside {OP_WINDOW, OP_SET_FREQ, OP_SET_PHASE});
      end else begin
        assume (i_push_instr.opcode inside {OP_PLAY, OP_SET_FREQ, OP_SET_PHASE, OP_WAIT_BRANCH});
        assume (i_push_instr.skip == i_skip);
      end
    end
  end

  // Hold the skip count
  logic [SKIP_W-1:0] skip_r;

  always_ff @(posedge i_clk) skip_r <= i_skip;

  always_comb begin
    if (started_r) assume (i_skip == skip_r);
  end

  // Check each queue
  etq_queue_rules #(
      .DRIVE(1'b0)
  ) u_tone_rules (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (word),
      .i_running   (running),
      .i_stop      (run_stop),
      .i_push      (push[TONE]),
      .i_push_instr(i_push_instr),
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
      .i_rst_n     (i_rst_n),
      .i_word      (word),
      .i_running   (running),
      .i_stop      (run_stop),
      .i_push      (push[DRIVE]),
      .i_push_instr(i_push_instr),
      .i_level     (level[DRIVE]),
      .i_cmd       ({drive_phase_cmd, drive_freq_cmd, play_cmd}),
      .i_wait_cmd  (wait_cmd),
      .i_window_cmd('0),
      .i_outcome   (i_outcome),
      .i_illegal   (illegal[DRIVE]),
      .i_late      (late[DRIVE]),
      .i_skip      (i_skip)
  );

endmodule
