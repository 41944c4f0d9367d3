// Timebase

module etq_timebase
  import etq_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_start,
  input  logic                    i_stop,
  output logic [WORD_COUNT_W-1:0] o_word,
  output logic                    o_running,
  output logic                    o_start,
  output logic                    o_stop,
  output logic                    o_stopping,
  output logic                    o_idle,
  output logic                    o_start_held
);
endmodule
