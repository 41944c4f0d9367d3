// Instruction queues

module etq_sequencer
  import etq_pkg::*;
#(
  parameter int N_TONES = 16,
  parameter int N_DRIVE = 16
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  logic [WORD_COUNT_W-1:0]                     i_word,
  input  logic                                        i_running,
  input  logic                                        i_stop,
  input  logic                                        i_idle,
  input  logic                                        i_push_valid,
  input  logic [QUEUE_IDX_W-1:0]                      i_push_queue,
  input  etq_instr_t                                  i_push_instr,
  input  logic [N_TONES+N_DRIVE-1:0]                  i_clear,
  output logic [N_TONES+N_DRIVE-1:0]                  o_full,
  output logic [N_TONES+N_DRIVE-1:0][QUEUE_LEVEL_W-1:0] o_level,
  output etq_cmd_t [N_TONES-1:0]                      o_window_cmd,
  output etq_cmd_t [N_TONES-1:0]                      o_tone_freq_cmd,
  output etq_cmd_t [N_TONES-1:0]                      o_tone_phase_cmd,
  output etq_cmd_t [N_DRIVE-1:0]                      o_play_cmd,
  output etq_cmd_t [N_DRIVE-1:0]                      o_drive_freq_cmd,
  output etq_cmd_t [N_DRIVE-1:0]                      o_drive_phase_cmd,
  output etq_wait_cmd_t [N_DRIVE-1:0]                 o_wait_cmd,
  input  etq_outcome_t [N_DRIVE-1:0]                  i_outcome,
  output logic [N_TONES+N_DRIVE-1:0]                  o_late,
  output logic [N_TONES+N_DRIVE-1:0]                  o_illegal
);
endmodule
