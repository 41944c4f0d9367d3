// Readout mixer

module etq_mixer
  import etq_pkg::*;
(
    input  logic                                              i_clk,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sample,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_cos,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sin,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_i,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_q
);

  localparam logic [SAMPLE_W-1:0] MOST_NEGATIVE = {1'b1, (SAMPLE_W - 1)'(0)};

  logic signed [PRODUCT_W-1:0] cos_product_r[SAMPLES_PER_WORD];
  logic signed [PRODUCT_W-1:0] sin_product_r[SAMPLES_PER_WORD];
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] in_phase_r;
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] quadrature_r;

  // Products
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      cos_product_r[k] <= PRODUCT_W'($signed(i_sample[k])) * PRODUCT_W'($signed(i_cos[k]));
      sin_product_r[k] <= PRODUCT_W'($signed(i_sample[k])) * PRODUCT_W'($signed(i_sin[k]));
    end
  end

  // Negate the sine product, exact because |x*S| stays below 2^30
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      in_phase_r[k]   <= cos_product_r[k];
      quadrature_r[k] <= -sin_product_r[k];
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
