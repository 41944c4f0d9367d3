// Readout mixer

module etq_mixer
  import etq_pkg::*;
(
  input  logic                                               i_clk,
  input  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0]   i_sample,
  input  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0]   i_cos,
  input  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0]   i_sin,
  output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0]  o_i,
  output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0]  o_q
);
endmodule
