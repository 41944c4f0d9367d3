// Decoder record stream proof harness

module etq_fv_dec_out
  import etq_dec_pkg::*;
#(
    parameter int CHECK_W = 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_rec_valid,
    input logic [CHECK_W-1:0] i_rec_data,
    input logic               i_tready
);

  logic             drop;
  logic [OUT_W-1:0] tdata;
  logic             tvalid;
  logic             tlast;
  logic             started_r = 1'b0;
  logic [OUT_W-1:0] rec_data;

  // Keep the record narrow, because every bit takes the same path through the staging
  assign rec_data = OUT_W'(rec_data);

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_dec_out u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (i_rec_valid),
      .i_rec_data  (rec_data),
      .o_drop      (drop),
      .o_rec_tdata (tdata),
      .o_rec_tvalid(tvalid),
      .o_rec_tlast (tlast),
      .i_rec_tready(i_tready)
  );

  etq_dec_out_rules #(
      .CHECK_W(CHECK_W)
  ) u_rules (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec_valid(i_rec_valid),
      .i_rec_data (rec_data),
      .i_drop     (drop),
      .i_tdata    (tdata),
      .i_tvalid   (tvalid),
      .i_tlast    (tlast),
      .i_tready   (i_tready)
  );

endmodule
