// Register AXI4-Lite front end

module etq_regs_axi
  import etq_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // AXI4-Lite handshakes
    input  logic [AXI_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                  i_s_axil_awvalid,
    output logic                  o_s_axil_awready,
    input  logic [AXI_DATA_W-1:0] i_s_axil_wdata,
    input  logic                  i_s_axil_wvalid,
    output logic                  o_s_axil_wready,
    output logic [AXI_RESP_W-1:0] o_s_axil_bresp,
    output logic                  o_s_axil_bvalid,
    input  logic                  i_s_axil_bready,
    input  logic                  i_s_axil_arvalid,
    output logic                  o_s_axil_arready,
    output logic [AXI_DATA_W-1:0] o_s_axil_rdata,
    output logic [AXI_RESP_W-1:0] o_s_axil_rresp,
    output logic                  o_s_axil_rvalid,
    input  logic                  i_s_axil_rready,
    // Write requests to the register bank
    output logic                  o_write,
    output logic [AXI_ADDR_W-1:0] o_write_addr,
    output logic [AXI_DATA_W-1:0] o_write_data,
    input  logic                  i_write_error,
    input  logic                  i_write_defer,
    input  logic                  i_write_done,
    input  logic                  i_write_refused,
    // Read requests to the register bank
    output logic                  o_read,
    output logic                  o_read_select,
    input  logic [AXI_DATA_W-1:0] i_read_data,
    input  logic                  i_read_error,
    input  logic                  i_read_defer,
    input  logic                  i_read_done,
    input  logic                  i_read_refused
);

  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  // Write channel state
  logic                  awready_r;
  logic                  awready_nxt;
  logic                  wready_r;
  logic                  wready_nxt;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  aw_held_r;
  logic                  aw_held_nxt;
  logic                  w_held_r;
  logic                  w_held_nxt;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic                  write_wait_r;
  logic                  write_wait_nxt;
  logic                  bvalid_r;
  logic                  bvalid_nxt;
  logic [AXI_RESP_W-1:0] bresp_r;

  // Read channel state
  logic                  arready_r;
  logic                  arready_nxt;
  logic                  read_select_r;
  logic                  read_wait_r;
  logic                  read_wait_nxt;
  logic                  rvalid_r;
  logic                  rvalid_nxt;
  logic [AXI_RESP_W-1:0] rresp_r;
  logic [AXI_DATA_W-1:0] rdata_r;

  // Take address and data as they come
  assign aw_fire = i_s_axil_awvalid && awready_r;
  assign w_fire  = i_s_axil_wvalid && wready_r;

  always_ff @(posedge i_clk) begin
    if (aw_fire) awaddr_r <= i_s_axil_awaddr;
    if (w_fire) wdata_r <= i_s_axil_wdata;
  end

  assign o_write_addr = aw_held_r ? awaddr_r : i_s_axil_awaddr;
  assign o_write_data = w_held_r ? wdata_r : i_s_axil_wdata;

  // Issue the write once both halves are in
  assign o_write = (aw_held_r || aw_fire) && (w_held_r || w_fire);

  always_comb begin
    aw_held_nxt = (aw_held_r || aw_fire) && !o_write;
    w_held_nxt = (w_held_r || w_fire) && !o_write;
    write_wait_nxt = write_wait_r;
    bvalid_nxt = bvalid_r;
    if (o_write) begin
      write_wait_nxt = i_write_defer;
      bvalid_nxt = !i_write_defer;
    end else if (write_wait_r && i_write_done) begin
      write_wait_nxt = 1'b0;
      bvalid_nxt = 1'b1;
    end else if (bvalid_r && i_s_axil_bready) begin
      bvalid_nxt = 1'b0;
    end
    awready_nxt = !aw_held_nxt && !write_wait_nxt && !bvalid_nxt;
    wready_nxt  = !w_held_nxt && !write_wait_nxt && !bvalid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      write_wait_r <= 1'b0;
      bvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
    end else begin
      awready_r <= awready_nxt;
      wready_r <= wready_nxt;
      aw_held_r <= aw_held_nxt;
      w_held_r <= w_held_nxt;
      write_wait_r <= write_wait_nxt;
      bvalid_r <= bvalid_nxt;
      if (o_write) bresp_r <= i_write_error ? RESP_SLVERR : RESP_OKAY;
      else if (write_wait_r && i_write_done) bresp_r <= i_write_refused ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Register the read address, then select its data
  assign o_read = i_s_axil_arvalid && arready_r;

  always_comb begin
    read_wait_nxt = read_wait_r;
    rvalid_nxt = rvalid_r;
    if (read_select_r) begin
      read_wait_nxt = i_read_defer;
      rvalid_nxt = !i_read_defer;
    end else if (read_wait_r && i_read_done) begin
      read_wait_nxt = 1'b0;
      rvalid_nxt = 1'b1;
    end else if (rvalid_r && i_s_axil_rready) begin
      rvalid_nxt = 1'b0;
    end
    arready_nxt = !o_read && !read_wait_nxt && !rvalid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_r <= 1'b0;
      read_select_r <= 1'b0;
      read_wait_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      arready_r <= arready_nxt;
      read_select_r <= o_read;
      read_wait_r <= read_wait_nxt;
      rvalid_r <= rvalid_nxt;
      if (read_select_r) begin
        rresp_r <= i_read_error ? RESP_SLVERR : RESP_OKAY;
        rdata_r <= i_read_error ? '0 : i_read_data;
      end else if (read_wait_r && i_read_done) begin
        rresp_r <= i_read_refused ? RESP_SLVERR : RESP_OKAY;
        rdata_r <= i_read_refused ? '0 : i_read_data;
      end
    end
  end

  assign o_read_select = read_select_r;

  assign o_s_axil_awready = awready_r;
  assign o_s_axil_wready = wready_r;
  assign o_s_axil_bvalid = bvalid_r;
  assign o_s_axil_bresp = bresp_r;
  assign o_s_axil_arready = arready_r;
  assign o_s_axil_rvalid = rvalid_r;
  assign o_s_axil_rresp = rresp_r;
  assign o_s_axil_rdata = rdata_r;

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
      (awready_r || wready_r) |-> !bvalid_r && !write_wait_r);
  a_write_half_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(aw_held_r && awready_r) && !(w_held_r && wready_r));
  a_write_pause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |=> !awready_r && !wready_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arready_r |-> !read_select_r && !rvalid_r && !read_wait_r);
  a_response_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_wait_r && bvalid_r) && !(read_wait_r && rvalid_r));

endmodule
