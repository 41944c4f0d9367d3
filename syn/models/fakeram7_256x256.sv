// One-port RAM macro model, 256 x 256

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 256;

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write or read, holding the output while idle
  // The macro defines no read data for a write cycle, so the model gives none.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
