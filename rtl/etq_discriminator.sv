// Discriminator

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

  // Each 24x18 product is built from the products of the coefficient's two halves and the
  // input's three slices, the top ones signed. The weighted products of both inputs are
  // summed in a low and a high part.
  localparam int COEF_HALF_W = COEF_W / 2;
  localparam int IN_SLICES = 3;
  localparam int IN_SLICE_W = DISC_IN_W / IN_SLICES;
  localparam int PARTIAL_W = COEF_HALF_W + IN_SLICE_W + 2;
  localparam int PARTS = 2 * IN_SLICES;
  localparam int TERMS = 2 * PARTS;
  localparam int LOW_W = PROJ_W / 2;
  localparam int LOW_SUM_W = LOW_W + $clog2(TERMS);
  localparam int HIGH_W = PROJ_W - LOW_W;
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

  // Settings a cycle ahead
  logic [SHIFT_W-1:0] shift;
  (* keep *) etq_disc_cfg_t cfg_r;
  (* keep *) logic [SHIFT_W-1:0] shift_q_r;
  logic [ACC_W-1:DISC_IN_W-1] watched_r;

  // Shift and saturate
  logic signed [DISC_IN_W-1:0] in_i;
  logic signed [DISC_IN_W-1:0] in_q;
  logic signed [DISC_IN_W-1:0] in_i_r;
  logic signed [DISC_IN_W-1:0] in_q_r;
  (* keep *) logic signed [COEF_W-1:0] coef_a_r[IN_SLICES];
  (* keep *) logic signed [COEF_W-1:0] coef_b_r[IN_SLICES];

  // Projection
  logic signed [PARTIAL_W-1:0] partial_r[TERMS];
  logic signed [PROJ_W-1:0] term[TERMS];
  logic [LOW_SUM_W-1:0] low_sum;
  logic signed [HIGH_W-1:0] high_sum;
  logic [LOW_SUM_W-1:0] low_sum_r;
  logic signed [HIGH_W-1:0] high_sum_r;
  logic signed [PROJ_W-1:0] projection_r;
  logic state_r;
  logic leak_r;

  // Shift right and saturate to the signed input width. The shifted value fits when the bits
  // from DISC_IN_W - 1 + shift up are all sign. Those bits are picked by a mask that depends on
  // the shift alone, so the check runs beside the shifter rather than after it, because
  // checking the shifted bits missed the clock.
  function automatic logic signed [DISC_IN_W-1:0] shift_saturate(
      input logic signed [ACC_W-1:0] value, input logic [SHIFT_W-1:0] amount,
      input logic [ACC_W-1:DISC_IN_W-1] watched);
    logic signed [DISC_IN_W-1:0] shifted;
    logic [ACC_W-1:DISC_IN_W-1] agree;
    shifted = DISC_IN_W'(value >>> amount);
    for (int b = DISC_IN_W - 1; b < ACC_W; b++) begin
      agree[b] = value[b] == value[ACC_W-1];
    end
    if (&(agree | ~watched)) return shifted;
    return value[ACC_W-1] ? IN_MIN : IN_MAX;
  endfunction

  // Half h of a coefficient or slice j of an input, widened by one bit, with the top one signed
  function automatic logic signed [COEF_HALF_W:0] coef_half(input logic [COEF_W-1:0] value,
                                                            input int h);
    if (h == 1) return {value[COEF_W-1], value[COEF_W-1-:COEF_HALF_W]};
    return {1'b0, value[COEF_HALF_W-1:0]};
  endfunction

  function automatic logic signed [IN_SLICE_W:0] in_slice(input logic [DISC_IN_W-1:0] value,
                                                          input int j);
    if (j == IN_SLICES - 1) return {value[DISC_IN_W-1], value[DISC_IN_W-1-:IN_SLICE_W]};
    return {1'b0, value[IN_SLICE_W*j+:IN_SLICE_W]};
  endfunction

  // Weight of product p, with slice p / 2 of the input and half p % 2 of the coefficient
  function automatic int part_shift(input int p);
    return IN_SLICE_W * (p / 2) + COEF_HALF_W * (p % 2);
  endfunction

  // Register the settings a cycle ahead of the result that uses them, with the shift limited
  // and its mask decoded, so that the shifters' selects start at registers. The high fan-out
  // of each select bit missed the clock behind the limit compare. The Q shifter has its own
  // copy of the shift, kept apart from the I shifter's.
  always_comb begin
    shift = (i_cfg.shift > SHIFT_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : i_cfg.shift;
  end

  always_ff @(posedge i_clk) begin
    cfg_r       <= i_cfg;
    cfg_r.shift <= shift;
    shift_q_r   <= shift;
    for (int b = DISC_IN_W - 1; b < ACC_W; b++) begin
      watched_r[b] <= b >= DISC_IN_W - 1 + int'(shift);
    end
  end

  always_comb begin
    in_i = shift_saturate(i_result.i, cfg_r.shift, watched_r);
    in_q = shift_saturate(i_result.q, shift_q_r, watched_r);
  end

  // Shift the valid bits along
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

    thresholds_r[0].thr0 <= cfg_r.thr0;
    thresholds_r[0].thr1 <= cfg_r.thr1;
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      thresholds_r[stage] <= thresholds_r[stage-1];
    end

    in_i_r <= in_i;
    in_q_r <= in_q;
  end

  // Register the coefficients once for each input slice. The keep attribute stops synthesis
  // from joining the copies, which would put every product of a coefficient on one register.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < IN_SLICES; j++) begin
      coef_a_r[j] <= cfg_r.coef_a;
      coef_b_r[j] <= cfg_r.coef_b;
    end
  end

  // Multiply the coefficient halves by the input slices
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTS; p++) begin
      partial_r[p] <= coef_half(coef_a_r[p/2], p % 2) * in_slice(in_i_r, p / 2);
      partial_r[PARTS+p] <= coef_half(coef_b_r[p/2], p % 2) * in_slice(in_q_r, p / 2);
    end
  end

  // Weight the products, then sum their low and high bits apart
  always_comb begin
    low_sum  = '0;
    high_sum = '0;
    for (int t = 0; t < TERMS; t++) begin
      term[t]  = PROJ_W'(partial_r[t]) <<< part_shift(t % PARTS);
      low_sum  = low_sum + LOW_SUM_W'(term[t][LOW_W-1:0]);
      high_sum = high_sum + HIGH_W'(term[t] >>> LOW_W);
    end
  end

  always_ff @(posedge i_clk) begin
    low_sum_r  <= low_sum;
    high_sum_r <= high_sum;
  end

  // Join the parts into the projection
  always_ff @(posedge i_clk) begin
    projection_r <= (PROJ_W'(high_sum_r) <<< LOW_W) + PROJ_W'(low_sum_r);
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
