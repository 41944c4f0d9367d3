// Register file

module etq_regs
  import etq_pkg::*;
#(
  parameter int N_LINES = 2,
  parameter int TONES_PER_LINE = 8,
  parameter int N_DRIVE = 16,
  localparam int N_TONES = N_LINES * TONES_PER_LINE,
  localparam int N_QUEUES = N_TONES + N_DRIVE
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  // AXI4-Lite slave
  input  logic [AXI_ADDR_W-1:0]                  i_s_axil_awaddr,
  input  logic [2:0]                             i_s_axil_awprot,
  input  logic                                   i_s_axil_awvalid,
  output logic                                   o_s_axil_awready,
  input  logic [AXI_DATA_W-1:0]                  i_s_axil_wdata,
  input  logic [3:0]                             i_s_axil_wstrb,
  input  logic                                   i_s_axil_wvalid,
  output logic                                   o_s_axil_wready,
  output logic [1:0]                             o_s_axil_bresp,
  output logic                                   o_s_axil_bvalid,
  input  logic                                   i_s_axil_bready,
  input  logic [AXI_ADDR_W-1:0]                  i_s_axil_araddr,
  input  logic [2:0]                             i_s_axil_arprot,
  input  logic                                   i_s_axil_arvalid,
  output logic                                   o_s_axil_arready,
  output logic [AXI_DATA_W-1:0]                  o_s_axil_rdata,
  output logic [1:0]                             o_s_axil_rresp,
  output logic                                   o_s_axil_rvalid,
  input  logic                                   i_s_axil_rready,
  // Timebase
  output logic                                   o_start,
  output logic                                   o_stop,
  input  logic [WORD_COUNT_W-1:0]                i_word,
  input  logic                                   i_running,
  input  logic                                   i_stopping,
  input  logic                                   i_start_held,
  // Queues
  output logic                                   o_push_valid,
  output logic [QUEUE_IDX_W-1:0]                 o_push_queue,
  output etq_instr_t                             o_push_instr,
  output logic [N_QUEUES-1:0]                    o_queue_clear,
  input  logic [N_QUEUES-1:0]                    i_queue_full,
  input  logic [N_QUEUES-1:0][QUEUE_LEVEL_W-1:0] i_queue_level,
  // Settings
  output etq_disc_cfg_t [N_TONES-1:0]            o_disc_cfg,
  output etq_entry_t [TABLE_ENTRIES-1:0]         o_table,
  output etq_wave_t [N_DRIVE-1:0][WAVES-1:0]     o_wave_table,
  // Envelope access
  output etq_env_req_t [N_DRIVE-1:0]             o_env_req,
  input  logic [N_DRIVE-1:0]                     i_env_req_ready,
  input  logic [N_DRIVE-1:0]                     i_env_rsp_valid,
  input  logic [N_DRIVE-1:0][ENV_WORD_W-1:0]     i_env_rsp_rdata,
  // Events
  input  logic [N_QUEUES-1:0]                    i_late,
  input  logic [N_QUEUES-1:0]                    i_illegal,
  input  logic [N_DRIVE-1:0]                     i_timeout,
  input  logic [N_DRIVE-1:0]                     i_branch_collision,
  input  logic [N_DRIVE-1:0]                     i_player_collision,
  input  logic [N_TONES-1:0]                     i_overlap,
  input  logic [2*N_TONES-1:0]                   i_drop,
  input  logic [N_LINES-1:0]                     i_adc_gap,
  input  logic [N_DRIVE-1:0]                     i_dac_stall,
  output logic                                   o_irq
);
endmodule
