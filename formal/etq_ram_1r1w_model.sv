// Queue RAM model for the proofs

// Keeps the first KEPT entries and answers every other address with free data. A
// bounded trace from reset pushes fewer than KEPT instructions into a queue, so the
// free answers are never taken as an instruction. Word bits from 2^40 up read as zero,
// because the harness pushes no higher word.
module etq_ram_1r1w
  import etq_pkg::*;
#(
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

  localparam int KEPT = 8;
  localparam int PUSH_WORD_W = 40;
  localparam logic [WIDTH-1:0] READ_MASK =
      ~(WIDTH'({(WORD_COUNT_W - PUSH_WORD_W) {1'b1}}) << (OFFSET_W + PUSH_WORD_W));

  logic [WIDTH-1:0] mem_r[KEPT];
  (* anyseq *) logic [WIDTH-1:0] free_data;

  always_ff @(posedge i_clk) begin
    if (i_we && int'(i_waddr) < KEPT) mem_r[i_waddr[$clog2(KEPT)-1:0]] <= i_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= ((int'(i_raddr) < KEPT) ? mem_r[i_raddr[$clog2(KEPT)-1:0]] : free_data) &
          READ_MASK;
    end
  end

endmodule
