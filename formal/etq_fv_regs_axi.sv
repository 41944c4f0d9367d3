// Register port proof harness

module etq_fv_regs_axi
  import etq_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_s_axil_awaddr,
    input logic                  i_s_axil_awvalid,
    input logic [AXI_DATA_W-1:0] i_s_axil_wdata,
    input logic                  i_s_axil_wvalid,
    input logic                  i_s_axil_bready,
    input logic                  i_s_axil_arvalid,
    input logic                  i_s_axil_rready,
    // Free register bank answers
    input logic                  i_write_error,
    input logic                  i_write_defer,
    input logic                  i_write_done,
    input logic                  i_write_refused,
    input logic [AXI_DATA_W-1:0] i_read_data,
    input logic                  i_read_error,
    input logic                  i_read_defer,
    input logic                  i_read_done,
    input logic                  i_read_refused
);

  logic                  awready;
  logic                  wready;
  logic [AXI_RESP_W-1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic                  rvalid;
  logic                  write;
  logic [AXI_ADDR_W-1:0] write_addr;
  logic [AXI_DATA_W-1:0] write_data;
  logic                  read;
  logic                  read_select;

  // Start in reset
  logic                  started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_regs_axi u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (wready),
      .o_s_axil_bresp  (bresp),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(arready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_write         (write),
      .o_write_addr    (write_addr),
      .o_write_data    (write_data),
      .i_write_error   (i_write_error),
      .i_write_defer   (i_write_defer),
      .i_write_done    (i_write_done),
      .i_write_refused (i_write_refused),
      .o_read          (read),
      .o_read_select   (read_select),
      .i_read_data     (i_read_data),
      .i_read_error    (i_read_error),
      .i_read_defer    (i_read_defer),
      .i_read_done     (i_read_done),
      .i_read_refused  (i_read_refused)
  );

  etq_axil_rules u_rules (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awaddr (i_s_axil_awaddr),
      .i_awvalid(i_s_axil_awvalid),
      .i_awready(awready),
      .i_wdata  (i_s_axil_wdata),
      .i_wvalid (i_s_axil_wvalid),
      .i_wready (wready),
      .i_bresp  (bresp),
      .i_bvalid (bvalid),
      .i_bready (i_s_axil_bready),
      .i_arvalid(i_s_axil_arvalid),
      .i_arready(arready),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rvalid (rvalid),
      .i_rready (i_s_axil_rready),
      .i_write  (write),
      .i_read   (read)
  );

  // Address and data reach the bank as they were accepted
  logic [AXI_ADDR_W-1:0] addr_seen_r;
  logic [AXI_DATA_W-1:0] data_seen_r;

  always_ff @(posedge i_clk) begin
    if (awready && i_s_axil_awvalid) addr_seen_r <= i_s_axil_awaddr;
    if (wready && i_s_axil_wvalid) data_seen_r <= i_s_axil_wdata;
  end

  a_write_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write || write_addr == ((awready && i_s_axil_awvalid) ? i_s_axil_awaddr : addr_seen_r));
  a_write_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write || write_data == ((wready && i_s_axil_wvalid) ? i_s_axil_wdata : data_seen_r));

  // Responses carry the bank's error or refusal
  logic write_owed_r;
  logic read_owed_r;
  logic write_answer_r;
  logic read_answer_r;
  logic write_bad_r;
  logic read_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_owed_r   <= 1'b0;
      read_owed_r    <= 1'b0;
      write_answer_r <= 1'b0;
      read_answer_r  <= 1'b0;
      write_bad_r    <= 1'b0;
      read_bad_r     <= 1'b0;
    end else begin
      write_answer_r <= (write && !i_write_defer) || (write_owed_r && i_write_done);
      write_bad_r    <= write ? i_write_error : i_write_refused;
      if (write) write_owed_r <= i_write_defer;
      else if (i_write_done) write_owed_r <= 1'b0;
      read_answer_r <= (read_select && !i_read_defer) || (read_owed_r && i_read_done);
      read_bad_r    <= read_select ? i_read_error : i_read_refused;
      if (read_select) read_owed_r <= i_read_defer;
      else if (i_read_done) read_owed_r <= 1'b0;
    end
  end

  a_write_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !write_answer_r || (bvalid && bresp == (write_bad_r ? 2'b10 : 2'b00)));
  a_read_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !read_answer_r || (rvalid && rresp == (read_bad_r ? 2'b10 : 2'b00)));

endmodule
