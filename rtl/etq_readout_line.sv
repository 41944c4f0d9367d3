// Readout line

module etq_readout_line
  import etq_pkg::*;
#(
  parameter int TONES = 8
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [CONV_WORD_W-1:0]        i_adc_tdata,
  input  logic                          i_adc_tvalid,
  output logic                          o_adc_tready,
  input  logic [WORD_COUNT_W-1:0]       i_word,
  input  logic                          i_running,
  input  logic                          i_start,
  input  logic                          i_stop,
  input  etq_cmd_t [TONES-1:0]          i_window_cmd,
  input  etq_cmd_t [TONES-1:0]          i_freq_cmd,
  input  etq_cmd_t [TONES-1:0]          i_phase_cmd,
  input  etq_disc_cfg_t [TONES-1:0]     i_disc_cfg,
  output etq_result_t [TONES-1:0][1:0]  o_result,
  output logic                          o_adc_gap,
  output logic [TONES-1:0]              o_overlap
);
endmodule
