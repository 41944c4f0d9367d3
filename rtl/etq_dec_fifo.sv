// Decoder register FIFO

module etq_dec_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_in_valid,
    output logic               o_in_ready,
    input  logic [  WIDTH-1:0] i_in_data,
    output logic               o_out_valid,
    input  logic               i_out_ready,
    output logic [  WIDTH-1:0] o_out_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  // Step a pointer around the cells
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer, input logic step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(pointer) + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) sum = sum - (PTR_W + 1)'(DEPTH);
    return sum[PTR_W-1:0];
  endfunction

  logic [   DEPTH-1:0][WIDTH-1:0] cell_r;
  logic [   PTR_W-1:0]            head_r;
  logic [   PTR_W-1:0]            tail_r;
  logic [ LEVEL_W-1:0]            level_r;
  logic [2**PTR_W-1:0][WIDTH-1:0] cell_all;
  logic                           push;
  logic                           pop;

  assign o_in_ready = level_r != LEVEL_W'(DEPTH);
  assign o_out_valid = level_r != '0;
  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;

  // Write the cell at the tail
  for (genvar c = 0; c < DEPTH; c++) begin : g_cell
    always_ff @(posedge i_clk) begin
      if (push && tail_r == PTR_W'(c)) cell_r[c] <= i_in_data;
    end
  end

  // Advance the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      head_r  <= advance(head_r, pop);
      tail_r  <= advance(tail_r, push);
      level_r <= level_r + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Read through a power-of-two table so that no index passes its end
  always_comb begin
    cell_all = '0;
    cell_all[DEPTH-1:0] = cell_r;
  end

  assign o_out_data = cell_all[head_r];
  assign o_level = level_r;

  // Occupancy
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level_r) <= DEPTH);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(head_r) < DEPTH && int'(tail_r) < DEPTH &&
      (int'(head_r) + int'(level_r) - int'(tail_r)) inside {0, DEPTH});

  // Output handshake
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_out_valid && !i_out_ready && !i_clear |=> o_out_valid && $stable(
      o_out_data
  ));

endmodule
