// Pulse player, one drive channel

module etq_pulse_player
  import etq_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [WORD_COUNT_W-1:0] i_word,
  input  logic                    i_running,
  input  logic                    i_stop,
  input  etq_start_t              i_fb_start,
  input  etq_cmd_t                i_play_cmd,
  input  etq_cmd_t                i_freq_cmd,
  input  etq_cmd_t                i_phase_cmd,
  input  etq_wave_t [WAVES-1:0]   i_wave_table,
  input  etq_env_req_t            i_env_req,
  output logic                    o_env_req_ready,
  output logic                    o_env_rsp_valid,
  output logic [ENV_WORD_W-1:0]   o_env_rsp_rdata,
  output logic [CONV_WORD_W-1:0]  o_dac_tdata,
  output logic                    o_dac_tvalid,
  input  logic                    i_dac_tready,
  output logic                    o_collision,
  output logic                    o_dac_stall
);
endmodule
