// Discriminator, one lane

module etq_discriminator
  import etq_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  etq_result_t   i_result,
  input  etq_disc_cfg_t i_cfg,
  output etq_result_t   o_result
);
endmodule
