// Boxcar integrator, one tone

module etq_boxcar
  import etq_pkg::*;
(
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,
  input  logic [WORD_COUNT_W-1:0]                           i_word,
  input  logic                                              i_running,
  input  logic                                              i_start,
  input  logic                                              i_stop,
  input  etq_cmd_t                                          i_window_cmd,
  input  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_i,
  input  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_q,
  output etq_result_t [1:0]                                 o_result,
  output logic                                              o_overlap
);
endmodule
