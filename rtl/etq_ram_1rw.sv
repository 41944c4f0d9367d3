// One-port RAM

module etq_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef ETQ_MACROS
  // One-port macro
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 256;
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit MACRO = (DEPTH == MACRO_DEPTH) && (WIDTH == MACRO_WIDTH);
`else
  localparam bit MACRO = 1'b0;
`endif

  if (!MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    // Access port, reads give no data on a write cycle
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else o_rdata <= mem_r[i_addr];
      end
    end
  end

`ifdef ETQ_MACROS
  if (MACRO) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk   (i_clk),
        .ce_in (i_en),
        .we_in (i_we),
        .addr_in(i_addr),
        .wd_in (i_wdata),
        .rd_out(o_rdata)
    );
  end else if (DEPTH * WIDTH >= FLOP_LIMIT_BITS) begin : g_unmapped
    $error("etq_ram_1rw: no macro for %0d x %0d bits, too large for flops", DEPTH, WIDTH);
  end
`endif

endmodule
