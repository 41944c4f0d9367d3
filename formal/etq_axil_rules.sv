// AXI4-Lite subordinate rules

module etq_axil_rules
  import etq_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [AXI_RESP_W-1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [AXI_RESP_W-1:0] i_rresp,
    input logic                  i_rvalid,
    input logic                  i_rready,
    // Register bank acts
    input logic                  i_write,
    input logic                  i_read
);

  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_fire;

  // Previous cycle. The reset flag starts low, so the first cycle of a proof, before
  // any reset, is not checked.
  // verilator lint_off PROCASSINIT
  logic                  reset_r = 1'b0;
  // verilator lint_on PROCASSINIT
  logic                  aw_stall_r;
  logic                  w_stall_r;
  logic                  ar_stall_r;
  logic                  b_stall_r;
  logic                  r_stall_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_RESP_W-1:0] bresp_r;
  logic [AXI_RESP_W-1:0] rresp_r;
  logic [AXI_DATA_W-1:0] rdata_r;

  // Requests not yet answered
  logic                  aw_open_r;
  logic                  w_open_r;
  logic                  acted_r;
  logic                  ar_open_r;
  logic                  write_r;

  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign b_fire  = i_bvalid && i_bready;
  assign ar_fire = i_arvalid && i_arready;
  assign r_fire  = i_rvalid && i_rready;

  // Remember the previous cycle
  always_ff @(posedge i_clk) begin
    reset_r    <= !i_rst_n;
    aw_stall_r <= i_rst_n && i_awvalid && !i_awready;
    w_stall_r  <= i_rst_n && i_wvalid && !i_wready;
    ar_stall_r <= i_rst_n && i_arvalid && !i_arready;
    b_stall_r  <= i_rst_n && i_bvalid && !i_bready;
    r_stall_r  <= i_rst_n && i_rvalid && !i_rready;
    awaddr_r   <= i_awaddr;
    wdata_r    <= i_wdata;
    bresp_r    <= i_bresp;
    rresp_r    <= i_rresp;
    rdata_r    <= i_rdata;
    write_r    <= i_write && i_rst_n;
  end

  // Track each request until its response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= 1'b0;
      w_open_r  <= 1'b0;
      acted_r   <= 1'b0;
      ar_open_r <= 1'b0;
    end else begin
      if (b_fire) begin
        aw_open_r <= 1'b0;
        w_open_r  <= 1'b0;
        acted_r   <= 1'b0;
      end else begin
        if (aw_fire) aw_open_r <= 1'b1;
        if (w_fire) w_open_r <= 1'b1;
        if (i_write) acted_r <= 1'b1;
      end
      if (r_fire) ar_open_r <= 1'b0;
      else if (ar_fire) ar_open_r <= 1'b1;
    end
  end

  // Manager rules, assumed by the proofs and checked on the testbench in simulation
`ifdef FORMAL
  m_awvalid_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !aw_stall_r || (i_awvalid && i_awaddr == awaddr_r));
  m_wvalid_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !w_stall_r || (i_wvalid && i_wdata == wdata_r));
  m_arvalid_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !ar_stall_r || i_arvalid);
`else
  m_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !aw_stall_r || (i_awvalid && i_awaddr == awaddr_r));
  m_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !w_stall_r || (i_wvalid && i_wdata == wdata_r));
  m_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_stall_r || i_arvalid);
`endif

  // Nothing offered or taken in reset and in the first cycle after it
  a_quiet_after_reset :
  assert property (@(posedge i_clk)
      !reset_r || !(i_awready || i_wready || i_arready || i_bvalid || i_rvalid));

  // Responses held until taken, stable while held
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !b_stall_r || (i_bvalid && i_bresp == bresp_r));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !r_stall_r || (i_rvalid && i_rresp == rresp_r && i_rdata == rdata_r));

  // One write and one read at a time
  a_one_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(aw_fire && aw_open_r));
  a_one_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(w_fire && w_open_r));
  a_one_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_fire && ar_open_r));

  // One act and one response per request
  a_write_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_write || ((aw_open_r || aw_fire) && (w_open_r || w_fire) && !acted_r));
  a_bvalid_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bvalid || acted_r);
  a_read_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read == ar_fire);
  a_rvalid_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rvalid || ar_open_r);

  // Writes at least two cycles apart
  a_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && write_r));

`ifndef FORMAL
  // Same rules in implication form for the simulator
  s_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bvalid && !i_bready |=> i_bvalid && $stable(
      i_bresp
  ));
  s_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && !i_rready |=> i_rvalid && $stable(
      i_rresp
  ) && $stable(
      i_rdata
  ));
  s_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |=> !i_write);
  s_bvalid_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_bvalid) |-> acted_r);
`endif

endmodule
