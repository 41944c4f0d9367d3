// Decoder round assembly

module etq_dec_rounds
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 7,
    localparam int N_DATA   = D * D,
    localparam int N_STAB   = (D * D - 1) / 2,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_session_start,
    input  logic                                   i_running,
    input  logic                                   i_basis,
    input  logic [        ROUND_W-1:0]             i_n_rounds,
    input  logic [ROUND_TIMEOUT_W-1:0]             i_round_timeout,
    // Records by qubit
    input  logic [       N_QUBITS-1:0]             i_qubit_valid,
    input  logic [       N_QUBITS-1:0][ SEQ_W-1:0] i_qubit_offset,
    input  logic [       N_QUBITS-1:0]             i_qubit_state,
    input  logic [       N_QUBITS-1:0]             i_qubit_aborted,
    // Detector rows by type
    output logic [        N_TYPES-1:0]             o_row_valid,
    input  logic [        N_TYPES-1:0]             i_row_ready,
    output logic [        N_TYPES-1:0][N_STAB-1:0] o_row_defects,
    output logic [        N_TYPES-1:0]             o_row_last,
    output logic [        N_TYPES-1:0]             o_type_empty,
    // Round and data state
    output logic [        ROUND_W-1:0]             o_rounds_done,
    output logic                                   o_data_valid,
    output logic [         N_DATA-1:0]             o_data_bits,
    // Events
    output logic                                   o_backlog,
    output logic                                   o_timeout,
    output logic [        EVENT_W-1:0]             o_count_stale,
    output logic [        EVENT_W-1:0]             o_count_early,
    output logic [        EVENT_W-1:0]             o_count_duplicate,
    output logic [        EVENT_W-1:0]             o_count_missing
);

  localparam int N_ANC = 2 * N_STAB;
  localparam int POS_W = ROUND_SLOT_W;
  localparam int LAST_POS = ROUND_SLOTS - 1;
  localparam int ROW_W = N_STAB + 1;
  localparam int FIFO_DEPTH = 2 * D;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int MISSING_W = 3;
  localparam int N_EVENTS = N_ANC + N_DATA;

  // Record of an ancilla against one value of the oldest incomplete round
  typedef enum logic [1:0] {
    KIND_IGNORE = 2'd0,
    KIND_STALE  = 2'd1,
    KIND_EARLY  = 2'd2,
    KIND_WINDOW = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e            kind;
    logic [POS_W-1:0] pos;
  } class_t;

  // Judge a record by its distance from the oldest incomplete round. The round number is
  // R0 + delta, so it is negative exactly when R0 is below 2^15 and the offset lies in
  // R0 + 2^15 .. 2^16 - 1, and it is at or past N_ROUNDS when delta reaches the rounds left.
  function automatic class_t classify(input logic [SEQ_W-1:0] offset, input logic [ROUND_W-1:0] r0,
                                      input logic [ROUND_W-1:0] remaining, input logic bounded);
    logic   [SEQ_W-1:0] delta;
    logic               before_first;
    logic               after_last;
    class_t             result;
    delta = offset - r0[SEQ_W-1:0];
    before_first = r0[ROUND_W-1:SEQ_W-1] == '0 && offset[SEQ_W-1] &&
        offset[SEQ_W-2:0] >= r0[SEQ_W-2:0];
    after_last = bounded && !delta[SEQ_W-1] && remaining[ROUND_W-1:SEQ_W-1] == '0 &&
        delta[SEQ_W-2:0] >= remaining[SEQ_W-2:0];
    result.pos = delta[POS_W-1:0];
    if (before_first || after_last) result.kind = KIND_IGNORE;
    else if (delta[SEQ_W-1]) result.kind = KIND_STALE;
    else if (delta > SEQ_W'(LAST_POS)) result.kind = KIND_EARLY;
    else result.kind = KIND_WINDOW;
    return result;
  endfunction

  // Stabilizer supports of both types, for the final row
  typedef logic [N_STAB-1:0][N_DATA-1:0] supports_t;

  function automatic supports_t supports(input int stab_type);
    supports_t result;
    for (int k = 0; k < N_STAB; k++) result[k] = N_DATA'(stab_support(D, stab_type, k));
    return result;
  endfunction

  localparam supports_t SUPPORT_X = supports(TYPE_X);
  localparam supports_t SUPPORT_Z = supports(TYPE_Z);

  // Session settings
  logic   [                1:0]                      opening_r;
  logic                                              fresh;
  logic                                              bounded_r;
  logic                                              single_r;
  logic                                              timeout_on_r;
  logic   [ROUND_TIMEOUT_W-1:0]                      timeout_r;

  // Oldest incomplete round and the rounds in assembly, position 0 holding R0
  logic   [        ROUND_W-1:0]                      r0_r;
  logic   [        ROUND_W-1:0]                      r0_inc_r;
  logic   [        ROUND_W-1:0]                      remaining_r;
  logic   [        ROUND_W-1:0]                      remaining_dec_r;
  logic                                              first_r;
  logic                                              advanced_r;
  logic   [    ROUND_SLOTS-1:0][          N_ANC-1:0] have_r;
  logic   [    ROUND_SLOTS-1:0][          N_ANC-1:0] bits_r;
  logic   [          N_ANC-1:0]                      prev_r;
  logic   [    ROUND_SLOTS-1:0]                      started_r;
  logic   [    ROUND_SLOTS-1:0][ROUND_TIMEOUT_W-1:0] timer_r;
  logic   [    ROUND_SLOTS-1:0]                      expired_r;

  // Classified records
  class_t [          N_ANC-1:0][                1:0] class_r;
  logic   [          N_ANC-1:0]                      state_r;
  logic   [          N_ANC-1:0]                      aborted_r;

  // Placement
  logic   [          N_ANC-1:0]                      place;
  logic   [          N_ANC-1:0]                      stale;
  logic   [          N_ANC-1:0]                      early;
  logic   [          N_ANC-1:0]                      duplicate;
  logic   [          N_ANC-1:0][      MISSING_W-1:0] missing;
  logic   [    ROUND_SLOTS-1:0][          N_ANC-1:0] reach;
  logic   [    ROUND_SLOTS-1:0][          N_ANC-1:0] have_upd;
  logic   [    ROUND_SLOTS-1:0][          N_ANC-1:0] bits_upd;
  logic   [          N_ANC-1:0]                      fill;
  logic   [          N_ANC-1:0]                      completed;
  logic   [    ROUND_SLOTS-1:0]                      start;
  logic                                              expire;
  logic   [          N_ANC-1:0][                1:0] window;
  logic   [                1:0]                      all_in;
  logic                                              advance;
  logic                                              rounds_over;

  // Completed round and rows
  logic                                              comp_valid_r;
  logic   [          N_ANC-1:0]                      comp_defects_r;
  logic                                              comp_first_r;
  logic                                              comp_last_r;
  logic                                              final_sent_r;
  logic                                              final_due;
  logic   [         N_STAB-1:0]                      final_defects;
  logic   [        N_TYPES-1:0]                      push_want;
  logic   [        N_TYPES-1:0]                      push;
  logic   [        N_TYPES-1:0]                      fifo_ready;
  logic   [        N_TYPES-1:0][          ROW_W-1:0] push_row;
  logic   [        N_TYPES-1:0][          ROW_W-1:0] pop_row;
  logic                                              blocked;
  logic                                              backlog_r;
  logic                                              halt;
  logic                                              halted_r;
  logic                                              round_fill_r;

  // Data buffer and events
  logic                                              data_timeout;
  logic   [         N_DATA-1:0]                      data_stale;
  logic   [         N_DATA-1:0]                      data_duplicate;
  logic   [         N_DATA-1:0]                      data_missing;
  logic   [          N_ANC-1:0]                      stale_r;
  logic   [          N_ANC-1:0]                      early_r;
  logic   [          N_ANC-1:0]                      duplicate_r;
  logic   [          N_ANC-1:0][      MISSING_W-1:0] missing_r;
  logic   [       N_EVENTS-1:0]                      stale_events;
  logic   [       N_EVENTS-1:0]                      duplicate_events;
  logic   [       N_EVENTS-1:0][      MISSING_W-1:0] missing_events;

  // Latch the session settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounded_r    <= 1'b0;
      single_r     <= 1'b0;
      timeout_on_r <= 1'b0;
      timeout_r    <= '0;
    end else if (i_session_start) begin
      bounded_r    <= i_n_rounds != '0;
      single_r     <= i_n_rounds == ROUND_W'(1);
      timeout_on_r <= i_round_timeout != '0;
      timeout_r    <= i_round_timeout;
    end
  end

  // Drop the records still in the intake when a session starts. The intake marks only
  // records taken in a session, so every record after them is processed, also after STOP.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) opening_r <= '0;
    else opening_r <= {opening_r[0], i_session_start};
  end

  assign fresh = !i_session_start && opening_r == '0 && !halted_r;

  // Classify each ancilla record for R0 as it is and for R0 one higher. The oldest round
  // advances at most once a cycle, so the next stage picks the right one by the advance.
  for (genvar a = 0; a < N_ANC; a++) begin : g_classify
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) class_r[a] <= '0;
      else if (!i_qubit_valid[N_DATA+a] || !fresh) class_r[a] <= '0;
      else begin
        class_r[a][0] <= classify(i_qubit_offset[N_DATA+a], r0_r, remaining_r, bounded_r);
        class_r[a][1] <= classify(i_qubit_offset[N_DATA+a], r0_inc_r, remaining_dec_r, bounded_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    state_r   <= i_qubit_state[N_QUBITS-1:N_DATA];
    aborted_r <= i_qubit_aborted[N_QUBITS-1:N_DATA];
  end

  // Place each record and fill the missing rounds before it
  always_comb begin
    for (int a = 0; a < N_ANC; a++) begin
      class_t cls;
      logic   in_window;
      logic   chain;
      cls = advanced_r ? class_r[a][1] : class_r[a][0];
      in_window = cls.kind == KIND_WINDOW;
      stale[a] = cls.kind == KIND_STALE;
      early[a] = cls.kind == KIND_EARLY;
      duplicate[a] = in_window && have_r[cls.pos][a];
      place[a] = in_window && !have_r[cls.pos][a];
      missing[a] = MISSING_W'(place[a] && aborted_r[a]);
      chain = prev_r[a];
      for (int j = 0; j < ROUND_SLOTS; j++) begin
        logic below;
        logic at;
        below = place[a] && POS_W'(j) < cls.pos;
        at = place[a] && POS_W'(j) == cls.pos;
        reach[j][a] = below || at;
        have_upd[j][a] = have_r[j][a] || below || at;
        if (have_r[j][a]) bits_upd[j][a] = bits_r[j][a];
        else if (at && !aborted_r[a]) bits_upd[j][a] = state_r[a];
        else if (below || at) bits_upd[j][a] = chain;
        else bits_upd[j][a] = bits_r[j][a];
        if (below && !have_r[j][a]) missing[a] = missing[a] + 1'b1;
        chain = bits_upd[j][a];
      end
    end
  end

  // Start the timers of the rounds up to the latest placed
  for (genvar j = 0; j < ROUND_SLOTS; j++) begin : g_start
    assign start[j] = |reach[j];
  end

  // Complete R0 in the cycle its last bit is placed, or fill it at its timeout. The next
  // records are then judged against the new R0, so the AND is not registered. An ancilla's
  // bits are in for a prefix of the rounds, so any record placed fills R0, and the AND is
  // formed for both values of R0 ahead of the advance. Each timer keeps its expiry in a
  // register of its own, set as it steps from one to zero, to keep the compare off this path.
  for (genvar a = 0; a < N_ANC; a++) begin : g_window
    assign window[a][0] = class_r[a][0].kind == KIND_WINDOW;
    assign window[a][1] = class_r[a][1].kind == KIND_WINDOW;
  end

  for (genvar h = 0; h < 2; h++) begin : g_all_in
    logic [N_ANC-1:0] in_r0;
    for (genvar a = 0; a < N_ANC; a++) begin : g_ancilla
      assign in_r0[a] = have_r[0][a] || window[a][h];
    end
    assign all_in[h] = &in_r0;
  end

  // Fill nothing in the first cycle of a session, whose timers are still the last session's
  assign expire = i_running && !i_session_start && timeout_on_r && expired_r[0] && !halt;
  assign advance = ((advanced_r ? all_in[1] : all_in[0]) || expire) && !halt;
  assign fill = {N_ANC{expire}} & ~have_upd[0];
  assign completed = (bits_upd[0] & ~fill) | (prev_r & fill);
  assign rounds_over = advance && bounded_r && remaining_r == ROUND_W'(1);

  // Move the rounds down by one position on each completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) begin
      r0_r            <= '0;
      r0_inc_r        <= ROUND_W'(1);
      remaining_r     <= i_rst_n ? i_n_rounds : '0;
      remaining_dec_r <= i_n_rounds - 1'b1;
      first_r         <= 1'b1;
      advanced_r      <= 1'b0;
      have_r          <= '0;
      bits_r          <= '0;
      prev_r          <= '0;
      started_r       <= '0;
      timer_r         <= '0;
      expired_r       <= '0;
    end else begin
      advanced_r <= advance;
      if (advance) begin
        r0_r            <= r0_inc_r;
        r0_inc_r        <= r0_inc_r + 1'b1;
        remaining_r     <= remaining_dec_r;
        remaining_dec_r <= remaining_dec_r - 1'b1;
        first_r         <= 1'b0;
        prev_r          <= completed;
      end
      for (int j = 0; j < ROUND_SLOTS; j++) begin
        logic [ROUND_TIMEOUT_W-1:0] timer;
        logic                       began;
        logic                       expired;
        began   = started_r[j] || start[j];
        expired = started_r[j] && (expired_r[j] || timer_r[j] == ROUND_TIMEOUT_W'(1));
        if (start[j] && !started_r[j]) timer = timeout_r;
        else if (started_r[j] && !expired_r[j]) timer = timer_r[j] - 1'b1;
        else timer = timer_r[j];
        if (!advance) begin
          have_r[j]    <= have_upd[j];
          bits_r[j]    <= bits_upd[j];
          started_r[j] <= began;
          timer_r[j]   <= timer;
          expired_r[j] <= expired;
        end else if (j > 0) begin
          have_r[j-1]    <= have_upd[j];
          bits_r[j-1]    <= bits_upd[j];
          started_r[j-1] <= began;
          timer_r[j-1]   <= timer;
          expired_r[j-1] <= expired;
        end
      end
      if (advance) begin
        have_r[LAST_POS]    <= '0;
        bits_r[LAST_POS]    <= '0;
        started_r[LAST_POS] <= 1'b0;
        timer_r[LAST_POS]   <= '0;
        expired_r[LAST_POS] <= 1'b0;
      end
    end
  end

  // Hand the completed round to the row stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) comp_valid_r <= 1'b0;
    else comp_valid_r <= advance;
  end

  always_ff @(posedge i_clk) begin
    comp_defects_r <= completed ^ prev_r;
    comp_first_r   <= first_r;
    comp_last_r    <= bounded_r && remaining_r == ROUND_W'(1);
  end

  // Form the final row from the data bits and the last round
  for (genvar k = 0; k < N_STAB; k++) begin : g_final
    logic parity_x;
    logic parity_z;
    assign parity_x = ^(o_data_bits & SUPPORT_X[k]);
    assign parity_z = ^(o_data_bits & SUPPORT_Z[k]);
    assign final_defects[k] = i_basis ? parity_z ^ prev_r[N_STAB+k] : parity_x ^ prev_r[k];
  end

  assign final_due = i_running && bounded_r && remaining_r == '0 && o_data_valid &&
      !final_sent_r && !comp_valid_r && !halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) final_sent_r <= 1'b0;
    else if (final_due) final_sent_r <= 1'b1;
  end

  // Push the rows, or drop them all with BACKLOG when a FIFO that takes one is full
  for (genvar t = 0; t < N_TYPES; t++) begin : g_push
    logic is_basis;
    assign is_basis = i_basis == 1'(t);
    assign push_want[t] = (comp_valid_r && (is_basis || !comp_first_r)) || (final_due && is_basis);
    assign push_row[t] = comp_valid_r ?
        {comp_last_r && !is_basis, comp_defects_r[t*N_STAB+:N_STAB]} : {1'b1, final_defects};
  end

  assign blocked = |(push_want & ~fifo_ready);
  assign push = blocked ? '0 : push_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) backlog_r <= 1'b0;
    else backlog_r <= blocked;
  end

  // Freeze the rounds at BACKLOG until the next START. The session ends with the round
  // that found the FIFO full, so no later round may complete, push rows or count events
  // while the stop reaches the intake.
  assign halt = blocked || halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) halted_r <= 1'b0;
    else if (blocked) halted_r <= 1'b1;
  end

  // Detector-row FIFOs
  for (genvar t = 0; t < N_TYPES; t++) begin : g_fifo
    logic [FIFO_LEVEL_W-1:0] level;

    etq_dec_fifo #(
        .WIDTH(ROW_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (i_session_start),
        .i_in_valid (push[t]),
        .o_in_ready (fifo_ready[t]),
        .i_in_data  (push_row[t]),
        .o_out_valid(o_row_valid[t]),
        .i_out_ready(i_row_ready[t]),
        .o_out_data (pop_row[t]),
        .o_level    (level)
    );

    assign o_row_defects[t] = pop_row[t][N_STAB-1:0];
    assign o_row_last[t] = pop_row[t][N_STAB];

    // A type without rows is done with the last round
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_session_start) o_type_empty[t] <= 1'b0;
      else o_type_empty[t] <= i_basis != 1'(t) && single_r && remaining_r == '0;
    end
  end

  assign o_rounds_done = r0_r;
  assign o_backlog = backlog_r;

  // Data-qubit buffer
  etq_dec_data #(
      .N_DATA(N_DATA)
  ) u_data (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_session_start),
      .i_running       (i_running),
      .i_bounded       (bounded_r),
      .i_timeout_on    (timeout_on_r),
      .i_round_timeout (timeout_r),
      .i_rounds_over   (rounds_over),
      .i_record_valid  (i_qubit_valid[N_DATA-1:0] & {N_DATA{fresh}}),
      .i_record_offset (i_qubit_offset[N_DATA-1:0]),
      .i_record_state  (i_qubit_state[N_DATA-1:0]),
      .i_record_aborted(i_qubit_aborted[N_DATA-1:0]),
      .o_valid         (o_data_valid),
      .o_bits          (o_data_bits),
      .o_stale         (data_stale),
      .o_duplicate     (data_duplicate),
      .o_missing       (data_missing),
      .o_timeout       (data_timeout)
  );

  // Register the ancilla events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r      <= '0;
      early_r      <= '0;
      duplicate_r  <= '0;
      missing_r    <= '0;
      round_fill_r <= 1'b0;
    end else begin
      stale_r      <= stale;
      early_r      <= early;
      duplicate_r  <= duplicate;
      round_fill_r <= |fill;
      for (int a = 0; a < N_ANC; a++) missing_r[a] <= missing[a] + MISSING_W'(fill[a]);
    end
  end

  assign o_timeout = (round_fill_r || data_timeout) && !halted_r;

  // Count the events of each cycle
  for (genvar e = 0; e < N_EVENTS; e++) begin : g_events
    if (e < N_ANC) begin : g_ancilla
      assign stale_events[e] = stale_r[e] && !halted_r;
      assign duplicate_events[e] = duplicate_r[e] && !halted_r;
      assign missing_events[e] = halted_r ? '0 : missing_r[e];
    end else begin : g_data
      assign stale_events[e] = data_stale[e-N_ANC] && !halted_r;
      assign duplicate_events[e] = data_duplicate[e-N_ANC] && !halted_r;
      assign missing_events[e] = MISSING_W'(data_missing[e-N_ANC] && !halted_r);
    end
  end

  etq_dec_count #(
      .N_IN (N_EVENTS),
      .IN_W (1),
      .OUT_W(EVENT_W)
  ) u_count_stale (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(stale_events),
      .o_sum   (o_count_stale)
  );

  etq_dec_count #(
      .N_IN (N_ANC),
      .IN_W (1),
      .OUT_W(EVENT_W)
  ) u_count_early (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(early_r & ~{N_ANC{halted_r}}),
      .o_sum   (o_count_early)
  );

  etq_dec_count #(
      .N_IN (N_EVENTS),
      .IN_W (1),
      .OUT_W(EVENT_W)
  ) u_count_duplicate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(duplicate_events),
      .o_sum   (o_count_duplicate)
  );

  etq_dec_count #(
      .N_IN (N_EVENTS),
      .IN_W (MISSING_W),
      .OUT_W(EVENT_W)
  ) u_count_missing (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(missing_events),
      .o_sum   (o_count_missing)
  );

  // Rounds complete in order, one at a time
  a_rounds_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_session_start |=> r0_r == $past(
      r0_r
  ) || r0_r == $past(
      r0_r
  ) + 1'b1);

  a_complete_round_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> &(have_upd[0] | fill));

  a_no_round_past_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance |-> !bounded_r || remaining_r != '0);

  // The round that finds a FIFO full is the last to complete before the next START
  a_last_round_at_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt |-> !advance && push == '0);

  // A bit, once in, stays until its round moves on
  for (genvar j = 0; j < ROUND_SLOTS; j++) begin : g_check_slot
    a_bit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !i_session_start && !advance |=> (have_r[j] & $past(
        have_r[j]
    )) == $past(
        have_r[j]
    ));

    if (j > 0) begin : g_prefix
      a_bits_in_prefix :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (have_r[j] & ~have_r[j-1]) == '0);
    end

    a_missing_bits_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (bits_r[j] & ~have_r[j]) == '0);
  end

  // Rows wait for the engine, and a full FIFO is never pushed
  for (genvar t = 0; t < N_TYPES; t++) begin : g_check_type
    a_row_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_row_valid[t] && !i_row_ready[t] && !i_session_start |=>
        o_row_valid[t] && $stable(
        o_row_defects[t]
    ) && $stable(
        o_row_last[t]
    ));

    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[t] |-> int'(g_fifo[t].level) < FIFO_DEPTH);
  end

endmodule
