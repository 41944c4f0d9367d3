// Discriminator, one lane

module etq_discriminator
  import etq_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  etq_result_t   i_result,
    input  etq_disc_cfg_t i_cfg,
    output etq_result_t   o_result
);

  localparam int STAGES = RESULT_LATENCY - BOXCAR_LATENCY;

  // Each 24x18 product is split into two 12-bit halves of the input
  localparam int HALF_W = DISC_IN_W / 2;
  localparam int PARTIAL_W = COEF_W + HALF_W + 1;
  localparam int TERM_W = COEF_W + DISC_IN_W;
  localparam logic signed [DISC_IN_W-1:0] IN_MAX = {1'b0, {(DISC_IN_W - 1) {1'b1}}};
  localparam logic signed [DISC_IN_W-1:0] IN_MIN = {1'b1, {(DISC_IN_W - 1) {1'b0}}};
  localparam logic signed [PROJ_W-1:0] PROJ_LIMIT = PROJ_W'(1) <<< (TERM_W - 1);

  if (STAGES != 5) begin : g_budget_check
    $error("discriminator stages do not add up to RESULT_LATENCY - BOXCAR_LATENCY");
  end

  // Fields that ride along unchanged
  typedef struct packed {
    logic [TAG_W-1:0]        word;
    logic [OFFSET_W-1:0]     offset;
    logic [SEQ_W-1:0]        seq;
    logic                    truncated;
    logic                    aborted;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } fields_t;

  typedef struct packed {
    logic signed [THR_W-1:0] thr0;
    logic signed [THR_W-1:0] thr1;
  } thresholds_t;

  logic [STAGES-1:0] valid_r;
  fields_t fields_r[STAGES];
  thresholds_t thresholds_r[STAGES-1];

  // Shift and saturate
  logic [SHIFT_W-1:0] shift;
  logic signed [ACC_W-1:0] shifted_i;
  logic signed [ACC_W-1:0] shifted_q;
  logic signed [DISC_IN_W-1:0] in_i;
  logic signed [DISC_IN_W-1:0] in_q;
  logic signed [DISC_IN_W-1:0] in_i_r;
  logic signed [DISC_IN_W-1:0] in_q_r;
  logic signed [COEF_W-1:0] coef_a_r;
  logic signed [COEF_W-1:0] coef_b_r;

  // Projection
  logic signed [PARTIAL_W-1:0] a_low_r;
  logic signed [PARTIAL_W-1:0] a_high_r;
  logic signed [PARTIAL_W-1:0] b_low_r;
  logic signed [PARTIAL_W-1:0] b_high_r;
  logic signed [TERM_W-1:0] a_product_r;
  logic signed [TERM_W-1:0] b_product_r;
  logic signed [PROJ_W-1:0] projection_r;
  logic state_r;
  logic leak_r;

  // Saturate to the signed input width when the dropped bits are not all sign
  function automatic logic signed [DISC_IN_W-1:0] saturate(input logic signed [ACC_W-1:0] value);
    if ((&value[ACC_W-1:DISC_IN_W-1]) || !(|value[ACC_W-1:DISC_IN_W-1])) begin
      return value[DISC_IN_W-1:0];
    end
    return value[ACC_W-1] ? IN_MIN : IN_MAX;
  endfunction

  always_comb begin
    shift = (i_cfg.shift > SHIFT_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : i_cfg.shift;
    shifted_i = i_result.i >>> shift;
    shifted_q = i_result.q >>> shift;
    in_i = saturate(shifted_i);
    in_q = saturate(shifted_q);
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_result.valid};
    end
  end

  // Capture the live set with the result and carry it along
  always_ff @(posedge i_clk) begin
    fields_r[0].word <= i_result.word;
    fields_r[0].offset <= i_result.offset;
    fields_r[0].seq <= i_result.seq;
    fields_r[0].truncated <= i_result.truncated;
    fields_r[0].aborted <= i_result.aborted;
    fields_r[0].i <= i_result.i;
    fields_r[0].q <= i_result.q;
    for (int stage = 1; stage < STAGES; stage++) begin
      fields_r[stage] <= fields_r[stage-1];
    end

    thresholds_r[0].thr0 <= i_cfg.thr0;
    thresholds_r[0].thr1 <= i_cfg.thr1;
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      thresholds_r[stage] <= thresholds_r[stage-1];
    end

    in_i_r   <= in_i;
    in_q_r   <= in_q;
    coef_a_r <= i_cfg.coef_a;
    coef_b_r <= i_cfg.coef_b;
  end

  // Multiply the halves, low half unsigned
  always_ff @(posedge i_clk) begin
    a_low_r  <= coef_a_r * $signed({1'b0, in_i_r[HALF_W-1:0]});
    a_high_r <= coef_a_r * $signed(in_i_r[DISC_IN_W-1:HALF_W]);
    b_low_r  <= coef_b_r * $signed({1'b0, in_q_r[HALF_W-1:0]});
    b_high_r <= coef_b_r * $signed(in_q_r[DISC_IN_W-1:HALF_W]);
  end

  // Join the halves
  always_ff @(posedge i_clk) begin
    a_product_r <= (TERM_W'(a_high_r) <<< HALF_W) + TERM_W'(a_low_r);
    b_product_r <= (TERM_W'(b_high_r) <<< HALF_W) + TERM_W'(b_low_r);
  end

  // Sum the projection
  always_ff @(posedge i_clk) begin
    projection_r <= PROJ_W'(a_product_r) + PROJ_W'(b_product_r);
  end

  // Compare against both thresholds
  always_ff @(posedge i_clk) begin
    state_r <= THR_W'(projection_r) > thresholds_r[STAGES-2].thr0;
    leak_r  <= THR_W'(projection_r) > thresholds_r[STAGES-2].thr1;
  end

  always_comb begin
    o_result.valid = valid_r[STAGES-1];
    o_result.word = fields_r[STAGES-1].word;
    o_result.offset = fields_r[STAGES-1].offset;
    o_result.seq = fields_r[STAGES-1].seq;
    o_result.truncated = fields_r[STAGES-1].truncated;
    o_result.aborted = fields_r[STAGES-1].aborted;
    o_result.state = state_r;
    o_result.leak = leak_r;
    o_result.i = fields_r[STAGES-1].i;
    o_result.q = fields_r[STAGES-1].q;
  end

  // Results arrive without a decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result.valid |-> !i_result.state && !i_result.leak);

  // Every result leaves STAGES cycles after it entered, and nothing else does
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result.valid |-> ##STAGES o_result.valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result.valid |-> $past(
      i_result.valid, STAGES
  ));

  // The projection of two saturated inputs fits its width
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-2] |-> (projection_r <= PROJ_LIMIT) && (projection_r >= -PROJ_LIMIT));

endmodule
