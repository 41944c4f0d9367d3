// Readout mixer

module etq_mixer
  import etq_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_take,
    input  logic        [     CONV_WORD_W-1:0]                i_adc_word,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_cos,
    input  logic signed [SAMPLES_PER_WORD-1:0][ SAMPLE_W-1:0] i_sin,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_i,
    output logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] o_q
);

  // Each sample is recoded into radix-4 digits from -2 to 2 as it is registered. The product
  // stage then only selects and adds multiples of the carrier, and leaves its rows as a sum
  // and a carry, which the next stage adds.
  localparam int DIGITS = SAMPLE_W / 2;
  localparam int ROWS = DIGITS + 1;
  localparam int HALF_W = PRODUCT_W / 2;
  localparam logic [SAMPLE_W-1:0] MOST_NEGATIVE = {1'b1, (SAMPLE_W - 1)'(0)};

  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } digit_t;

  typedef digit_t [DIGITS-1:0] recoded_t;
  typedef logic [PRODUCT_W-1:0] row_t;

  typedef struct packed {
    row_t sums;
    row_t carries;
  } redundant_t;

  // Recode a sample, digit j being bits 2j - 1 and 2j less twice bit 2j + 1
  function automatic recoded_t recode(input logic [SAMPLE_W-1:0] sample);
    logic [SAMPLE_W:0] bits;
    recoded_t digits;
    bits = {sample, 1'b0};
    for (int j = 0; j < DIGITS; j++) begin
      digits[j].once = bits[2*j+1] ^ bits[2*j];
      digits[j].twice = (bits[2*j+2] && !bits[2*j+1] && !bits[2*j]) ||
          (!bits[2*j+2] && bits[2*j+1] && bits[2*j]);
      digits[j].negative = bits[2*j+2] && !(bits[2*j+1] && bits[2*j]);
    end
    return digits;
  endfunction

  // Negate every digit. A zero digit turns into all ones plus its correction bit, which is zero.
  function automatic recoded_t negate(input recoded_t digits);
    recoded_t negated;
    negated = digits;
    for (int j = 0; j < DIGITS; j++) begin
      negated[j].negative = !digits[j].negative;
    end
    return negated;
  endfunction

  // Add three rows into a sum and a carry, with no carry between bits
  function automatic redundant_t compress(input row_t a, input row_t b, input row_t c);
    redundant_t result;
    result.sums = a ^ b ^ c;
    result.carries = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Sum and carry of a carrier sample times a recoded sample, modulo 2^32
  function automatic redundant_t multiply(input recoded_t digits,
                                          input logic signed [SAMPLE_W-1:0] carrier);
    row_t       rows     [ROWS];
    row_t       multiple;
    redundant_t first;
    redundant_t second;
    redundant_t third;
    redundant_t fourth;
    redundant_t fifth;
    redundant_t sixth;
    redundant_t seventh;

    // Select each digit's multiple, inverted when negative, and collect the plus-one bits
    rows[DIGITS] = '0;
    for (int j = 0; j < DIGITS; j++) begin
      multiple = '0;
      if (digits[j].once) multiple = row_t'(carrier);
      if (digits[j].twice) multiple = row_t'(carrier) << 1;
      if (digits[j].negative) multiple = ~multiple;
      rows[j] = multiple << (2 * j);
      rows[DIGITS][2*j] = digits[j].negative;
    end

    // Reduce nine rows to two in four levels
    first   = compress(rows[0], rows[1], rows[2]);
    second  = compress(rows[3], rows[4], rows[5]);
    third   = compress(rows[6], rows[7], rows[8]);
    fourth  = compress(first.sums, first.carries, second.sums);
    fifth   = compress(second.carries, third.sums, third.carries);
    sixth   = compress(fourth.sums, fourth.carries, fifth.sums);
    seventh = compress(sixth.sums, sixth.carries, fifth.carries);
    return seventh;
  endfunction

  // Add a sum and a carry in two halves, the upper one chosen by the carry between them
  function automatic logic [PRODUCT_W-1:0] resolve(input redundant_t value);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_carried;
    low = {1'b0, value.sums[HALF_W-1:0]} + {1'b0, value.carries[HALF_W-1:0]};
    high = value.sums[PRODUCT_W-1:HALF_W] + value.carries[PRODUCT_W-1:HALF_W];
    high_carried = value.sums[PRODUCT_W-1:HALF_W] + value.carries[PRODUCT_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carried : high, low[HALF_W-1:0]};
  endfunction

  (* keep *) recoded_t [SAMPLES_PER_WORD-1:0] cos_digits_r;
  (* keep *) recoded_t [SAMPLES_PER_WORD-1:0] sin_digits_r;
  redundant_t [SAMPLES_PER_WORD-1:0] cos_product_r;
  redundant_t [SAMPLES_PER_WORD-1:0] sin_product_r;
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] in_phase_r;
  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] quadrature_r;

  // Register the recoded word twice, zeros when none is taken. Each copy drives the products
  // of one carrier only, because one register for every product missed the clock on its load.
  // The sine copy holds the negated digits, so that its product is -x*S. The keep attribute
  // stops synthesis from joining the copies.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      cos_digits_r[k] <= i_take ? recode(i_adc_word[SAMPLE_W*k+:SAMPLE_W]) : '0;
      sin_digits_r[k] <= i_take ? negate(recode(i_adc_word[SAMPLE_W*k+:SAMPLE_W])) : '0;
    end
  end

  // Form the products as sums and carries
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      cos_product_r[k] <= multiply(cos_digits_r[k], i_cos[k]);
      sin_product_r[k] <= multiply(sin_digits_r[k], i_sin[k]);
    end
  end

  // Add each sum and carry. The negated sine product is exact because |x*S| stays below 2^31.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      in_phase_r[k]   <= resolve(cos_product_r[k]);
      quadrature_r[k] <= resolve(sin_product_r[k]);
    end
  end

  assign o_i = in_phase_r;
  assign o_q = quadrature_r;

  // Oscillator samples stay within the amplitude
  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_bound
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_cos[k]
    ) |-> i_cos[k] != MOST_NEGATIVE);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_sin[k]
    ) |-> i_sin[k] != MOST_NEGATIVE);
  end

`ifndef SYNTHESIS
  // Taken samples and carriers as they were, for the checks alone
  logic [2:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sample_r;
  logic [1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] cos_r;
  logic [1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sin_r;

  always_ff @(posedge i_clk) begin
    sample_r <= {sample_r[1:0], i_take ? i_adc_word : CONV_WORD_W'(0)};
    cos_r <= {cos_r[0], i_cos};
    sin_r <= {sin_r[0], i_sin};
  end

  // Products are exact, two cycles after their sample and carrier meet
  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_product_check
    logic signed [PRODUCT_W-1:0] cos_expected;
    logic signed [PRODUCT_W-1:0] sin_expected;

    assign cos_expected = signed'(sample_r[2][k]) * signed'(cos_r[1][k]);
    assign sin_expected = -(signed'(sample_r[2][k]) * signed'(sin_r[1][k]));

    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        cos_expected
    ) |-> o_i[k] == cos_expected);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        sin_expected
    ) |-> o_q[k] == sin_expected);
  end
`endif

endmodule
