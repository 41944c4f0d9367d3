// Decoder register FIFO

module etq_dec_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    parameter  int IN_ROWS = 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int COUNT_W = $clog2(IN_ROWS + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic [COUNT_W-1:0]            i_in_count,
    input  logic [IN_ROWS-1:0][WIDTH-1:0] i_in_data,
    output logic                          o_out_valid,
    input  logic                          i_out_ready,
    output logic [  WIDTH-1:0]            o_out_data,
    output logic [LEVEL_W-1:0]            o_level
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  // Step a pointer around the cells
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer,
                                               input logic [COUNT_W-1:0] step);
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
  logic                           pop;

  assign o_out_valid = level_r != '0;
  assign pop = o_out_valid && i_out_ready;

  // Write the rows in order from the tail. The writer offers only rows that fit.
  for (genvar c = 0; c < DEPTH; c++) begin : g_cell
    logic [PTR_W:0] ahead;

    assign ahead = (PTR_W + 1)'(c) >= (PTR_W + 1)'(tail_r) ?
        (PTR_W + 1)'(c) - (PTR_W + 1)'(tail_r) : (PTR_W + 1)'(c + DEPTH) - (PTR_W + 1)'(tail_r);

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < IN_ROWS; i++) begin
        if (ahead == (PTR_W + 1)'(i) && i_in_count > COUNT_W'(i)) cell_r[c] <= i_in_data[i];
      end
    end
  end

  // Advance the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      head_r  <= advance(head_r, COUNT_W'(pop));
      tail_r  <= advance(tail_r, i_in_count);
      level_r <= level_r + LEVEL_W'(i_in_count) - LEVEL_W'(pop);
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

  a_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_in_count) <= DEPTH - int'(level_r));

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
