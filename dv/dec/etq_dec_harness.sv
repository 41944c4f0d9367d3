// Decoder testbench wrapper

module etq_dec_harness
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D       = 7,
    parameter  int N_SRC   = 7,
    parameter  int N_SLOTS = 16,
    localparam int MAX_SRC = 7,
    localparam int DATA_W  = N_SLOTS * RECORD_W,
    localparam int KEEP_W  = N_SLOTS * RECORD_KEEP_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // AXI4-Lite slave
    input  logic [AXI_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0] i_s_axil_awprot,
    input  logic                  i_s_axil_awvalid,
    output logic                  o_s_axil_awready,
    input  logic [AXI_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_axil_wstrb,
    input  logic                  i_s_axil_wvalid,
    output logic                  o_s_axil_wready,
    output logic [AXI_RESP_W-1:0] o_s_axil_bresp,
    output logic                  o_s_axil_bvalid,
    input  logic                  i_s_axil_bready,
    input  logic [AXI_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [AXI_PROT_W-1:0] i_s_axil_arprot,
    input  logic                  i_s_axil_arvalid,
    output logic                  o_s_axil_arready,
    output logic [AXI_DATA_W-1:0] o_s_axil_rdata,
    output logic [AXI_RESP_W-1:0] o_s_axil_rresp,
    output logic                  o_s_axil_rvalid,
    input  logic                  i_s_axil_rready,
    // Result stream inputs, one group per source
    input  logic [    DATA_W-1:0] s0_tdata,
    input  logic [    KEEP_W-1:0] s0_tkeep,
    input  logic                  s0_tvalid,
    output logic                  s0_tready,
    input  logic [    DATA_W-1:0] s1_tdata,
    input  logic [    KEEP_W-1:0] s1_tkeep,
    input  logic                  s1_tvalid,
    output logic                  s1_tready,
    input  logic [    DATA_W-1:0] s2_tdata,
    input  logic [    KEEP_W-1:0] s2_tkeep,
    input  logic                  s2_tvalid,
    output logic                  s2_tready,
    input  logic [    DATA_W-1:0] s3_tdata,
    input  logic [    KEEP_W-1:0] s3_tkeep,
    input  logic                  s3_tvalid,
    output logic                  s3_tready,
    input  logic [    DATA_W-1:0] s4_tdata,
    input  logic [    KEEP_W-1:0] s4_tkeep,
    input  logic                  s4_tvalid,
    output logic                  s4_tready,
    input  logic [    DATA_W-1:0] s5_tdata,
    input  logic [    KEEP_W-1:0] s5_tkeep,
    input  logic                  s5_tvalid,
    output logic                  s5_tready,
    input  logic [    DATA_W-1:0] s6_tdata,
    input  logic [    KEEP_W-1:0] s6_tkeep,
    input  logic                  s6_tvalid,
    output logic                  s6_tready,
    // Decoder records
    output logic [     OUT_W-1:0] o_rec_tdata,
    output logic                  o_rec_tvalid,
    output logic                  o_rec_tlast,
    input  logic                  i_rec_tready,
    output logic                  o_irq
);

  logic [MAX_SRC-1:0][DATA_W-1:0] all_tdata;
  logic [MAX_SRC-1:0][KEEP_W-1:0] all_tkeep;
  logic [MAX_SRC-1:0]             all_tvalid;
  logic [MAX_SRC-1:0]             all_tready;
  logic [  N_SRC-1:0][DATA_W-1:0] src_tdata;
  logic [  N_SRC-1:0][KEEP_W-1:0] src_tkeep;
  logic [  N_SRC-1:0]             src_tvalid;
  logic [  N_SRC-1:0]             src_tready;

  // Gather the source groups
  assign all_tdata[0] = s0_tdata;
  assign all_tkeep[0] = s0_tkeep;
  assign all_tvalid[0] = s0_tvalid;
  assign s0_tready = all_tready[0];

  assign all_tdata[1] = s1_tdata;
  assign all_tkeep[1] = s1_tkeep;
  assign all_tvalid[1] = s1_tvalid;
  assign s1_tready = all_tready[1];

  assign all_tdata[2] = s2_tdata;
  assign all_tkeep[2] = s2_tkeep;
  assign all_tvalid[2] = s2_tvalid;
  assign s2_tready = all_tready[2];

  assign all_tdata[3] = s3_tdata;
  assign all_tkeep[3] = s3_tkeep;
  assign all_tvalid[3] = s3_tvalid;
  assign s3_tready = all_tready[3];

  assign all_tdata[4] = s4_tdata;
  assign all_tkeep[4] = s4_tkeep;
  assign all_tvalid[4] = s4_tvalid;
  assign s4_tready = all_tready[4];

  assign all_tdata[5] = s5_tdata;
  assign all_tkeep[5] = s5_tkeep;
  assign all_tvalid[5] = s5_tvalid;
  assign s5_tready = all_tready[5];

  assign all_tdata[6] = s6_tdata;
  assign all_tkeep[6] = s6_tkeep;
  assign all_tvalid[6] = s6_tvalid;
  assign s6_tready = all_tready[6];

  // Keep the groups of absent sources unused and not ready
  for (genvar s = 0; s < MAX_SRC; s++) begin : g_src
    if (s < N_SRC) begin : g_used
      assign src_tdata[s]  = all_tdata[s];
      assign src_tkeep[s]  = all_tkeep[s];
      assign src_tvalid[s] = all_tvalid[s];
      assign all_tready[s] = src_tready[s];
    end else begin : g_absent
      assign all_tready[s] = 1'b0;
    end
  end

  etq_dec_top #(
      .D      (D),
      .N_SRC  (N_SRC),
      .N_SLOTS(N_SLOTS)
  ) u_top (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .i_src_tdata     (src_tdata),
      .i_src_tkeep     (src_tkeep),
      .i_src_tvalid    (src_tvalid),
      .o_src_tready    (src_tready),
      .o_rec_tdata     (o_rec_tdata),
      .o_rec_tvalid    (o_rec_tvalid),
      .o_rec_tlast     (o_rec_tlast),
      .i_rec_tready    (i_rec_tready),
      .o_irq           (o_irq)
  );

endmodule
