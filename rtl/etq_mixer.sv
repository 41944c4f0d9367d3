// Readout mixer

module etq_mixer
  import etq_pkg::*;
(
    input  logic                                              i_clk,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sample_cos,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sample_sin,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_cos,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sin,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_i,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_q
);

  // Each product is built from the four products of its operands' bytes
  localparam int BYTE_W = SAMPLE_W / 2;
  localparam int PART_W = 2 * BYTE_W + 1;
  localparam int PARTS = 4;
  localparam logic [SAMPLE_W-1:0] MOST_NEGATIVE = {1'b1, (SAMPLE_W - 1)'(0)};

  typedef logic signed [PART_W-1:0] part_t;

  part_t cos_part_r[SAMPLES_PER_WORD][PARTS];
  part_t sin_part_r[SAMPLES_PER_WORD][PARTS];
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] in_phase_r;
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] quadrature_r;

  // Byte b of a sample, widened by one bit, with the high byte signed
  function automatic logic signed [BYTE_W:0] sample_byte(input logic [SAMPLE_W-1:0] value,
                                                         input int b);
    if (b == 1) return {value[SAMPLE_W-1], value[SAMPLE_W-1-:BYTE_W]};
    return {1'b0, value[BYTE_W-1:0]};
  endfunction

  // Byte product p of x*s, with byte p / 2 of x and byte p % 2 of s
  function automatic part_t byte_product(input logic [SAMPLE_W-1:0] x, input logic [SAMPLE_W-1:0] s,
                                         input int p);
    return sample_byte(x, p / 2) * sample_byte(s, p % 2);
  endfunction

  // Byte product p of -x*s. Take -x*s as ~x*s + s, and add each byte of s to its product
  // with the low byte of ~x, so that no stage needs a negation.
  function automatic part_t negated_byte_product(input logic [SAMPLE_W-1:0] x,
                                                 input logic [SAMPLE_W-1:0] s, input int p);
    if (p / 2 == 1) return byte_product(~x, s, p);
    return byte_product(~x, s, p) + part_t'(sample_byte(s, p % 2));
  endfunction

  // Add the byte products at their weights
  function automatic logic [PRODUCT_W-1:0] join_parts(input part_t parts[PARTS]);
    logic [PRODUCT_W-1:0] sum;
    sum = '0;
    for (int p = 0; p < PARTS; p++) begin
      sum = sum + (PRODUCT_W'(parts[p]) <<< (BYTE_W * (p / 2 + p % 2)));
    end
    return sum;
  endfunction

  // Multiply the bytes, for the sine product with the negation folded in. The two products
  // take their samples from separate registers, which halves the load on each sample bit.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        cos_part_r[k][p] <= byte_product(i_sample_cos[k], i_cos[k], p);
        sin_part_r[k][p] <= negated_byte_product(i_sample_sin[k], i_sin[k], p);
      end
    end
  end

  // Add the byte products. The negated sine product is exact because |x*S| stays below 2^30.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      in_phase_r[k]   <= join_parts(cos_part_r[k]);
      quadrature_r[k] <= join_parts(sin_part_r[k]);
    end
  end

  assign o_i = in_phase_r;
  assign o_q = quadrature_r;

  // Oscillator samples stay within the amplitude
  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_bound
    assert property (@(posedge i_clk) !$isunknown(i_cos[k]) |-> i_cos[k] != MOST_NEGATIVE);
    assert property (@(posedge i_clk) !$isunknown(i_sin[k]) |-> i_sin[k] != MOST_NEGATIVE);
  end

endmodule
