// Sequencer testbench top

module etq_sequencer_tb
  import etq_pkg::*;
#(
    parameter  int N_TONES  = 4,
    parameter  int N_DRIVE  = 4,
    localparam int N_QUEUES = N_TONES + N_DRIVE
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_start,
    input  logic                                                  i_stop,
    input  logic                                                  i_push_valid,
    input  logic            [ QUEUE_IDX_W-1:0]                    i_push_queue,
    input  etq_instr_t                                            i_push_instr,
    input  logic            [    N_QUEUES-1:0]                    i_clear,
    input  etq_outcome_t    [     N_DRIVE-1:0]                    i_outcome,
    output logic            [WORD_COUNT_W-1:0]                    o_word,
    output logic                                                  o_running,
    output logic                                                  o_start,
    output logic                                                  o_preroll,
    output logic                                                  o_stop,
    output logic                                                  o_stopping,
    output logic                                                  o_idle,
    output logic                                                  o_start_held,
    output logic            [    N_QUEUES-1:0]                    o_full,
    output logic            [    N_QUEUES-1:0][QUEUE_LEVEL_W-1:0] o_level,
    output etq_window_cmd_t [     N_TONES-1:0]                    o_window_cmd,
    output etq_cmd_t        [     N_TONES-1:0]                    o_tone_freq_cmd,
    output etq_cmd_t        [     N_TONES-1:0]                    o_tone_phase_cmd,
    output etq_cmd_t        [     N_DRIVE-1:0]                    o_play_cmd,
    output etq_cmd_t        [     N_DRIVE-1:0]                    o_drive_freq_cmd,
    output etq_cmd_t        [     N_DRIVE-1:0]                    o_drive_phase_cmd,
    output etq_wait_cmd_t   [     N_DRIVE-1:0]                    o_wait_cmd,
    output logic            [    N_QUEUES-1:0]                    o_late,
    output logic            [    N_QUEUES-1:0]                    o_illegal
);

  etq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_stop      (i_stop),
      .o_word      (o_word),
      .o_running   (o_running),
      .o_start     (o_start),
      .o_preroll   (o_preroll),
      .o_stop      (o_stop),
      .o_stopping  (o_stopping),
      .o_idle      (o_idle),
      .o_start_held(o_start_held)
  );

  etq_sequencer #(
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_sequencer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_word           (o_word),
      .i_running        (o_running),
      .i_stop           (o_stop),
      .i_idle           (o_idle),
      .i_push_valid     (i_push_valid),
      .i_push_queue     (i_push_queue),
      .i_push_instr     (i_push_instr),
      .i_clear          (i_clear),
      .o_full           (o_full),
      .o_level          (o_level),
      .o_window_cmd     (o_window_cmd),
      .o_tone_freq_cmd  (o_tone_freq_cmd),
      .o_tone_phase_cmd (o_tone_phase_cmd),
      .o_play_cmd       (o_play_cmd),
      .o_drive_freq_cmd (o_drive_freq_cmd),
      .o_drive_phase_cmd(o_drive_phase_cmd),
      .o_wait_cmd       (o_wait_cmd),
      .i_outcome        (i_outcome),
      .o_late           (o_late),
      .o_illegal        (o_illegal)
  );

endmodule
