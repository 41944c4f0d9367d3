// Feedback branch unit

module etq_branch
  import etq_pkg::*;
#(
  parameter int N_TONES = 16,
  parameter int N_DRIVE = 16
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic [WORD_COUNT_W-1:0]            i_word,
  input  logic                               i_running,
  input  logic                               i_start,
  input  logic                               i_stop,
  input  etq_result_t [N_TONES-1:0][1:0]     i_result,
  input  etq_wait_cmd_t [N_DRIVE-1:0]        i_wait_cmd,
  input  etq_entry_t [TABLE_ENTRIES-1:0]     i_table,
  output etq_outcome_t [N_DRIVE-1:0]         o_outcome,
  output etq_start_t [N_DRIVE-1:0]           o_fb_start,
  output logic [N_DRIVE-1:0]                 o_timeout,
  output logic [N_DRIVE-1:0]                 o_collision
);
endmodule
