// Decoder output staging

module etq_dec_out
  import etq_dec_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_rec_valid,
    input  logic [OUT_W-1:0] i_rec_data,
    output logic             o_drop,
    output logic [OUT_W-1:0] o_rec_tdata,
    output logic             o_rec_tvalid,
    output logic             o_rec_tlast,
    input  logic             i_rec_tready
);

  localparam int PTR_W = $clog2(OUT_DEPTH);
  localparam int LEVEL_W = $clog2(OUT_DEPTH + 1);

  logic [OUT_DEPTH-1:0][OUT_W-1:0] slot_r;
  logic [    PTR_W-1:0]            write_ptr_r;
  logic [    PTR_W-1:0]            read_ptr_r;
  logic [  LEVEL_W-1:0]            level_r;
  logic [  LEVEL_W-1:0]            level_nxt;
  logic                            pop;
  logic                            push;
  logic                            full;

  // Take a record unless every slot stays held through this cycle
  assign pop    = o_rec_tvalid && i_rec_tready;
  assign full   = level_r == LEVEL_W'(OUT_DEPTH);
  assign push   = i_rec_valid && (!full || pop);
  assign o_drop = i_rec_valid && !push;

  always_comb begin
    level_nxt = level_r;
    if (push && !pop) level_nxt = level_r + LEVEL_W'(1);
    else if (pop && !push) level_nxt = level_r - LEVEL_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      level_r     <= '0;
    end else begin
      level_r <= level_nxt;
      if (push) write_ptr_r <= write_ptr_r + PTR_W'(1);
      if (pop) read_ptr_r <= read_ptr_r + PTR_W'(1);
    end
  end

  // Store the record data, which needs no reset
  always_ff @(posedge i_clk) begin
    if (push) slot_r[write_ptr_r] <= i_rec_data;
  end

  // Offer the oldest record
  assign o_rec_tvalid = level_r != '0;
  assign o_rec_tdata  = slot_r[read_ptr_r];
  assign o_rec_tlast  = 1'b1;

  // Stream rules, with the reset sampled in the antecedent so that a short reset ends the offer
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rec_tvalid && !i_rec_tready |=> o_rec_tvalid);
  a_tdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rec_tvalid && !i_rec_tready |=> $stable(
      o_rec_tdata
  ));

  // Staging bounds
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(OUT_DEPTH));
  a_level_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(level_r) == write_ptr_r - read_ptr_r);
  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> full && !pop);

endmodule
