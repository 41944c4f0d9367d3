// Numerically controlled oscillator, eight samples a word

module etq_nco
  import etq_pkg::*;
#(
    parameter int ADVANCE = 0
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic        [    WORD_COUNT_W-1:0]               i_word,
    input  logic                                             i_stop,
    input  etq_cmd_t                                         i_freq_cmd,
    input  etq_cmd_t                                         i_phase_cmd,
    output logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] o_cos,
    output logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] o_sin
);

  import etq_sine_pkg::*;

  // Pipeline geometry
  localparam int STAGES = 10;
  localparam int HEAD = ADVANCE + STAGES;
  localparam int FREQ_DELAY = CMD_LEAD - HEAD;
  localparam int BASE_STAGE = 4;
  localparam int PHASE_DELAY = FREQ_DELAY + BASE_STAGE - 1;

  // Word base widths
  localparam int WORD_W = PHASE_W - OFFSET_W;
  localparam int HALF_W = PHASE_W / 2;
  localparam int HIGH_W = WORD_W - HALF_W;
  localparam int BYTE_W = HALF_W / 2;
  localparam int PHASE_TERMS = 4;
  localparam int PHASE_LOW_SUM_W = HALF_W + $clog2(PHASE_TERMS);

  // Table arithmetic widths
  localparam int ANGLE_W = 2 + SINE_INDEX_W + SINE_FRACTION_W;
  localparam int CENTRED_W = SINE_FRACTION_W + 1;
  localparam int SCALED_W = CENTRED_W + SINE_SLOPE_W + 1;
  localparam int SPLIT_W = 8;
  localparam int PARTS = 4;
  localparam int PART_W = SINE_W + 2;
  localparam int FULL_W = SINE_W + SINE_CORRECTION_FRACTION_W + 1;
  localparam int SUM_W = FULL_W + SINE_CORRECTION_SHIFT;
  localparam int CARRY_SHIFT = SINE_CORRECTION_SHIFT + SINE_CORRECTION_FRACTION_W;
  localparam int MAGNITUDE_W = FULL_W - SINE_GUARD_W - SINE_CORRECTION_FRACTION_W;
  localparam logic [SUM_W-1:0] CORRECTION_CEILING = (SUM_W'(1) << SINE_CORRECTION_SHIFT) - 1;
  localparam logic [SAMPLE_W-1:0] MOST_NEGATIVE = {1'b1, (SAMPLE_W - 1)'(0)};

  // A word must leave the setting stages before its stop cycle ends
  if (FREQ_DELAY < 0 || HEAD <= BASE_STAGE + 1) begin : g_advance_check
    $error("etq_nco: ADVANCE %0d does not fit the command lead", ADVANCE);
  end

  if (ANGLE_W <= HALF_W) begin : g_angle_check
    $error("etq_nco: the angle of %0d bits must reach into the low phase half", ANGLE_W);
  end

  if (MAGNITUDE_W != SAMPLE_W) begin : g_table_check
    $error("etq_nco: sine table magnitudes are %0d bits, samples %0d", MAGNITUDE_W, SAMPLE_W);
  end

  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    logic                valid;
    logic [OFFSET_W-1:0] offset;
    phase_t              value;
  } setting_t;

  typedef struct packed {
    phase_t first;
    phase_t second;
    logic   carry;
  } step_terms_t;

  typedef logic [1:0] quadrant_t;

  // Product p of a slope and a table value, from half p / 2 of the slope and half p % 2 of
  // the table value. Only the slope's high half is signed.
  function automatic logic signed [PART_W-1:0] half_product(
      input logic signed [SINE_SCALED_SLOPE_W-1:0] slope, input logic [SINE_W-1:0] value,
      input int p);
    logic signed [SPLIT_W:0] slope_half;
    logic signed [SINE_W-SPLIT_W:0] value_half;
    if (p / 2 == 1) slope_half = (SPLIT_W + 1)'(slope >>> SPLIT_W);
    else slope_half = {1'b0, slope[SPLIT_W-1:0]};
    if (p % 2 == 1) value_half = {1'b0, value[SINE_W-1:SPLIT_W]};
    else value_half = {1'b0, (SINE_W - SPLIT_W)'(value[SPLIT_W-1:0])};
    return slope_half * value_half;
  endfunction

  // Split sample k's step k*F into two shifted copies of F, with 7F as 8F - F
  function automatic step_terms_t step_terms(input phase_t freq, input int k);
    case (k)
      0: return '{first: '0, second: '0, carry: 1'b0};
      1: return '{first: freq, second: '0, carry: 1'b0};
      2: return '{first: freq << 1, second: '0, carry: 1'b0};
      3: return '{first: freq, second: freq << 1, carry: 1'b0};
      4: return '{first: freq << 2, second: '0, carry: 1'b0};
      5: return '{first: freq, second: freq << 2, carry: 1'b0};
      6: return '{first: freq << 1, second: freq << 2, carry: 1'b0};
      default: return '{first: freq << 3, second: ~freq, carry: 1'b1};
    endcase
  endfunction

  setting_t freq_in;
  setting_t phase_in;
  setting_t freq_due;
  setting_t phase_due;
  setting_t phase_hold_r[PHASE_DELAY];

  phase_t freq_r[1:HEAD];
  phase_t freq_nxt;
  phase_t phase_r[BASE_STAGE:HEAD];
  phase_t phase_nxt;
  logic retune_r[1:BASE_STAGE-1];
  logic [OFFSET_W-1:0] retune_offset_r[1:BASE_STAGE-1];

  logic [WORD_W-1:0] word_r;
  logic [HALF_W-1:0] low_product_r[2][2];
  logic [HIGH_W-1:0] high_product_r;
  logic [HIGH_W-1:0] mixed_product_r;
  logic [WORD_W-1:0] low_sum_r;
  logic [HIGH_W-1:0] cross_r;
  phase_t base_r;
  phase_t held_base_r;
  logic [SAMPLES_PER_WORD-1:0] old_freq_r;
  (* keep *) logic [SAMPLES_PER_WORD-1:0] old_base_r;
  logic [SAMPLES_PER_WORD-1:0] old_phase_r;

  logic [PHASE_LOW_SUM_W-1:0] phase_low[SAMPLES_PER_WORD];
  logic [HALF_W-1:0] phase_high[SAMPLES_PER_WORD];
  logic [PHASE_LOW_SUM_W-1:0] phase_low_r[SAMPLES_PER_WORD];
  logic [HALF_W-1:0] phase_high_r[SAMPLES_PER_WORD];
  logic [ANGLE_W-1:0] angle_r[SAMPLES_PER_WORD];

  logic signed [SCALED_W-1:0] scaled[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] sin_base_r[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] cos_base_r[SAMPLES_PER_WORD];
  (* keep *) logic signed [SINE_SCALED_SLOPE_W-1:0] sin_slope_r[SAMPLES_PER_WORD];
  (* keep *) logic signed [SINE_SCALED_SLOPE_W-1:0] cos_slope_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_r[SAMPLES_PER_WORD];

  logic signed [PART_W-1:0] sin_part_r[SAMPLES_PER_WORD][PARTS];
  logic signed [PART_W-1:0] cos_part_r[SAMPLES_PER_WORD][PARTS];
  logic [SINE_W-1:0] sin_carry_r[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] cos_carry_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_table_r[SAMPLES_PER_WORD];

  logic [SUM_W-1:0] sin_sum[SAMPLES_PER_WORD];
  logic [SUM_W-1:0] cos_sum[SAMPLES_PER_WORD];
  logic [MAGNITUDE_W-1:0] sin_magnitude_r[SAMPLES_PER_WORD];
  logic [MAGNITUDE_W-1:0] cos_magnitude_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_magnitude_r[SAMPLES_PER_WORD];

  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] cos_r;
  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sin_r;

  // Drop the tags, the arrival cycle names the word
  always_comb begin
    freq_in.valid   = i_freq_cmd.valid && !i_stop;
    freq_in.offset  = i_freq_cmd.offset;
    freq_in.value   = i_freq_cmd.arg;
    phase_in.valid  = i_phase_cmd.valid && !i_stop;
    phase_in.offset = i_phase_cmd.offset;
    phase_in.value  = i_phase_cmd.arg;
  end

  // Hold frequency commands until their word enters stage 1
  if (FREQ_DELAY == 0) begin : g_freq_direct
    assign freq_due = freq_in;
  end else begin : g_freq_hold
    setting_t hold_r[FREQ_DELAY];

    // Shift, and drop commands for words after the stop word
    always_ff @(posedge i_clk) begin
      hold_r[0] <= freq_in;
      for (int j = 1; j < FREQ_DELAY; j++) begin
        hold_r[j] <= hold_r[j-1];
      end
      if (!i_rst_n || i_stop) begin
        for (int j = 0; j < FREQ_DELAY; j++) begin
          hold_r[j].valid <= 1'b0;
        end
      end
    end

    assign freq_due = hold_r[FREQ_DELAY-1];
  end

  // Hold phase commands until their word enters the base stage
  always_ff @(posedge i_clk) begin
    phase_hold_r[0] <= phase_in;
    for (int j = 1; j < PHASE_DELAY; j++) begin
      phase_hold_r[j] <= phase_hold_r[j-1];
    end
    if (!i_rst_n || i_stop) begin
      for (int j = 0; j < PHASE_DELAY; j++) begin
        phase_hold_r[j].valid <= 1'b0;
      end
    end
  end

  assign phase_due = phase_hold_r[PHASE_DELAY-1];

  // Choose the settings in force at the end of each word. In the stop cycle they return to
  // the stop word's, held in stage HEAD, because later words already took commands that STOP
  // discards.
  always_comb begin
    freq_nxt = freq_r[1];
    if (freq_due.valid) freq_nxt = freq_due.value;
    if (i_stop) freq_nxt = freq_r[HEAD];

    phase_nxt = phase_r[BASE_STAGE];
    if (phase_due.valid) phase_nxt = phase_due.value;
    if (i_stop) phase_nxt = phase_r[HEAD];
  end

  // Shift the settings along with their words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= HEAD; s++) begin
        freq_r[s] <= '0;
      end
      for (int s = BASE_STAGE; s <= HEAD; s++) begin
        phase_r[s] <= '0;
      end
      for (int s = 1; s < BASE_STAGE; s++) begin
        retune_r[s] <= 1'b0;
      end
    end else begin
      freq_r[1] <= freq_nxt;
      for (int s = 2; s <= HEAD; s++) begin
        freq_r[s] <= freq_r[s-1];
      end
      phase_r[BASE_STAGE] <= phase_nxt;
      for (int s = BASE_STAGE + 1; s <= HEAD; s++) begin
        phase_r[s] <= phase_r[s-1];
      end
      retune_r[1] <= freq_due.valid;
      for (int s = 2; s < BASE_STAGE; s++) begin
        retune_r[s] <= retune_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    retune_offset_r[1] <= freq_due.offset;
    for (int s = 2; s < BASE_STAGE; s++) begin
      retune_offset_r[s] <= retune_offset_r[s-1];
    end
  end

  // Flag the samples before a command's offset, which keep the previous setting. The base
  // takes its own copy of the frequency flags, and the keep attribute stops synthesis from
  // joining the copies, so that each flag drives the choice of one word only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_freq_r  <= '0;
      old_base_r  <= '0;
      old_phase_r <= '0;
    end else begin
      for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
        old_freq_r[k]  <= retune_r[BASE_STAGE-1] && (OFFSET_W'(k) < retune_offset_r[BASE_STAGE-1]);
        old_base_r[k]  <= retune_r[BASE_STAGE-1] && (OFFSET_W'(k) < retune_offset_r[BASE_STAGE-1]);
        old_phase_r[k] <= phase_due.valid && (OFFSET_W'(k) < phase_due.offset);
      end
    end
  end

  // Number the word modulo 2^29
  always_ff @(posedge i_clk) begin
    word_r <= WORD_W'(i_word) + WORD_W'(HEAD);
  end

  // Multiply F by the word in partial products, the low halves byte by byte
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 2; f++) begin
      for (int w = 0; w < 2; w++) begin
        low_product_r[f][w] <= HALF_W'(freq_r[1][f*BYTE_W+:BYTE_W]) *
            HALF_W'(word_r[w*BYTE_W+:BYTE_W]);
      end
    end
    high_product_r  <= HIGH_W'(freq_r[1][WORD_W-1:HALF_W]) * HIGH_W'(word_r[HALF_W-1:0]);
    mixed_product_r <= HIGH_W'(freq_r[1][HALF_W-1:0]) * HIGH_W'(word_r[WORD_W-1:HALF_W]);
  end

  // Add the byte products of the low halves, and the cross terms
  always_ff @(posedge i_clk) begin
    low_sum_r <= WORD_W'(low_product_r[0][0]) + (WORD_W'(low_product_r[0][1]) << BYTE_W) +
        (WORD_W'(low_product_r[1][0]) << BYTE_W) + (WORD_W'(low_product_r[1][1]) << HALF_W);
    cross_r <= high_product_r + mixed_product_r;
  end

  // Form the word base 8*F*W, and the same at the previous word's F
  always_ff @(posedge i_clk) begin
    base_r <= {low_sum_r + {cross_r, HALF_W'(0)}, OFFSET_W'(0)};
    held_base_r <= base_r + (freq_r[BASE_STAGE] << OFFSET_W);
  end

  // Sum base, phase and step for each sample, in a low and a high half whose carry is
  // added in the next stage. Each term takes its own sample's setting.
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      phase_t      base;
      phase_t      phase;
      step_terms_t step;
      base = old_base_r[k] ? held_base_r : base_r;
      phase = old_phase_r[k] ? phase_r[BASE_STAGE+1] : phase_r[BASE_STAGE];
      step = step_terms(old_freq_r[k] ? freq_r[BASE_STAGE+1] : freq_r[BASE_STAGE], k);
      phase_low[k] = PHASE_LOW_SUM_W'(base[HALF_W-1:0]) + PHASE_LOW_SUM_W'(phase[HALF_W-1:0]) +
          PHASE_LOW_SUM_W'(step.first[HALF_W-1:0]) + PHASE_LOW_SUM_W'(step.second[HALF_W-1:0]) +
          PHASE_LOW_SUM_W'(step.carry);
      phase_high[k] = base[PHASE_W-1:HALF_W] + phase[PHASE_W-1:HALF_W] +
          step.first[PHASE_W-1:HALF_W] + step.second[PHASE_W-1:HALF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      phase_low_r[k]  <= phase_low[k];
      phase_high_r[k] <= phase_high[k];
    end
  end

  // Carry into the high half, keeping the top bits of the sample phase
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      angle_r[k] <= {
        phase_high_r[k] + HALF_W'(phase_low_r[k][PHASE_LOW_SUM_W-1:HALF_W]),
        phase_low_r[k][HALF_W-1-:ANGLE_W-HALF_W]
      };
    end
  end

  // Scale the centred fraction by the slope
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      scaled[k] = $signed({~angle_r[k][SINE_FRACTION_W-1], angle_r[k][SINE_FRACTION_W-2:0], 1'b1}) *
          $signed({1'b0, SINE_SLOPE});
    end
  end

  // Read the table at the index and at its mirror, and take a copy of the slope for each
  // correction. One slope register would load all eight products of its sample, and the keep
  // attribute stops synthesis from joining the copies.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_base_r[k]  <= SINE_TABLE[angle_r[k][SINE_FRACTION_W+:SINE_INDEX_W]];
      cos_base_r[k]  <= SINE_TABLE[~angle_r[k][SINE_FRACTION_W+:SINE_INDEX_W]];
      sin_slope_r[k] <= scaled[k][SINE_SLOPE_SHIFT+:SINE_SCALED_SLOPE_W];
      cos_slope_r[k] <= scaled[k][SINE_SLOPE_SHIFT+:SINE_SCALED_SLOPE_W];
      quadrant_r[k]  <= angle_r[k][ANGLE_W-1-:2];
    end
  end

  // Multiply the halves of the slope and the table values
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        sin_part_r[k][p] <= half_product(sin_slope_r[k], cos_base_r[k], p);
        cos_part_r[k][p] <= half_product(cos_slope_r[k], sin_base_r[k], p);
      end
      sin_carry_r[k] <= sin_base_r[k];
      cos_carry_r[k] <= cos_base_r[k];
      quadrant_table_r[k] <= quadrant_r[k];
    end
  end

  // Correct the magnitudes, where truncation rounds because the table carries half an LSB.
  // The correction is truncated before it is subtracted from the cosine, so the full-width
  // difference takes 2^SINE_CORRECTION_SHIFT - 1 on top to truncate alike.
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_sum[k] = SUM_W'(sin_carry_r[k]) << CARRY_SHIFT;
      cos_sum[k] = (SUM_W'(cos_carry_r[k]) << CARRY_SHIFT) + CORRECTION_CEILING;
      for (int p = 0; p < PARTS; p++) begin
        sin_sum[k] = sin_sum[k] + (SUM_W'(sin_part_r[k][p]) << (SPLIT_W * (p / 2 + p % 2)));
        cos_sum[k] = cos_sum[k] - (SUM_W'(cos_part_r[k][p]) << (SPLIT_W * (p / 2 + p % 2)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_magnitude_r[k] <= sin_sum[k][SUM_W-1-:MAGNITUDE_W];
      cos_magnitude_r[k] <= cos_sum[k][SUM_W-1-:MAGNITUDE_W];
      quadrant_magnitude_r[k] <= quadrant_table_r[k];
    end
  end

  // Fold the quadrant back in
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      case (quadrant_magnitude_r[k])
        2'd0: begin
          cos_r[k] <= cos_magnitude_r[k];
          sin_r[k] <= sin_magnitude_r[k];
        end
        2'd1: begin
          cos_r[k] <= -sin_magnitude_r[k];
          sin_r[k] <= cos_magnitude_r[k];
        end
        2'd2: begin
          cos_r[k] <= -cos_magnitude_r[k];
          sin_r[k] <= -sin_magnitude_r[k];
        end
        default: begin
          cos_r[k] <= sin_magnitude_r[k];
          sin_r[k] <= -cos_magnitude_r[k];
        end
      endcase
    end
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

  // verilog_format: off
  // Commands arrive exactly CMD_LEAD words ahead, one per word and kind
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_freq_cmd.valid |-> i_freq_cmd.word == TAG_W'(i_word + CMD_LEAD));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phase_cmd.valid |-> i_phase_cmd.word == TAG_W'(i_word + CMD_LEAD));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_freq_cmd.valid && $past(i_freq_cmd.valid) |-> i_freq_cmd.word != $past(i_freq_cmd.word));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phase_cmd.valid && $past(i_phase_cmd.valid) |-> i_phase_cmd.word != $past(i_phase_cmd.word));

  // Nothing arrives in the stop cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> !i_freq_cmd.valid && !i_phase_cmd.valid);
  // verilog_format: on

`ifndef SYNTHESIS
  logic [SAMPLES_PER_WORD-1:0] magnitude_over;
  logic [SAMPLES_PER_WORD-1:0] output_over;

  // Flag magnitudes and outputs beyond the amplitude
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      magnitude_over[k] = sin_magnitude_r[k] > MAGNITUDE_W'(NCO_AMPLITUDE) ||
          cos_magnitude_r[k] > MAGNITUDE_W'(NCO_AMPLITUDE);
      output_over[k] = cos_r[k] == MOST_NEGATIVE || sin_r[k] == MOST_NEGATIVE;
    end
  end

  // verilog_format: off
  // Magnitudes and outputs stay within the amplitude
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(magnitude_over) |-> magnitude_over == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(output_over) |-> output_over == '0);
  // verilog_format: on
`endif

endmodule
