// Register AXI4-Lite front end

module etq_regs_axi
  import etq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // AXI4-Lite handshakes
    input  logic                  i_s_axil_awvalid,
    output logic                  o_s_axil_awready,
    input  logic                  i_s_axil_wvalid,
    output logic                  o_s_axil_wready,
    output logic [           1:0] o_s_axil_bresp,
    output logic                  o_s_axil_bvalid,
    input  logic                  i_s_axil_bready,
    input  logic                  i_s_axil_arvalid,
    output logic                  o_s_axil_arready,
    output logic [AXI_DATA_W-1:0] o_s_axil_rdata,
    output logic [           1:0] o_s_axil_rresp,
    output logic                  o_s_axil_rvalid,
    input  logic                  i_s_axil_rready,
    // Write requests to the register bank
    output logic                  o_write,
    input  logic                  i_write_block,
    input  logic                  i_write_error,
    input  logic                  i_write_defer,
    input  logic                  i_write_done,
    // Read requests to the register bank
    output logic                  o_read,
    input  logic                  i_read_block,
    input  logic [AXI_DATA_W-1:0] i_read_data,
    input  logic                  i_read_error,
    input  logic                  i_read_defer,
    input  logic                  i_read_done
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                  enable_r;
  logic                  write_wait_r;
  logic                  bvalid_r;
  logic [           1:0] bresp_r;
  logic                  read_wait_r;
  logic                  rvalid_r;
  logic [           1:0] rresp_r;
  logic [AXI_DATA_W-1:0] rdata_r;

  // Open the port one cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) enable_r <= 1'b0;
    else enable_r <= 1'b1;
  end

  // Accept address and data together
  assign o_write = enable_r && i_s_axil_awvalid && i_s_axil_wvalid && !bvalid_r && !write_wait_r &&
      !i_write_block;
  assign o_read = enable_r && i_s_axil_arvalid && !rvalid_r && !read_wait_r && !i_read_block;

  assign o_s_axil_awready = o_write;
  assign o_s_axil_wready = o_write;
  assign o_s_axil_arready = o_read;

  // Write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_wait_r <= 1'b0;
      bvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
    end else begin
      if (o_write) begin
        write_wait_r <= i_write_defer;
        bvalid_r <= !i_write_defer;
        bresp_r <= i_write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (write_wait_r && i_write_done) begin
        write_wait_r <= 1'b0;
        bvalid_r <= 1'b1;
      end else if (bvalid_r && i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // Read response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      if (o_read) begin
        read_wait_r <= i_read_defer;
        rvalid_r <= !i_read_defer;
        rresp_r <= i_read_error ? RESP_SLVERR : RESP_OKAY;
        rdata_r <= i_read_error ? '0 : i_read_data;
      end else if (read_wait_r && i_read_done) begin
        read_wait_r <= 1'b0;
        rvalid_r <= 1'b1;
        rdata_r <= i_read_data;
      end else if (rvalid_r && i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_s_axil_bvalid = bvalid_r;
  assign o_s_axil_bresp  = bresp_r;
  assign o_s_axil_rvalid = rvalid_r;
  assign o_s_axil_rresp  = rresp_r;
  assign o_s_axil_rdata  = rdata_r;

  // Handshake rules
  logic write_stall;
  logic read_stall;

  assign write_stall = o_s_axil_bvalid && !i_s_axil_bready;
  assign read_stall  = o_s_axil_rvalid && !i_s_axil_rready;

  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_stall |=> o_s_axil_bvalid);
  a_bresp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_stall |=> $stable(bresp_r));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> o_s_axil_rvalid);
  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> $stable(rdata_r));
  a_rresp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> $stable(rresp_r));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_awready |-> !o_s_axil_bvalid && !write_wait_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_axil_arready |-> !o_s_axil_rvalid && !read_wait_r);
  a_write_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axil_awready == o_s_axil_wready);
  a_response_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_wait_r && bvalid_r) && !(read_wait_r && rvalid_r));
  a_ready_after_reset :
  assert property (@(posedge i_clk) !enable_r |-> !o_s_axil_awready && !o_s_axil_arready);

endmodule
