// Sequencer and decoder system wrapper

module etq_dec_system_harness
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int N_LINES        = 1,
    parameter  int TONES_PER_LINE = 4,
    parameter  int N_DRIVE        = 4,
    parameter  int D              = 3,
    parameter  int N_SRC          = 5,
    parameter  int N_SLOTS        = 4,
    localparam int N_TONES        = N_LINES * TONES_PER_LINE,
    localparam int DATA_W         = N_SLOTS * RECORD_W,
    localparam int KEEP_W         = N_SLOTS * RECORD_KEEP_W
) (
    input  logic                                   i_clk,
    input  logic                                   i_seq_rst_n,
    input  logic                                   i_dec_rst_n,
    // Sequencer AXI4-Lite slave
    input  logic [AXI_ADDR_W-1:0]                  i_seq_s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0]                  i_seq_s_axil_awprot,
    input  logic                                   i_seq_s_axil_awvalid,
    output logic                                   o_seq_s_axil_awready,
    input  logic [AXI_DATA_W-1:0]                  i_seq_s_axil_wdata,
    input  logic [AXI_STRB_W-1:0]                  i_seq_s_axil_wstrb,
    input  logic                                   i_seq_s_axil_wvalid,
    output logic                                   o_seq_s_axil_wready,
    output logic [AXI_RESP_W-1:0]                  o_seq_s_axil_bresp,
    output logic                                   o_seq_s_axil_bvalid,
    input  logic                                   i_seq_s_axil_bready,
    input  logic [AXI_ADDR_W-1:0]                  i_seq_s_axil_araddr,
    input  logic [AXI_PROT_W-1:0]                  i_seq_s_axil_arprot,
    input  logic                                   i_seq_s_axil_arvalid,
    output logic                                   o_seq_s_axil_arready,
    output logic [AXI_DATA_W-1:0]                  o_seq_s_axil_rdata,
    output logic [AXI_RESP_W-1:0]                  o_seq_s_axil_rresp,
    output logic                                   o_seq_s_axil_rvalid,
    input  logic                                   i_seq_s_axil_rready,
    // Decoder AXI4-Lite slave
    input  logic [AXI_ADDR_W-1:0]                  i_dec_s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0]                  i_dec_s_axil_awprot,
    input  logic                                   i_dec_s_axil_awvalid,
    output logic                                   o_dec_s_axil_awready,
    input  logic [AXI_DATA_W-1:0]                  i_dec_s_axil_wdata,
    input  logic [AXI_STRB_W-1:0]                  i_dec_s_axil_wstrb,
    input  logic                                   i_dec_s_axil_wvalid,
    output logic                                   o_dec_s_axil_wready,
    output logic [AXI_RESP_W-1:0]                  o_dec_s_axil_bresp,
    output logic                                   o_dec_s_axil_bvalid,
    input  logic                                   i_dec_s_axil_bready,
    input  logic [AXI_ADDR_W-1:0]                  i_dec_s_axil_araddr,
    input  logic [AXI_PROT_W-1:0]                  i_dec_s_axil_arprot,
    input  logic                                   i_dec_s_axil_arvalid,
    output logic                                   o_dec_s_axil_arready,
    output logic [AXI_DATA_W-1:0]                  o_dec_s_axil_rdata,
    output logic [AXI_RESP_W-1:0]                  o_dec_s_axil_rresp,
    output logic                                   o_dec_s_axil_rvalid,
    input  logic                                   i_dec_s_axil_rready,
    // ADC lines
    input  logic [   N_LINES-1:0][CONV_WORD_W-1:0] i_adc_tdata,
    input  logic [   N_LINES-1:0]                  i_adc_tvalid,
    output logic [   N_LINES-1:0]                  o_adc_tready,
    // DAC channels
    output logic [   N_DRIVE-1:0][CONV_WORD_W-1:0] o_dac_tdata,
    output logic [   N_DRIVE-1:0]                  o_dac_tvalid,
    input  logic [   N_DRIVE-1:0]                  i_dac_tready,
    // Sequencer result stream as seen on decoder input 0
    output logic [    DATA_W-1:0]                  o_res_tdata,
    output logic [    KEEP_W-1:0]                  o_res_tkeep,
    output logic                                   o_res_tvalid,
    output logic                                   o_res_tready,
    // Decoder inputs 1 to 4, one group per source
    input  logic [    DATA_W-1:0]                  s1_tdata,
    input  logic [    KEEP_W-1:0]                  s1_tkeep,
    input  logic                                   s1_tvalid,
    output logic                                   s1_tready,
    input  logic [    DATA_W-1:0]                  s2_tdata,
    input  logic [    KEEP_W-1:0]                  s2_tkeep,
    input  logic                                   s2_tvalid,
    output logic                                   s2_tready,
    input  logic [    DATA_W-1:0]                  s3_tdata,
    input  logic [    KEEP_W-1:0]                  s3_tkeep,
    input  logic                                   s3_tvalid,
    output logic                                   s3_tready,
    input  logic [    DATA_W-1:0]                  s4_tdata,
    input  logic [    KEEP_W-1:0]                  s4_tkeep,
    input  logic                                   s4_tvalid,
    output logic                                   s4_tready,
    // Decoder records
    output logic [     OUT_W-1:0]                  o_rec_tdata,
    output logic                                   o_rec_tvalid,
    output logic                                   o_rec_tlast,
    input  logic                                   i_rec_tready,
    output logic                                   o_seq_irq,
    output logic                                   o_dec_irq
);

  logic [ N_SRC-1:0][DATA_W-1:0] src_tdata;
  logic [ N_SRC-1:0][KEEP_W-1:0] src_tkeep;
  logic [ N_SRC-1:0]             src_tvalid;
  logic [ N_SRC-1:0]             src_tready;
  logic [DATA_W-1:0]             res_tdata;
  logic [KEEP_W-1:0]             res_tkeep;
  logic                          res_tvalid;

  // Refuse builds whose stream and inputs differ
  if (N_TONES != N_SLOTS || N_SRC != 5) begin : g_build_check
    $error("the system harness needs N_TONES equal to N_SLOTS and N_SRC of 5");
  end

  // Join the sequencer's stream to input 0
  assign src_tdata[0] = res_tdata;
  assign src_tkeep[0] = res_tkeep;
  assign src_tvalid[0] = res_tvalid;
  assign o_res_tdata = res_tdata;
  assign o_res_tkeep = res_tkeep;
  assign o_res_tvalid = res_tvalid;
  assign o_res_tready = src_tready[0];

  // Gather the source groups
  assign src_tdata[1] = s1_tdata;
  assign src_tkeep[1] = s1_tkeep;
  assign src_tvalid[1] = s1_tvalid;
  assign s1_tready = src_tready[1];
  assign src_tdata[2] = s2_tdata;
  assign src_tkeep[2] = s2_tkeep;
  assign src_tvalid[2] = s2_tvalid;
  assign s2_tready = src_tready[2];
  assign src_tdata[3] = s3_tdata;
  assign src_tkeep[3] = s3_tkeep;
  assign src_tvalid[3] = s3_tvalid;
  assign s3_tready = src_tready[3];
  assign src_tdata[4] = s4_tdata;
  assign src_tkeep[4] = s4_tkeep;
  assign src_tvalid[4] = s4_tvalid;
  assign s4_tready = src_tready[4];

  etq_top #(
      .N_LINES       (N_LINES),
      .TONES_PER_LINE(TONES_PER_LINE),
      .N_DRIVE       (N_DRIVE)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_seq_rst_n),
      .i_s_axil_awaddr (i_seq_s_axil_awaddr),
      .i_s_axil_awprot (i_seq_s_axil_awprot),
      .i_s_axil_awvalid(i_seq_s_axil_awvalid),
      .o_s_axil_awready(o_seq_s_axil_awready),
      .i_s_axil_wdata  (i_seq_s_axil_wdata),
      .i_s_axil_wstrb  (i_seq_s_axil_wstrb),
      .i_s_axil_wvalid (i_seq_s_axil_wvalid),
      .o_s_axil_wready (o_seq_s_axil_wready),
      .o_s_axil_bresp  (o_seq_s_axil_bresp),
      .o_s_axil_bvalid (o_seq_s_axil_bvalid),
      .i_s_axil_bready (i_seq_s_axil_bready),
      .i_s_axil_araddr (i_seq_s_axil_araddr),
      .i_s_axil_arprot (i_seq_s_axil_arprot),
      .i_s_axil_arvalid(i_seq_s_axil_arvalid),
      .o_s_axil_arready(o_seq_s_axil_arready),
      .o_s_axil_rdata  (o_seq_s_axil_rdata),
      .o_s_axil_rresp  (o_seq_s_axil_rresp),
      .o_s_axil_rvalid (o_seq_s_axil_rvalid),
      .i_s_axil_rready (i_seq_s_axil_rready),
      .i_adc_tdata     (i_adc_tdata),
      .i_adc_tvalid    (i_adc_tvalid),
      .o_adc_tready    (o_adc_tready),
      .o_dac_tdata     (o_dac_tdata),
      .o_dac_tvalid    (o_dac_tvalid),
      .i_dac_tready    (i_dac_tready),
      .o_res_tdata     (res_tdata),
      .o_res_tkeep     (res_tkeep),
      .o_res_tvalid    (res_tvalid),
      .i_res_tready    (src_tready[0]),
      .o_irq           (o_seq_irq)
  );

  etq_dec_top #(
      .D      (D),
      .N_SRC  (N_SRC),
      .N_SLOTS(N_SLOTS)
  ) u_dec (
      .i_clk           (i_clk),
      .i_rst_n         (i_dec_rst_n),
      .i_s_axil_awaddr (i_dec_s_axil_awaddr),
      .i_s_axil_awprot (i_dec_s_axil_awprot),
      .i_s_axil_awvalid(i_dec_s_axil_awvalid),
      .o_s_axil_awready(o_dec_s_axil_awready),
      .i_s_axil_wdata  (i_dec_s_axil_wdata),
      .i_s_axil_wstrb  (i_dec_s_axil_wstrb),
      .i_s_axil_wvalid (i_dec_s_axil_wvalid),
      .o_s_axil_wready (o_dec_s_axil_wready),
      .o_s_axil_bresp  (o_dec_s_axil_bresp),
      .o_s_axil_bvalid (o_dec_s_axil_bvalid),
      .i_s_axil_bready (i_dec_s_axil_bready),
      .i_s_axil_araddr (i_dec_s_axil_araddr),
      .i_s_axil_arprot (i_dec_s_axil_arprot),
      .i_s_axil_arvalid(i_dec_s_axil_arvalid),
      .o_s_axil_arready(o_dec_s_axil_arready),
      .o_s_axil_rdata  (o_dec_s_axil_rdata),
      .o_s_axil_rresp  (o_dec_s_axil_rresp),
      .o_s_axil_rvalid (o_dec_s_axil_rvalid),
      .i_s_axil_rready (i_dec_s_axil_rready),
      .i_src_tdata     (src_tdata),
      .i_src_tkeep     (src_tkeep),
      .i_src_tvalid    (src_tvalid),
      .o_src_tready    (src_tready),
      .o_rec_tdata     (o_rec_tdata),
      .o_rec_tvalid    (o_rec_tvalid),
      .o_rec_tlast     (o_rec_tlast),
      .i_rec_tready    (i_rec_tready),
      .o_irq           (o_dec_irq)
  );

endmodule
