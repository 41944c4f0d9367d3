// Boxcar integrator, one tone

module etq_boxcar
  import etq_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic            [    WORD_COUNT_W-1:0]                i_word,
    input  logic                                                  i_running,
    input  logic                                                  i_start,
    input  logic                                                  i_stop,
    input  etq_window_cmd_t                                       i_window_cmd,
    input  logic signed     [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_i,
    input  logic signed     [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_q,
    output etq_result_t     [SAMPLES_PER_WORD-1:0]                o_close,
    output logic            [SAMPLES_PER_WORD-1:0]                o_overlap
);

  localparam int PARTS = 2;
  localparam int PART_I = 0;
  localparam int PART_Q = 1;
  localparam int LAST = SAMPLES_PER_WORD - 1;
  localparam int COUNT_W = OFFSET_W + 1;

  // A window's span is its start offset plus its length minus one, in samples
  localparam int SPAN_W = WINDOW_LEN_W + 1;
  localparam int SPAN_WORDS_W = SPAN_W - OFFSET_W;

  // Prefix sums grow one bit a level
  localparam int SCAN_LEVELS = $clog2(SAMPLES_PER_WORD);
  localparam int SCAN1_W = PRODUCT_W + 1;
  localparam int SCAN2_W = PRODUCT_W + 2;
  localparam int SCAN3_W = PRODUCT_W + 3;
  localparam int SCAN_CHUNK_W = 7;
  localparam int SCAN_CHUNKS = SCAN3_W / SCAN_CHUNK_W;

  // Accumulator slices with the carries between them held pending
  localparam int SLICES = 3;
  localparam int SLICE_W = ACC_W / SLICES;

  // Command stages: raw, spans, then the packed word, which reaches its word in cycle W
  localparam int PACKED_DEPTH = CMD_LEAD - 2;
  localparam int NOW = PACKED_DEPTH - 1;
  localparam int NEXT = PACKED_DEPTH - 2;

  // Control stages, counted from the decision in cycle W
  localparam int INCLUDE_DELAY = PRODUCT_LATENCY;
  localparam int SELECT_DELAY = PRODUCT_LATENCY + SCAN_LEVELS;
  localparam int CLOSE_DELAY = BOXCAR_LATENCY - 1;

  // Largest magnitudes of a product and of a window sum
  localparam logic signed [ACC_W-1:0] PRODUCT_LIMIT = ACC_W'(1) <<< 30;
  localparam logic signed [ACC_W-1:0] ACC_LIMIT = ACC_W'(1) <<< 46;

  typedef logic [SAMPLES_PER_WORD-1:0] samples_t;
  typedef logic signed [SCAN3_W-1:0] scan_t;

  // Window starts of one word, reduced to what the decision needs
  typedef struct packed {
    samples_t                active;
    samples_t                ending;
    logic [SPAN_WORDS_W-1:0] words_left;
    logic                    last_word;
    logic [OFFSET_W-1:0]     end_offset;
  } packed_word_t;

  typedef struct packed {
    samples_t truncated;
    logic     aborted;
  } close_flags_t;

  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    logic                    truncated;
    logic                    aborted;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } result_t;

  typedef struct packed {
    logic [SLICES-1:0][SLICE_W-1:0] slices;
    logic [SLICES-2:0]              carries;
  } sliced_t;

  // Add in chunks, each formed with and without a carry in and picked by the carry from the
  // chunk below, so no carry runs the whole width. Synthesis built plain adders of this width
  // as ripple chains, which missed the clock.
  function automatic scan_t add_split(input scan_t a, input scan_t b);
    logic [SCAN_CHUNKS-1:0][SCAN_CHUNK_W-1:0] a_chunks;
    logic [SCAN_CHUNKS-1:0][SCAN_CHUNK_W-1:0] b_chunks;
    logic [SCAN_CHUNKS-1:0][SCAN_CHUNK_W-1:0] sum;
    logic [SCAN_CHUNK_W:0] plain;
    logic [SCAN_CHUNK_W:0] carried;
    logic carry;
    a_chunks = a;
    b_chunks = b;
    carry = 1'b0;
    for (int chunk = 0; chunk < SCAN_CHUNKS; chunk++) begin
      plain = {1'b0, a_chunks[chunk]} + {1'b0, b_chunks[chunk]};
      carried = {1'b0, a_chunks[chunk]} + {1'b0, b_chunks[chunk]} + 1'b1;
      sum[chunk] = carry ? carried[SCAN_CHUNK_W-1:0] : plain[SCAN_CHUNK_W-1:0];
      carry = carry ? carried[SCAN_CHUNK_W] : plain[SCAN_CHUNK_W];
    end
    return sum;
  endfunction

  // Add slice by slice and leave each carry pending for the slice above
  function automatic sliced_t add_sliced(input sliced_t a, input logic [ACC_W-1:0] b);
    sliced_t sum;
    logic [SLICES-1:0][SLICE_W-1:0] addend;
    logic [SLICES-1:0] carry_in;
    addend   = b;
    carry_in = {a.carries, 1'b0};
    for (int slice = 0; slice < SLICES - 1; slice++) begin
      {sum.carries[slice], sum.slices[slice]} = (SLICE_W + 1)'(a.slices[slice]) +
          (SLICE_W + 1)'(addend[slice]) + (SLICE_W + 1)'(carry_in[slice]);
    end
    sum.slices[SLICES-1] = a.slices[SLICES-1] + addend[SLICES-1] + SLICE_W'(carry_in[SLICES-1]);
    return sum;
  endfunction

  // Take in the pending carries. A slice carries on only when it is all ones.
  function automatic logic signed [ACC_W-1:0] resolve(input sliced_t value);
    logic [SLICES-1:0][SLICE_W-1:0] result;
    logic [SLICES-1:0] carry_in;
    logic ripple;
    carry_in = {value.carries, 1'b0};
    ripple   = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      result[slice] = value.slices[slice] + SLICE_W'(carry_in[slice]) + SLICE_W'(ripple);
      ripple = (carry_in[slice] || ripple) && (&value.slices[slice]);
    end
    return result;
  endfunction

  // Samples below a given one, and those from one sample to another
  function automatic samples_t below(input int sample);
    return (samples_t'(1) << sample) - 1'b1;
  endfunction

  function automatic samples_t between(input int first, input int last);
    return below(last + 1) & ~below(first);
  endfunction

  function automatic logic in_range(input logic signed [ACC_W-1:0] value,
                                    input logic signed [ACC_W-1:0] limit);
    return (value <= limit) && (value >= -limit);
  endfunction

  function automatic sliced_t widen(input scan_t value);
    sliced_t result;
    result.slices  = ACC_W'(value);
    result.carries = '0;
    return result;
  endfunction

  if (SELECT_DELAY + 1 != CLOSE_DELAY) begin : g_budget_check
    $error("boxcar stages do not add up to BOXCAR_LATENCY");
  end

  if (SCAN_CHUNKS * SCAN_CHUNK_W != SCAN3_W) begin : g_chunk_check
    $error("prefix sum chunks do not fill the sum");
  end

  // Stop other slice counts, because resolve() drops a middle slice's carry past three
  if (SLICES != 3) begin : g_slice_check
    $error("resolve() takes in the pending carries of exactly three slices");
  end

  // Command stages
  samples_t raw_start_r;
  logic [SAMPLES_PER_WORD-1:0][WINDOW_LEN_W-1:0] raw_len_m1_r;
  samples_t span_start_r;
  logic [SAMPLES_PER_WORD-1:0][SPAN_W-1:0] span_r;
  logic [SPAN_WORDS_W-1:0] owner_words[SAMPLES_PER_WORD];
  logic [OFFSET_W-1:0] owner_end[SAMPLES_PER_WORD];
  packed_word_t incoming;
  samples_t packed_start_r[PACKED_DEPTH];
  packed_word_t packed_r[PACKED_DEPTH];

  // Window state across the word boundary
  logic open_r;
  logic last_word_r;
  logic [SPAN_WORDS_W-1:0] words_left_r;
  logic [OFFSET_W-1:0] end_offset_r;
  logic [SEQ_W-1:0] open_seq_r;
  logic [SEQ_W-1:0] next_seq_r;

  // Decision for the word
  packed_word_t now;
  samples_t start;
  logic [COUNT_W-1:0] count;
  logic next_at_zero;
  samples_t owned;
  samples_t active;
  samples_t ending;
  samples_t cut;
  samples_t close;
  samples_t first_close;
  logic running_on;
  logic abort;
  logic carry_out;
  close_flags_t flags;
  logic [SEQ_W-1:0] first_seq;

  // Control stages
  samples_t include_r[INCLUDE_DELAY];
  samples_t select_r[SELECT_DELAY];
  logic carry_out_r[SELECT_DELAY];
  samples_t close_r[CLOSE_DELAY];
  close_flags_t flags_r[CLOSE_DELAY];
  logic [SEQ_W-1:0] first_seq_r[CLOSE_DELAY];
  samples_t overlap_r;

  // Datapath
  scan_t product[PARTS][SAMPLES_PER_WORD];
  scan_t pair_sum[PARTS][SAMPLES_PER_WORD/2];
  scan_t join2[PARTS][SAMPLES_PER_WORD];
  scan_t join3[PARTS][SAMPLES_PER_WORD];
  samples_t take_low;
  samples_t take_level2;
  samples_t take_level3;
  logic signed [SCAN1_W-1:0] scan1_r[PARTS][SAMPLES_PER_WORD];
  logic signed [SCAN2_W-1:0] scan2_r[PARTS][SAMPLES_PER_WORD];
  scan_t scan3_r[PARTS][SAMPLES_PER_WORD];
  scan_t held_r[PARTS][SAMPLES_PER_WORD];
  scan_t selected[PARTS];
  sliced_t sum[PARTS];
  sliced_t acc_r[PARTS];
  sliced_t acc_nxt[PARTS];
  sliced_t first_r[PARTS];
  samples_t first_select_r;
  logic signed [ACC_W-1:0] first_sum[PARTS];
  samples_t result_valid_r;
  logic [TAG_W-1:0] result_word_r;
  result_t result_r[SAMPLES_PER_WORD];

  // Checks
  logic [COUNT_W-1:0] closes_in_word;
  logic [COUNT_W-1:0] windows_in_word;
  samples_t sums_in_range;
  samples_t products_in_range;

  // Take the starts while running, and none for a word after the stop word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_start_r  <= '0;
      span_start_r <= '0;
    end else begin
      raw_start_r  <= (i_running && !i_stop) ? i_window_cmd.start : '0;
      span_start_r <= i_stop ? '0 : raw_start_r;
    end
  end

  always_ff @(posedge i_clk) begin
    raw_len_m1_r <= i_window_cmd.len_m1;
    for (int offset = 0; offset < SAMPLES_PER_WORD; offset++) begin
      span_r[offset] <= SPAN_W'(offset) + SPAN_W'(raw_len_m1_r[offset]);
    end
  end

  // Find each sample's window among the word's starts and where that window ends
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      if (span_start_r[sample]) begin
        owner_words[sample] = span_r[sample][SPAN_W-1:OFFSET_W];
        owner_end[sample]   = span_r[sample][OFFSET_W-1:0];
      end else if (sample > 0) begin
        owner_words[sample] = owner_words[sample-1];
        owner_end[sample]   = owner_end[sample-1];
      end else begin
        owner_words[sample] = '0;
        owner_end[sample]   = '0;
      end
      incoming.active[sample] = ((span_start_r & below(sample + 1)) != '0) &&
          ((owner_words[sample] != '0) || (owner_end[sample] >= OFFSET_W'(sample)));
      incoming.ending[sample] = ((span_start_r & below(sample + 1)) != '0) &&
          (owner_words[sample] == '0) && (owner_end[sample] == OFFSET_W'(sample));
    end
    incoming.words_left = owner_words[LAST] - 1'b1;
    incoming.last_word  = (owner_words[LAST] == SPAN_WORDS_W'(1));
    incoming.end_offset = owner_end[LAST];
  end

  // Carry the packed words to their word, dropping all after the stop word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < PACKED_DEPTH; stage++) begin
        packed_start_r[stage] <= '0;
      end
    end else begin
      packed_start_r[0] <= i_stop ? '0 : span_start_r;
      for (int stage = 1; stage < PACKED_DEPTH; stage++) begin
        packed_start_r[stage] <= i_stop ? '0 : packed_start_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    packed_r[0] <= incoming;
    for (int stage = 1; stage < PACKED_DEPTH; stage++) begin
      packed_r[stage] <= packed_r[stage-1];
    end
  end

  // Decide the word's include and close masks
  always_comb begin
    now = packed_r[NOW];
    start = packed_start_r[NOW];
    count = COUNT_W'($countones(start));

    // A start on sample 0 of the next word cuts the open window at the end of this one. After
    // the stop word that start never happens.
    next_at_zero = packed_start_r[NEXT][0] && !i_stop;

    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      owned[sample] = (start & below(sample + 1)) != '0;
      if (owned[sample]) begin
        active[sample] = now.active[sample];
        ending[sample] = now.ending[sample];
      end else begin
        active[sample] = open_r && (!last_word_r || (end_offset_r >= OFFSET_W'(sample)));
        ending[sample] = open_r && last_word_r && (end_offset_r == OFFSET_W'(sample));
      end
    end

    for (int sample = 0; sample < LAST; sample ++) begin
      cut[sample] = active[sample] && !ending[sample] && start[sample+1];
    end
    running_on = active[LAST] && !ending[LAST];
    cut[LAST] = running_on && next_at_zero;
    abort = running_on && i_stop;
    carry_out = running_on && !next_at_zero && !i_stop;

    close = ending | cut;
    close[LAST] = ending[LAST] || cut[LAST] || abort;

    // Add the carried sum at the first close, or carry it on through a word without one
    first_close = close & (~close + 1'b1);
    if (close == '0) begin
      first_close[LAST] = 1'b1;
    end

    flags.truncated = cut;
    flags.aborted = abort;
    first_seq = open_r ? open_seq_r : next_seq_r;
  end

  // Advance the window state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      last_word_r <= 1'b0;
      words_left_r <= '0;
      end_offset_r <= '0;
      open_seq_r <= '0;
      next_seq_r <= '0;
    end else begin
      open_r <= carry_out;
      if (owned[LAST]) begin
        last_word_r  <= now.last_word;
        words_left_r <= now.words_left;
        end_offset_r <= now.end_offset;
        open_seq_r   <= next_seq_r + SEQ_W'(count) - 1'b1;
      end else if (open_r) begin
        last_word_r  <= (words_left_r == SPAN_WORDS_W'(1));
        words_left_r <= words_left_r - 1'b1;
      end
      next_seq_r <= i_start ? '0 : next_seq_r + SEQ_W'(count);
    end
  end

  // Carry the decision to the products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_r <= '0;
      for (int stage = 0; stage < INCLUDE_DELAY; stage++) begin
        include_r[stage] <= '0;
      end
      for (int stage = 0; stage < SELECT_DELAY; stage++) begin
        select_r[stage] <= '0;
        carry_out_r[stage] <= 1'b0;
      end
      for (int stage = 0; stage < CLOSE_DELAY; stage++) begin
        close_r[stage] <= '0;
        flags_r[stage] <= '0;
      end
    end else begin
      overlap_r <= cut;
      include_r[0] <= active;
      select_r[0] <= first_close;
      carry_out_r[0] <= carry_out;
      close_r[0] <= close;
      flags_r[0] <= flags;
      for (int stage = 1; stage < INCLUDE_DELAY; stage++) begin
        include_r[stage] <= include_r[stage-1];
      end
      for (int stage = 1; stage < SELECT_DELAY; stage++) begin
        select_r[stage] <= select_r[stage-1];
        carry_out_r[stage] <= carry_out_r[stage-1];
      end
      for (int stage = 1; stage < CLOSE_DELAY; stage++) begin
        close_r[stage] <= close_r[stage-1];
        flags_r[stage] <= flags_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_seq_r[0] <= first_seq;
    for (int stage = 1; stage < CLOSE_DELAY; stage++) begin
      first_seq_r[stage] <= first_seq_r[stage-1];
    end
  end

  // Add neighbours first and apply the masks after the adders, so that the mask fan-out does
  // not delay the carry chains. A window that does not close on a sample runs on to the next,
  // so the lower sample of a pair is never taken without the upper one.
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      product[PART_I][sample] = scan_t'($signed(i_prod_i[sample]));
      product[PART_Q][sample] = scan_t'($signed(i_prod_q[sample]));
    end
    for (int part = 0; part < PARTS; part++) begin
      for (int pair = 0; pair < SAMPLES_PER_WORD / 2; pair++) begin
        pair_sum[part][pair] = add_split(product[part][2*pair], product[part][2*pair+1]);
      end
      for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
        join2[part][sample] = '0;
        join3[part][sample] = '0;
        if (sample % 4 >= 2) begin
          join2[part][sample] =
              add_split(scan_t'(scan1_r[part][sample]), scan_t'(scan1_r[part][sample/4*4+1]));
        end
        if (sample >= 4) begin
          join3[part][sample] =
              add_split(scan_t'(scan2_r[part][sample]), scan_t'(scan2_r[part][3]));
        end
      end
    end
  end

  // Restart the prefix sums on the sample after each close, so the sum at a close covers its
  // own window's samples of the word alone
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      take_low[sample] = (sample % 2 == 1) && include_r[INCLUDE_DELAY-1][sample/2*2]
          && !close_r[INCLUDE_DELAY-1][sample/2*2];
      take_level2[sample] = (sample % 4 >= 2) &&
          ((close_r[INCLUDE_DELAY] & between(sample / 4 * 4 + 1, sample - 1)) == '0);
      take_level3[sample] = (sample >= 4) &&
          ((close_r[INCLUDE_DELAY+1] & between(3, sample - 1)) == '0);
    end
  end

  // Form the prefix sums, one level a stage
  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
        if (include_r[INCLUDE_DELAY-1][sample] && take_low[sample]) begin
          scan1_r[part][sample] <= SCAN1_W'(pair_sum[part][sample/2]);
        end else if (include_r[INCLUDE_DELAY-1][sample]) begin
          scan1_r[part][sample] <= SCAN1_W'(product[part][sample]);
        end else begin
          scan1_r[part][sample] <= '0;
        end
        scan2_r[part][sample] <= take_level2[sample] ? SCAN2_W'(join2[part][sample])
                                                      : SCAN2_W'(scan1_r[part][sample]);
        scan3_r[part][sample] <= take_level3[sample] ? join3[part][sample]
                                                      : scan_t'(scan2_r[part][sample]);
      end
    end
  end

  // Add the carried sum to the first close, or to the whole word when none closes
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      selected[part] = '0;
      for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
        if (select_r[SELECT_DELAY-1][sample]) begin
          selected[part] = selected[part] | scan3_r[part][sample];
        end
      end
      sum[part] = add_sliced(acc_r[part], ACC_W'(selected[part]));

      if (!carry_out_r[SELECT_DELAY-1]) begin
        acc_nxt[part] = '0;
      end else if (close_r[SELECT_DELAY-1] != '0) begin
        acc_nxt[part] = widen(scan3_r[part][LAST]);
      end else begin
        acc_nxt[part] = sum[part];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      acc_r[part]   <= acc_nxt[part];
      first_r[part] <= sum[part];
      held_r[part]  <= scan3_r[part];
    end
    first_select_r <= select_r[SELECT_DELAY-1];
  end

  // Register the closes with their sums
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      first_sum[part] = resolve(first_r[part]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= '0;
    end else begin
      result_valid_r <= close_r[CLOSE_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    // Take the close word from the timebase, which counts on through the drain after STOP
    result_word_r <= TAG_W'(i_word - WORD_COUNT_W'(CLOSE_DELAY));
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      result_r[sample].seq <= first_seq_r[CLOSE_DELAY-1] + SEQ_W'($countones(
          close_r[CLOSE_DELAY-1] & below(sample)
      ));
      result_r[sample].truncated <= flags_r[CLOSE_DELAY-1].truncated[sample];
      result_r[sample].aborted <= (sample == LAST) && flags_r[CLOSE_DELAY-1].aborted;
      if (first_select_r[sample]) begin
        result_r[sample].i <= first_sum[PART_I];
        result_r[sample].q <= first_sum[PART_Q];
      end else begin
        result_r[sample].i <= ACC_W'(held_r[PART_I][sample]);
        result_r[sample].q <= ACC_W'(held_r[PART_Q][sample]);
      end
    end
  end

  // Leave the state and leak bits to the discriminator
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      o_close[sample].valid = result_valid_r[sample];
      o_close[sample].word = result_word_r;
      o_close[sample].offset = OFFSET_W'(sample);
      o_close[sample].seq = result_r[sample].seq;
      o_close[sample].truncated = result_r[sample].truncated;
      o_close[sample].aborted = result_r[sample].aborted;
      o_close[sample].state = 1'b0;
      o_close[sample].leak = 1'b0;
      o_close[sample].i = result_r[sample].i;
      o_close[sample].q = result_r[sample].q;
    end
  end

  assign o_overlap = overlap_r;

  // Terms of the checks
  assign closes_in_word = COUNT_W'($countones(close));
  assign windows_in_word = COUNT_W'(open_r) + count - COUNT_W'(carry_out);

  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      sums_in_range[sample] = in_range(result_r[sample].i, ACC_LIMIT) &&
          in_range(result_r[sample].q, ACC_LIMIT);
      products_in_range[sample] = in_range(ACC_W'($signed(i_prod_i[sample])), PRODUCT_LIMIT) &&
          in_range(ACC_W'($signed(i_prod_q[sample])), PRODUCT_LIMIT);
    end
  end

  // A start on sample 0 never finds a window open, because it cut that window a word earlier
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> !start[0]);

  // Windows closed in a word are those open into it and started in it, less the one left open
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closes_in_word == windows_in_word);

  // A close is either the window's own last sample or a cut, and lies inside a window
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((ending & cut) == '0) && ((close & ~active) == '0));

  // A window that does not close on a sample includes the next one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (active[LAST-1:0] & ~close[LAST-1:0] & ~active[LAST:1]) == '0);

  // A run starts with no window open
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !open_r);

  // A window that carries its sum on never closes on the word's last sample
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    carry_out_r[SELECT_DELAY-1] |-> !close_r[SELECT_DELAY-1][LAST]);

  // A carried sum is picked up by the next word's first sample
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    carry_out_r[INCLUDE_DELAY] |-> include_r[INCLUDE_DELAY-1][0]);

  // Sums stay within full scale
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (result_valid_r & ~sums_in_range) == '0);

  // Included products stay within the mixer's full scale
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (include_r[INCLUDE_DELAY-1] & ~products_in_range) == '0);

`ifndef SYNTHESIS
  // Count windows opened and closes given, and follow each word to its closes, for the
  // checks alone
  logic [31:0] opened_count_r;
  logic [31:0] closed_count_r;
  logic signed [TAG_W-1:0] command_lead;
  logic [TAG_W-1:0] decided_word_r[BOXCAR_LATENCY];

  always_ff @(posedge i_clk) begin
    decided_word_r[0] <= i_word[TAG_W-1:0];
    for (int stage = 1; stage < BOXCAR_LATENCY; stage++) begin
      decided_word_r[stage] <= decided_word_r[stage-1];
    end
  end

  // Closes carry the word in which they were decided
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (result_valid_r != '0) |-> (result_word_r == decided_word_r[BOXCAR_LATENCY-1]));

  assign command_lead = tag_diff(i_window_cmd.word, i_word[TAG_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_count_r <= '0;
      closed_count_r <= '0;
    end else begin
      opened_count_r <= opened_count_r + 32'($countones(start));
      closed_count_r <= closed_count_r + 32'($countones(result_valid_r));
    end
  end

  // Starts arrive CMD_LEAD cycles ahead of their word, only while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_window_cmd.start != '0) |-> i_running && !i_stop && (command_lead == TAG_W'(CMD_LEAD)));

  // Every opened window has closed once the stop word has drained
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_count_r <= opened_count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> ##(BOXCAR_LATENCY + 1) (opened_count_r == closed_count_r));
`endif

endmodule
