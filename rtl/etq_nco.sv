// Numerically controlled oscillator, eight samples a word

module etq_nco
  import etq_pkg::*;
#(
  parameter int ADVANCE = 0
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic [WORD_COUNT_W-1:0]                       i_word,
  input  logic                                          i_stop,
  input  etq_cmd_t                                      i_freq_cmd,
  input  etq_cmd_t                                      i_phase_cmd,
  output logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] o_cos,
  output logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] o_sin
);
endmodule
