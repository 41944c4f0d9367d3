// Result stream

module etq_result_stream
  import etq_pkg::*;
#(
  parameter int N_TONES = 16
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  etq_result_t [N_TONES-1:0][1:0] i_result,
  output logic [N_TONES*128-1:0]         o_tdata,
  output logic [N_TONES*16-1:0]          o_tkeep,
  output logic                           o_tvalid,
  input  logic                           i_tready,
  output logic [2*N_TONES-1:0]           o_drop
);
endmodule
