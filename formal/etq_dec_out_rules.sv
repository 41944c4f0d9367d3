// Decoder record stream rules

module etq_dec_out_rules
  import etq_dec_pkg::*;
#(
    // Low record bits compared against the reference queue
    parameter int CHECK_W = OUT_W
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_rec_valid,
    input logic [OUT_W-1:0] i_rec_data,
    input logic             i_drop,
    input logic [OUT_W-1:0] i_tdata,
    input logic             i_tvalid,
    input logic             i_tlast,
    input logic             i_tready
);

  localparam int PTR_W = $clog2(OUT_DEPTH);
  localparam int LEVEL_W = $clog2(OUT_DEPTH + 1);

  logic [OUT_DEPTH-1:0][CHECK_W-1:0] queue_r;
  logic [    PTR_W-1:0]              head_r;
  logic [    PTR_W-1:0]              tail_r;
  logic [  LEVEL_W-1:0]              held_r;
  logic                              stall_r;
  logic [  CHECK_W-1:0]              tdata_r;
  logic                              kept;
  logic                              taken;

  assign kept  = i_rec_valid && !i_drop;
  assign taken = i_tvalid && i_tready;

  // Keep the accepted records in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      held_r <= '0;
    end else begin
      if (kept) tail_r <= tail_r + 1'b1;
      if (taken) head_r <= head_r + 1'b1;
      held_r <= held_r + LEVEL_W'(kept) - LEVEL_W'(taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (kept) queue_r[tail_r] <= i_rec_data[CHECK_W-1:0];
  end

  // Remember a stalled offer
  always_ff @(posedge i_clk) begin
    stall_r <= i_rst_n && i_tvalid && !i_tready;
    tdata_r <= i_tdata[CHECK_W-1:0];
  end

  // Valid and data held until accepted
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stall_r || i_tvalid);
  a_tdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stall_r || i_tdata[CHECK_W-1:0] == tdata_r);
  a_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tvalid || i_tlast);

  // Every record leaves once, in order, or is dropped only when the staging is full
  a_offer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid == (held_r != '0));
  a_offer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_tvalid || i_tdata[CHECK_W-1:0] == queue_r[head_r]);
  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_drop || (i_rec_valid && held_r == LEVEL_W'(OUT_DEPTH) && !taken));
  a_no_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rec_valid || i_drop || held_r != LEVEL_W'(OUT_DEPTH) || taken);

`ifdef FORMAL
  // Reach a drop and a record taken after a stall
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop);
  c_taken_after_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && stall_r);
`endif

endmodule
