// Decoder netlist behind the RTL top's name

// The netlist has the parameters of its build fixed and no parameter ports, so run_gate.py
// renames its top to etq_dec_top_gates and this module takes the parameters that the
// harness passes. run_gate.py checks that the harness is built with the netlist's file list.
module etq_dec_top
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 7,
    parameter  int N_SRC    = 7,
    parameter  int N_SLOTS  = 16,
    localparam int N_DATA   = D * D,
    localparam int N_STAB   = (D * D - 1) / 2,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // AXI4-Lite slave
    input  logic [AXI_ADDR_W-1:0]                            i_s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0]                            i_s_axil_awprot,
    input  logic                                             i_s_axil_awvalid,
    output logic                                             o_s_axil_awready,
    input  logic [AXI_DATA_W-1:0]                            i_s_axil_wdata,
    input  logic [AXI_STRB_W-1:0]                            i_s_axil_wstrb,
    input  logic                                             i_s_axil_wvalid,
    output logic                                             o_s_axil_wready,
    output logic [AXI_RESP_W-1:0]                            o_s_axil_bresp,
    output logic                                             o_s_axil_bvalid,
    input  logic                                             i_s_axil_bready,
    input  logic [AXI_ADDR_W-1:0]                            i_s_axil_araddr,
    input  logic [AXI_PROT_W-1:0]                            i_s_axil_arprot,
    input  logic                                             i_s_axil_arvalid,
    output logic                                             o_s_axil_arready,
    output logic [AXI_DATA_W-1:0]                            o_s_axil_rdata,
    output logic [AXI_RESP_W-1:0]                            o_s_axil_rresp,
    output logic                                             o_s_axil_rvalid,
    input  logic                                             i_s_axil_rready,
    // Result stream inputs
    input  logic [     N_SRC-1:0][     N_SLOTS*RECORD_W-1:0] i_src_tdata,
    input  logic [     N_SRC-1:0][N_SLOTS*RECORD_KEEP_W-1:0] i_src_tkeep,
    input  logic [     N_SRC-1:0]                            i_src_tvalid,
    output logic [     N_SRC-1:0]                            o_src_tready,
    // Decoder records
    output logic [     OUT_W-1:0]                            o_rec_tdata,
    output logic                                             o_rec_tvalid,
    output logic                                             o_rec_tlast,
    input  logic                                             i_rec_tready,
    output logic                                             o_irq
);

  etq_dec_top_gates u_gates (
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
      .i_src_tdata     (i_src_tdata),
      .i_src_tkeep     (i_src_tkeep),
      .i_src_tvalid    (i_src_tvalid),
      .o_src_tready    (o_src_tready),
      .o_rec_tdata     (o_rec_tdata),
      .o_rec_tvalid    (o_rec_tvalid),
      .o_rec_tlast     (o_rec_tlast),
      .i_rec_tready    (i_rec_tready),
      .o_irq           (o_irq)
  );

endmodule
