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

  // Table arithmetic widths
  localparam int ANGLE_W = 2 + SINE_INDEX_W + SINE_FRACTION_W;
  localparam int CENTRED_W = SINE_FRACTION_W + 1;
  localparam int SCALED_W = CENTRED_W + SINE_SLOPE_W + 1;
  localparam int TABLE_PRODUCT_W = SINE_SCALED_SLOPE_W + SINE_W + 1;
  localparam int CORRECTION_W = TABLE_PRODUCT_W - SINE_CORRECTION_SHIFT;
  localparam int FULL_W = SINE_W + SINE_CORRECTION_FRACTION_W + 1;
  localparam int MAG_W = FULL_W - SINE_GUARD_W - SINE_CORRECTION_FRACTION_W;
  localparam logic [SAMPLE_W-1:0] MOST_NEGATIVE = {1'b1, (SAMPLE_W - 1)'(0)};

  // A word must leave the setting stages before its stop cycle ends
  if (FREQ_DELAY < 0 || HEAD <= BASE_STAGE + 1) begin : g_advance_check
    $error("etq_nco: ADVANCE %0d does not fit the command lead", ADVANCE);
  end

  if (MAG_W != SAMPLE_W) begin : g_table_check
    $error("etq_nco: sine table magnitudes are %0d bits, samples %0d", MAG_W, SAMPLE_W);
  end

  typedef struct packed {
    logic                valid;
    logic [OFFSET_W-1:0] offset;
    logic [PHASE_W-1:0]  value;
  } setting_t;

  typedef logic [1:0] quadrant_t;

  function automatic logic [PHASE_W-1:0] offset_step(input logic [PHASE_W-1:0] freq, input int k);
    case (k)
      0: return '0;
      1: return freq;
      2: return freq << 1;
      3: return freq + (freq << 1);
      4: return freq << 2;
      5: return freq + (freq << 2);
      6: return (freq << 1) + (freq << 2);
      default: return (freq << 3) - freq;
    endcase
  endfunction

  setting_t freq_in;
  setting_t phase_in;
  setting_t freq_due;
  setting_t phase_due;
  setting_t phase_hold_r[PHASE_DELAY];

  logic [PHASE_W-1:0] freq_r[1:HEAD];
  logic [PHASE_W-1:0] freq_nxt;
  logic [PHASE_W-1:0] phase_r[BASE_STAGE:HEAD];
  logic [PHASE_W-1:0] phase_nxt;
  logic retune_r[1:BASE_STAGE];
  logic [OFFSET_W-1:0] retune_offset_r[1:BASE_STAGE];
  logic rephase_r;
  logic [OFFSET_W-1:0] rephase_offset_r;

  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] low_product_r;
  logic [HIGH_W-1:0] high_product_r;
  logic [HIGH_W-1:0] mixed_product_r;
  logic [WORD_W-1:0] low_sum_r;
  logic [HIGH_W-1:0] cross_r;
  logic [PHASE_W-1:0] base_r;
  logic [PHASE_W-1:0] held_base_r;

  logic [SAMPLES_PER_WORD-1:0] old_freq;
  logic [SAMPLES_PER_WORD-1:0] old_phase;
  logic [PHASE_W-1:0] sum_r[SAMPLES_PER_WORD];
  logic [PHASE_W-1:0] step_r[SAMPLES_PER_WORD];
  logic [ANGLE_W-1:0] angle_r[SAMPLES_PER_WORD];

  logic signed [SCALED_W-1:0] scaled[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] sin_base_r[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] cos_base_r[SAMPLES_PER_WORD];
  logic signed [SINE_SCALED_SLOPE_W-1:0] slope_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_r[SAMPLES_PER_WORD];

  logic signed [TABLE_PRODUCT_W-1:0] sin_product[SAMPLES_PER_WORD];
  logic signed [TABLE_PRODUCT_W-1:0] cos_product[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] sin_carry_r[SAMPLES_PER_WORD];
  logic [SINE_W-1:0] cos_carry_r[SAMPLES_PER_WORD];
  logic signed [CORRECTION_W-1:0] sin_correction_r[SAMPLES_PER_WORD];
  logic signed [CORRECTION_W-1:0] cos_correction_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_table_r[SAMPLES_PER_WORD];

  logic signed [FULL_W-1:0] sin_full[SAMPLES_PER_WORD];
  logic signed [FULL_W-1:0] cos_full[SAMPLES_PER_WORD];
  logic [MAG_W-1:0] sin_mag_r[SAMPLES_PER_WORD];
  logic [MAG_W-1:0] cos_mag_r[SAMPLES_PER_WORD];
  quadrant_t quadrant_mag_r[SAMPLES_PER_WORD];

  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] cos_r;
  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sin_r;

  logic [SAMPLES_PER_WORD-1:0] magnitude_over;
  logic [SAMPLES_PER_WORD-1:0] output_over;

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

  // Settings in force at the end of each word. In the stop cycle they return to the stop
  // word's, held in stage HEAD, because later words already took commands that STOP discards.
  always_comb begin
    freq_nxt = freq_r[1];
    if (freq_due.valid) freq_nxt = freq_due.value;
    if (i_stop) freq_nxt = freq_r[HEAD];

    phase_nxt = phase_r[BASE_STAGE];
    if (phase_due.valid) phase_nxt = phase_due.value;
    if (i_stop) phase_nxt = phase_r[HEAD];
  end

  // Setting pipelines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= HEAD; s++) begin
        freq_r[s] <= '0;
      end
      for (int s = BASE_STAGE; s <= HEAD; s++) begin
        phase_r[s] <= '0;
      end
      for (int s = 1; s <= BASE_STAGE; s++) begin
        retune_r[s] <= 1'b0;
      end
      rephase_r <= 1'b0;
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
      for (int s = 2; s <= BASE_STAGE; s++) begin
        retune_r[s] <= retune_r[s-1];
      end
      rephase_r <= phase_due.valid;
    end
  end

  // Command offsets
  always_ff @(posedge i_clk) begin
    retune_offset_r[1] <= freq_due.offset;
    for (int s = 2; s <= BASE_STAGE; s++) begin
      retune_offset_r[s] <= retune_offset_r[s-1];
    end
    rephase_offset_r <= phase_due.offset;
  end

  // Stage 1, word number modulo 2^29
  always_ff @(posedge i_clk) begin
    word_r <= WORD_W'(i_word) + WORD_W'(HEAD);
  end

  // Stage 2, partial products of F times the word
  always_ff @(posedge i_clk) begin
    low_product_r   <= WORD_W'(PHASE_W'(freq_r[1][HALF_W-1:0]) * PHASE_W'(word_r[HALF_W-1:0]));
    high_product_r  <= HIGH_W'(freq_r[1][WORD_W-1:HALF_W]) * HIGH_W'(word_r[HALF_W-1:0]);
    mixed_product_r <= HIGH_W'(freq_r[1][HALF_W-1:0]) * HIGH_W'(word_r[WORD_W-1:HALF_W]);
  end

  // Stage 3, cross terms
  always_ff @(posedge i_clk) begin
    low_sum_r <= low_product_r;
    cross_r   <= high_product_r + mixed_product_r;
  end

  // Stage 4, word base 8*F*W and the same at the previous word's F
  always_ff @(posedge i_clk) begin
    base_r <= {low_sum_r + {cross_r, HALF_W'(0)}, OFFSET_W'(0)};
    held_base_r <= base_r + (freq_r[BASE_STAGE] << OFFSET_W);
  end

  // Samples before a command's offset keep the previous setting
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      old_freq[k]  = retune_r[BASE_STAGE] && (OFFSET_W'(k) < retune_offset_r[BASE_STAGE]);
      old_phase[k] = rephase_r && (OFFSET_W'(k) < rephase_offset_r);
    end
  end

  // Stage 5, base plus offset, and k*F
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sum_r[k] <= (old_freq[k] ? held_base_r : base_r) +
          (old_phase[k] ? phase_r[BASE_STAGE+1] : phase_r[BASE_STAGE]);
      step_r[k] <= offset_step(old_freq[k] ? freq_r[BASE_STAGE+1] : freq_r[BASE_STAGE], k);
    end
  end

  // Stage 6, sample phase, top bits only
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      angle_r[k] <= ANGLE_W'((sum_r[k] + step_r[k]) >> (PHASE_W - ANGLE_W));
    end
  end

  // Centred fraction times the slope scale
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      scaled[k] = $signed({~angle_r[k][SINE_FRACTION_W-1], angle_r[k][SINE_FRACTION_W-2:0], 1'b1}) *
          $signed({1'b0, SINE_SLOPE});
    end
  end

  // Stage 7, table at the index and at its mirror
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_base_r[k] <= SINE_TABLE[angle_r[k][SINE_FRACTION_W+:SINE_INDEX_W]];
      cos_base_r[k] <= SINE_TABLE[~angle_r[k][SINE_FRACTION_W+:SINE_INDEX_W]];
      slope_r[k] <= scaled[k][SINE_SLOPE_SHIFT+:SINE_SCALED_SLOPE_W];
      quadrant_r[k] <= angle_r[k][ANGLE_W-1-:2];
    end
  end

  // First-order correction products
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_product[k] = slope_r[k] * $signed({1'b0, cos_base_r[k]});
      cos_product[k] = slope_r[k] * $signed({1'b0, sin_base_r[k]});
    end
  end

  // Stage 8
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_correction_r[k] <= CORRECTION_W'(sin_product[k] >>> SINE_CORRECTION_SHIFT);
      cos_correction_r[k] <= CORRECTION_W'(cos_product[k] >>> SINE_CORRECTION_SHIFT);
      sin_carry_r[k] <= sin_base_r[k];
      cos_carry_r[k] <= cos_base_r[k];
      quadrant_table_r[k] <= quadrant_r[k];
    end
  end

  // Corrected magnitudes, where truncation rounds because the table carries half an LSB
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_full[k] = $signed({1'b0, sin_carry_r[k], SINE_CORRECTION_FRACTION_W'(0)}) +
          FULL_W'(sin_correction_r[k]);
      cos_full[k] = $signed({1'b0, cos_carry_r[k], SINE_CORRECTION_FRACTION_W'(0)}) -
          FULL_W'(cos_correction_r[k]);
    end
  end

  // Stage 9
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      sin_mag_r[k] <= sin_full[k][FULL_W-1-:MAG_W];
      cos_mag_r[k] <= cos_full[k][FULL_W-1-:MAG_W];
      quadrant_mag_r[k] <= quadrant_table_r[k];
    end
  end

  // Stage 10, fold the quadrant back in
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      case (quadrant_mag_r[k])
        2'd0: begin
          cos_r[k] <= cos_mag_r[k];
          sin_r[k] <= sin_mag_r[k];
        end
        2'd1: begin
          cos_r[k] <= -sin_mag_r[k];
          sin_r[k] <= cos_mag_r[k];
        end
        2'd2: begin
          cos_r[k] <= -cos_mag_r[k];
          sin_r[k] <= -sin_mag_r[k];
        end
        default: begin
          cos_r[k] <= sin_mag_r[k];
          sin_r[k] <= -cos_mag_r[k];
        end
      endcase
    end
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

  // Bound flags, read by the assertions only
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      magnitude_over[k] = sin_mag_r[k] > MAG_W'(NCO_AMPLITUDE) ||
          cos_mag_r[k] > MAG_W'(NCO_AMPLITUDE);
      output_over[k] = cos_r[k] == MOST_NEGATIVE || sin_r[k] == MOST_NEGATIVE;
    end
  end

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

  // Magnitudes and outputs stay within the amplitude
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(magnitude_over) |-> magnitude_over == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(output_over) |-> output_over == '0);
  // verilog_format: on

endmodule
