// Boxcar integrator, one tone

module etq_boxcar
  import etq_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic        [    WORD_COUNT_W-1:0]                i_word,
    input  logic                                              i_running,
    input  logic                                              i_start,
    input  logic                                              i_stop,
    input  etq_cmd_t                                          i_window_cmd,
    input  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_i,
    input  logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] i_prod_q,
    output etq_result_t [                 1:0]                o_result,
    output logic                                              o_overlap
);

  localparam int PARTS = 2;
  localparam int PART_I = 0;
  localparam int PART_Q = 1;

  // Window span is offset plus length minus one, counted in samples
  localparam int SPAN_W = WINDOW_LEN_W + 1;
  localparam int SPAN_WORDS_W = SPAN_W - OFFSET_W;
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(SAMPLES_PER_WORD - 1);

  // Adder tree, three levels of pairs
  localparam int TREE_LEVELS = $clog2(SAMPLES_PER_WORD);
  localparam int PAIRS1 = SAMPLES_PER_WORD / 2;
  localparam int PAIRS2 = SAMPLES_PER_WORD / 4;
  localparam int SUM1_W = PRODUCT_W + 1;
  localparam int SUM2_W = PRODUCT_W + 2;
  localparam int SUM3_W = PRODUCT_W + 3;
  localparam int SUM_LOW_W = SUM3_W / 2;
  localparam int SLICES = 3;
  localparam int SLICE_W = ACC_W / SLICES;

  // Control runs in the cycle of its word and meets the products three cycles later
  localparam int NOW = CMD_LEAD - 1;
  localparam int NEXT = CMD_LEAD - 2;
  localparam int MASK_DELAY = PRODUCT_LATENCY;
  localparam int FIRST_DELAY = BOXCAR_LATENCY - 2;
  localparam int CLOSE_DELAY = BOXCAR_LATENCY - 1;

  // Largest magnitudes of a product and of a window sum
  localparam logic signed [PRODUCT_W:0] PRODUCT_LIMIT = (PRODUCT_W + 1)'(1) <<< 30;
  localparam logic signed [ACC_W-1:0] ACC_LIMIT = ACC_W'(1) <<< 46;

  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [SPAN_W-1:0]   span;
  } pending_t;

  typedef struct packed {
    logic [OFFSET_W-1:0] last;
    logic                truncated;
    logic                aborted;
    logic [SEQ_W-1:0]    seq;
  } close_info_t;

  typedef struct packed {
    logic [TAG_W-1:0]        word;
    close_info_t             info;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } closed_window_t;

  // Add in two halves and select the upper one by the carry between them, so no carry runs
  // the whole width. Synthesis built the plain adders of this tree as ripple chains, which
  // missed the clock.
  function automatic logic signed [SUM3_W-1:0] add_sums(input logic signed [SUM3_W-1:0] a,
                                                        input logic signed [SUM3_W-1:0] b);
    logic [SUM_LOW_W:0] low;
    logic [SUM3_W-SUM_LOW_W-1:0] high;
    logic [SUM3_W-SUM_LOW_W-1:0] high_carried;
    low = {1'b0, a[SUM_LOW_W-1:0]} + {1'b0, b[SUM_LOW_W-1:0]};
    high = a[SUM3_W-1:SUM_LOW_W] + b[SUM3_W-1:SUM_LOW_W];
    high_carried = a[SUM3_W-1:SUM_LOW_W] + b[SUM3_W-1:SUM_LOW_W] + 1'b1;
    return {low[SUM_LOW_W] ? high_carried : high, low[SUM_LOW_W-1:0]};
  endfunction

  if (FIRST_DELAY != PRODUCT_LATENCY + TREE_LEVELS) begin : g_budget_check
    $error("boxcar stages do not add up to BOXCAR_LATENCY");
  end

  // Command delay line
  logic pending_valid_r[CMD_LEAD];
  pending_t pending_r[CMD_LEAD];
  logic arrival_valid;
  pending_t arrival;

  // Window state
  logic [SEQ_W-1:0] seq_next_r;
  logic [SEQ_W-1:0] seq_next_nxt;
  logic [LANES-1:0] open_r;
  logic [LANES-1:0] open_nxt;
  logic [SPAN_WORDS_W-1:0] left_r[LANES];
  logic [SPAN_WORDS_W-1:0] left_nxt[LANES];
  logic [OFFSET_W-1:0] end_r[LANES];
  logic [OFFSET_W-1:0] end_nxt[LANES];
  logic [SEQ_W-1:0] lane_seq_r[LANES];
  logic [SEQ_W-1:0] lane_seq_nxt[LANES];
  logic cut_pending_r;
  logic overlap_r;

  // Word decisions
  logic [SEQ_W-1:0] seq_base;
  logic opening;
  logic new_lane;
  logic next_at_zero;
  logic [LANES-1:0] starting;
  logic [LANES-1:0] active;
  logic [LANES-1:0] natural;
  logic [LANES-1:0] cut_now;
  logic [LANES-1:0] cut_next;
  logic [LANES-1:0] carry;
  logic [LANES-1:0] abort;
  logic [LANES-1:0] close;
  logic [OFFSET_W-1:0] first_offset[LANES];
  logic [OFFSET_W-1:0] natural_last[LANES];
  logic [OFFSET_W-1:0] last_offset[LANES];
  logic [SAMPLES_PER_WORD-1:0] mask[LANES];
  close_info_t close_info[LANES];

  // Control pipeline
  logic [SAMPLES_PER_WORD-1:0] mask_pipe_r[MASK_DELAY][LANES];
  logic [LANES-1:0] first_pipe_r[FIRST_DELAY];
  logic [LANES-1:0] close_pipe_r[CLOSE_DELAY];
  close_info_t info_pipe_r[CLOSE_DELAY][LANES];
  logic [TAG_W-1:0] tag_pipe_r[CLOSE_DELAY];

  // Datapath
  logic signed [PRODUCT_W-1:0] product[PARTS][SAMPLES_PER_WORD];
  logic signed [SUM1_W-1:0] pair_sum[PARTS][PAIRS1];
  logic signed [SUM1_W-1:0] sum1_r[LANES][PARTS][PAIRS1];
  logic signed [SUM2_W-1:0] sum2_r[LANES][PARTS][PAIRS2];
  logic signed [SUM3_W-1:0] sum3_r[LANES][PARTS];
  logic [SLICES-1:0][SLICE_W-1:0] acc_slice_r[LANES][PARTS];
  logic [SLICES-2:0] acc_carry_r[LANES][PARTS];
  logic [SLICES-1:0][SLICE_W-1:0] addend[LANES][PARTS];
  logic [SLICES-1:0][SLICE_W-1:0] slice_sum[LANES][PARTS];
  logic [SLICES-2:0] slice_carry[LANES][PARTS];
  logic signed [ACC_W-1:0] acc[LANES][PARTS];
  logic [LANES-1:0] result_valid_r;
  closed_window_t result_r[LANES];

  // Precompute the span as the command arrives
  always_comb begin
    arrival_valid  = i_window_cmd.valid && i_running && !i_stop;
    arrival.offset = i_window_cmd.offset;
    arrival.span   = SPAN_W'(i_window_cmd.offset) + SPAN_W'(i_window_cmd.arg[WINDOW_LEN_W-1:0]);
  end

  // Delay commands to their word, and drop those after the stop word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CMD_LEAD; stage++) begin
        pending_valid_r[stage] <= 1'b0;
      end
    end else begin
      pending_valid_r[0] <= arrival_valid;
      for (int stage = 1; stage < CMD_LEAD; stage++) begin
        pending_valid_r[stage] <= pending_valid_r[stage-1] && !i_stop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_r[0] <= arrival;
    for (int stage = 1; stage < CMD_LEAD; stage++) begin
      pending_r[stage] <= pending_r[stage-1];
    end
  end

  // Decide the lanes for this word
  always_comb begin
    seq_base = i_start ? '0 : seq_next_r;
    opening = pending_valid_r[NOW];
    new_lane = seq_base[0];

    // A start on sample 0 of the next word cuts the open window at the end of this one, so look
    // one stage ahead. After the stop word that start never happens.
    next_at_zero = pending_valid_r[NEXT] && (pending_r[NEXT].offset == '0) && !i_stop;

    for (int lane = 0; lane < LANES; lane++) begin
      starting[lane] = opening && (new_lane == lane[0]);
      active[lane]   = starting[lane] || open_r[lane];

      if (starting[lane]) begin
        first_offset[lane] = pending_r[NOW].offset;
        natural[lane] = (pending_r[NOW].span[SPAN_W-1:OFFSET_W] == '0);
        natural_last[lane] = pending_r[NOW].span[OFFSET_W-1:0];
      end else begin
        first_offset[lane] = '0;
        natural[lane] = (left_r[lane] == '0);
        natural_last[lane] = end_r[lane];
      end

      cut_now[lane] = open_r[lane] && opening && !starting[lane]
          && (!natural[lane] || (natural_last[lane] >= pending_r[NOW].offset));
      carry[lane] = active[lane] && !natural[lane] && !cut_now[lane];
      cut_next[lane] = carry[lane] && next_at_zero;
      abort[lane] = carry[lane] && i_stop;
      open_nxt[lane] = carry[lane] && !next_at_zero && !i_stop;
      close[lane] = active[lane] && !open_nxt[lane];

      if (cut_now[lane]) begin
        last_offset[lane] = pending_r[NOW].offset - 1'b1;
      end else if (natural[lane]) begin
        last_offset[lane] = natural_last[lane];
      end else begin
        last_offset[lane] = LAST_OFFSET;
      end

      for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
        mask[lane][sample] = active[lane]
            && (OFFSET_W'(sample) >= first_offset[lane])
            && (OFFSET_W'(sample) <= last_offset[lane]);
      end

      close_info[lane].last = last_offset[lane];
      close_info[lane].truncated = cut_now[lane] || cut_next[lane];
      close_info[lane].aborted = abort[lane];
      close_info[lane].seq = starting[lane] ? seq_base : lane_seq_r[lane];
    end
  end

  // Advance the window state
  always_comb begin
    seq_next_nxt = seq_base + SEQ_W'(opening);
    for (int lane = 0; lane < LANES; lane++) begin
      if (starting[lane]) begin
        left_nxt[lane] = pending_r[NOW].span[SPAN_W-1:OFFSET_W] - 1'b1;
        end_nxt[lane] = pending_r[NOW].span[OFFSET_W-1:0];
        lane_seq_nxt[lane] = seq_base;
      end else begin
        left_nxt[lane] = left_r[lane] - 1'b1;
        end_nxt[lane] = end_r[lane];
        lane_seq_nxt[lane] = lane_seq_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r <= '0;
      open_r <= '0;
      cut_pending_r <= 1'b0;
      overlap_r <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        left_r[lane] <= '0;
        end_r[lane] <= '0;
        lane_seq_r[lane] <= '0;
      end
    end else begin
      seq_next_r <= seq_next_nxt;
      open_r <= open_nxt;
      cut_pending_r <= |cut_next;

      // Count a truncation against the start that caused it, so two in one word pulse apart
      overlap_r <= (|cut_now) || cut_pending_r;

      for (int lane = 0; lane < LANES; lane++) begin
        left_r[lane] <= left_nxt[lane];
        end_r[lane] <= end_nxt[lane];
        lane_seq_r[lane] <= lane_seq_nxt[lane];
      end
    end
  end

  // Carry the decisions to the products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MASK_DELAY; stage++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          mask_pipe_r[stage][lane] <= '0;
        end
      end
      for (int stage = 0; stage < FIRST_DELAY; stage++) begin
        first_pipe_r[stage] <= '0;
      end
      for (int stage = 0; stage < CLOSE_DELAY; stage++) begin
        close_pipe_r[stage] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        mask_pipe_r[0][lane] <= mask[lane];
      end
      first_pipe_r[0] <= starting;
      close_pipe_r[0] <= close;
      for (int stage = 1; stage < MASK_DELAY; stage++) begin
        mask_pipe_r[stage] <= mask_pipe_r[stage-1];
      end
      for (int stage = 1; stage < FIRST_DELAY; stage++) begin
        first_pipe_r[stage] <= first_pipe_r[stage-1];
      end
      for (int stage = 1; stage < CLOSE_DELAY; stage++) begin
        close_pipe_r[stage] <= close_pipe_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    info_pipe_r[0] <= close_info;
    tag_pipe_r[0]  <= i_word[TAG_W-1:0];
    for (int stage = 1; stage < CLOSE_DELAY; stage++) begin
      info_pipe_r[stage] <= info_pipe_r[stage-1];
      tag_pipe_r[stage]  <= tag_pipe_r[stage-1];
    end
  end

  // Add each pair of products once for both lanes
  always_comb begin
    for (int sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      product[PART_I][sample] = $signed(i_prod_i[sample]);
      product[PART_Q][sample] = $signed(i_prod_q[sample]);
    end
    for (int part = 0; part < PARTS; part++) begin
      for (int pair = 0; pair < PAIRS1; pair++) begin
        pair_sum[part][pair] =
            SUM1_W'(add_sums(SUM3_W'(product[part][2*pair]), SUM3_W'(product[part][2*pair+1])));
      end
    end
  end

  // Sum pairs, one level a stage, with each lane's mask applied after the first add, so the
  // mask fan-out does not delay the carry chain
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int pair = 0; pair < PAIRS1; pair++) begin
          unique case (mask_pipe_r[MASK_DELAY-1][lane][2*pair+:2])
            2'b11:   sum1_r[lane][part][pair] <= pair_sum[part][pair];
            2'b01:   sum1_r[lane][part][pair] <= SUM1_W'(product[part][2*pair]);
            2'b10:   sum1_r[lane][part][pair] <= SUM1_W'(product[part][2*pair+1]);
            default: sum1_r[lane][part][pair] <= '0;
          endcase
        end
        for (int pair = 0; pair < PAIRS2; pair++) begin
          sum2_r[lane][part][pair] <= SUM2_W'(
              add_sums(SUM3_W'(sum1_r[lane][part][2*pair]), SUM3_W'(sum1_r[lane][part][2*pair+1])));
        end
        sum3_r[lane][part] <= add_sums(
            SUM3_W'(sum2_r[lane][part][0]), SUM3_W'(sum2_r[lane][part][1])
        );
      end
    end
  end

  // Accumulate in slices, restarting on the first word of a window. The carry out of a
  // slice enters the next one a cycle later, so no carry runs more than a slice in a cycle,
  // and the sum takes the carries still pending on its way to the result.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        logic [SLICES-1:0] carry_in;
        logic [SLICES-1:0][SLICE_W-1:0] pending;
        addend[lane][part] = ACC_W'(sum3_r[lane][part]);
        carry_in = {acc_carry_r[lane][part], 1'b0};
        for (int slice = 0; slice < SLICES - 1; slice++) begin
          {slice_carry[lane][part][slice], slice_sum[lane][part][slice]} =
              (SLICE_W + 1)'(acc_slice_r[lane][part][slice]) +
              (SLICE_W + 1)'(addend[lane][part][slice]) + (SLICE_W + 1)'(carry_in[slice]);
        end
        slice_sum[lane][part][SLICES-1] = acc_slice_r[lane][part][SLICES-1] +
            addend[lane][part][SLICES-1] + SLICE_W'(carry_in[SLICES-1]);

        pending = '0;
        for (int slice = 1; slice < SLICES; slice++) begin
          pending[slice] = SLICE_W'(carry_in[slice]);
        end
        acc[lane][part] = acc_slice_r[lane][part] + pending;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        if (first_pipe_r[FIRST_DELAY-1][lane]) begin
          acc_slice_r[lane][part] <= addend[lane][part];
          acc_carry_r[lane][part] <= '0;
        end else begin
          acc_slice_r[lane][part] <= slice_sum[lane][part];
          acc_carry_r[lane][part] <= slice_carry[lane][part];
        end
      end
    end
  end

  // Register the results of closing windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= '0;
    end else begin
      result_valid_r <= close_pipe_r[CLOSE_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      result_r[lane].word <= tag_pipe_r[CLOSE_DELAY-1];
      result_r[lane].info <= info_pipe_r[CLOSE_DELAY-1][lane];
      result_r[lane].i <= acc[lane][PART_I];
      result_r[lane].q <= acc[lane][PART_Q];
    end
  end

  // Leave the state and leak bits to the discriminator
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_result[lane].valid = result_valid_r[lane];
      o_result[lane].word = result_r[lane].word;
      o_result[lane].offset = result_r[lane].info.last;
      o_result[lane].seq = result_r[lane].info.seq;
      o_result[lane].truncated = result_r[lane].info.truncated;
      o_result[lane].aborted = result_r[lane].info.aborted;
      o_result[lane].state = 1'b0;
      o_result[lane].leak = 1'b0;
      o_result[lane].i = result_r[lane].i;
      o_result[lane].q = result_r[lane].q;
    end
  end

  assign o_overlap = overlap_r;

  // A new window never lands on an open lane
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opening |-> !open_r[new_lane]);

  // At most one window runs across a word boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open_r[0] && open_r[1]));

  // A run starts with every lane closed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> open_r == '0);

  // Two closes in one word belong to the old window and the one starting after it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close[0] && close[1] |->
      (starting[0] && !starting[1] && (first_offset[0] > last_offset[1]))
      || (starting[1] && !starting[0] && (first_offset[1] > last_offset[0])));

  // Every close gives one result, BOXCAR_LATENCY cycles after its word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close[lane] |-> ##BOXCAR_LATENCY result_valid_r[lane]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r[lane] |-> $past(
        close[lane], BOXCAR_LATENCY
    ));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r[lane] |->
        (result_r[lane].word == TAG_W'(i_word - WORD_COUNT_W'(BOXCAR_LATENCY))));

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r[lane] |->
        (result_r[lane].i <= ACC_LIMIT) && (result_r[lane].i >= -ACC_LIMIT)
        && (result_r[lane].q <= ACC_LIMIT) && (result_r[lane].q >= -ACC_LIMIT));

    for (genvar sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin : g_sample_checks
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mask_pipe_r[MASK_DELAY-1][lane][sample] |->
          ((PRODUCT_W + 1)'(product[PART_I][sample]) <= PRODUCT_LIMIT)
          && ((PRODUCT_W + 1)'(product[PART_I][sample]) >= -PRODUCT_LIMIT)
          && ((PRODUCT_W + 1)'(product[PART_Q][sample]) <= PRODUCT_LIMIT)
          && ((PRODUCT_W + 1)'(product[PART_Q][sample]) >= -PRODUCT_LIMIT));
    end
  end

`ifndef SYNTHESIS
  // Count windows opened and results given, for the checks alone
  logic [31:0] opened_count_r;
  logic [31:0] result_count_r;
  logic signed [TAG_W-1:0] command_lead;

  assign command_lead = tag_diff(i_window_cmd.word, i_word[TAG_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_count_r <= '0;
      result_count_r <= '0;
    end else begin
      opened_count_r <= opened_count_r + 32'(opening);
      result_count_r <= result_count_r + 32'(result_valid_r[0]) + 32'(result_valid_r[1]);
    end
  end

  // Commands arrive CMD_LEAD cycles ahead, one a word, only while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_cmd.valid |-> i_running && !i_stop && (command_lead == TAG_W'(CMD_LEAD)));

  // Every opened window has given its result once the stop word has drained
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_count_r <= opened_count_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_stop, BOXCAR_LATENCY + 1
  ) |-> (opened_count_r == result_count_r));
`endif

endmodule
