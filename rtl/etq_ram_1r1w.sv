// One-read one-write RAM

module etq_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 128,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef ETQ_MACROS
  // Register file macro and its tiling
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_ROWS = 2;
  localparam int MACRO_COLUMNS = 2;
  localparam int ROW_W = $clog2(MACRO_ROWS);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit MACRO = (DEPTH == MACRO_ROWS * MACRO_DEPTH) && (WIDTH == MACRO_COLUMNS * MACRO_WIDTH);
`else
  localparam bit MACRO = 1'b0;
`endif

  if (!MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= i_wdata;
    end

    // Read port, old data on a same-address write
    always_ff @(posedge i_clk) begin
      if (i_re) o_rdata <= mem_r[i_raddr];
    end
  end

`ifdef ETQ_MACROS
  if (MACRO) begin : g_macro
    logic [MACRO_ROWS-1:0][WIDTH-1:0] row_rdata;
    logic [     ROW_W-1:0]            read_row_r;

    for (genvar row = 0; row < MACRO_ROWS; row++) begin : g_row
      for (genvar column = 0; column < MACRO_COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_re && (i_raddr[ADDR_W-1-:ROW_W] == ROW_W'(row))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (i_we && (i_waddr[ADDR_W-1-:ROW_W] == ROW_W'(row))),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (i_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // Select the row that was read, held like the macro outputs
    always_ff @(posedge i_clk) begin
      if (i_re) read_row_r <= i_raddr[ADDR_W-1-:ROW_W];
    end

    assign o_rdata = row_rdata[read_row_r];

    // The macro leaves a read of the address being written undefined
    assert property (@(posedge i_clk) !(i_we && i_re && (i_waddr == i_raddr)));
  end else if (DEPTH * WIDTH >= FLOP_LIMIT_BITS) begin : g_unmapped
    $error("etq_ram_1r1w: no macro for %0d x %0d bits, too large for flops", DEPTH, WIDTH);
  end
`endif

endmodule
