// One-read one-write RAM

module etq_ram_1r1w #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 128,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write port
  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata;
  end

  // Read port, old data on a same-address write
  always_ff @(posedge i_clk) begin
    if (i_re) o_rdata <= mem_r[i_raddr];
  end

endmodule
