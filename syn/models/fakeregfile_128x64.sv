// Register file macro model, 128 x 64

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int DEPTH = 128;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write the bits that the mask sets
  // Enables and mask bits are taken as active high, since the macro's views give no polarity.
  always_ff @(posedge wclk) begin
    if (wen_in) mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
  end

  // Read, holding the output between reads
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_r[raddr_in];
  end

endmodule
