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
  localparam int STEP_W = $clog2(ROUND_SLOTS + 1);
  localparam int REACH = 2 * ROUND_SLOTS;
  localparam int DIST_W = $clog2(REACH);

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

  // Record of an ancilla as registered, for every advance that R0 can make before placement.
  // A distance of 0 to 7 covers the four slots after an advance of up to four. A distance
  // of 2^15 + i reads as 2^15 - i rounds back until R0 passes i, then as round R0 + 2^15 + i.
  typedef struct packed {
    kind_e             kind;
    logic              in_reach;
    logic [DIST_W-1:0] distance;
    logic              wrap;
    logic              wrap_ignore;
  } record_class_t;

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

  // Judge a registered record for the advance of the cycle before
  function automatic class_t judge(input record_class_t record, input logic [STEP_W-1:0] step);
    logic   [DIST_W:0] rel;
    class_t            result;
    rel        = {1'b0, record.distance} - (DIST_W + 1)'(step);
    result.pos = rel[POS_W-1:0];
    if (record.in_reach) begin
      if (rel[DIST_W]) result.kind = KIND_STALE;
      else if (rel[DIST_W-1:POS_W] != '0) result.kind = KIND_EARLY;
      else result.kind = KIND_WINDOW;
    end else if (record.wrap && step > STEP_W'(record.distance[POS_W-1:0])) begin
      result.kind = record.wrap_ignore ? KIND_IGNORE : KIND_EARLY;
    end else begin
      result.kind = record.kind;
    end
    return result;
  endfunction

  // Tell whether a record reaches a slot after an advance, which places or fills its bit there
  function automatic logic reaches(input logic in_reach, input logic [DIST_W-1:0] distance,
                                   input int step, input int slot);
    return in_reach && int'(distance) >= step + slot && int'(distance) <= step + LAST_POS;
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
  logic          [                1:0]                                 opening_r;
  logic                                                                fresh;
  logic                                                                bounded_r;
  logic                                                                basis_r;
  logic                                                                single_r;
  logic                                                                timeout_on_r;
  logic          [ROUND_TIMEOUT_W-1:0]                                 timeout_r;

  // Oldest incomplete round and the rounds in assembly, position 0 holding R0
  logic          [        ROUND_W-1:0]                                 r0_r;
  logic          [        ROUND_W-1:0]                                 remaining_r;
  logic                                                                first_r;
  logic          [         STEP_W-1:0]                                 advanced_r;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            have_r;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            bits_r;
  logic          [          N_ANC-1:0]                                 prev_r;
  logic          [    ROUND_SLOTS-1:0]                                 started_r;
  logic          [    ROUND_SLOTS-1:0][ROUND_TIMEOUT_W-1:0]            timer_r;
  logic          [    ROUND_SLOTS-1:0]                                 expired_r;
  logic          [    ROUND_SLOTS-1:0]                                 wrap_past_last;
  logic          [      ROUND_SLOTS:1][        ROUND_W-1:0]            r0_step;
  logic          [      ROUND_SLOTS:1][        ROUND_W-1:0]            remaining_step;
  logic          [      ROUND_SLOTS:1]                                 last_step;

  // Classified records
  record_class_t [          N_ANC-1:0]                                 class_r;
  logic          [          N_ANC-1:0]                                 state_r;
  logic          [          N_ANC-1:0]                                 aborted_r;

  // Placement
  logic          [          N_ANC-1:0]                                 place;
  logic          [          N_ANC-1:0]                                 stale;
  logic          [          N_ANC-1:0]                                 early;
  logic          [          N_ANC-1:0]                                 duplicate;
  logic          [          N_ANC-1:0][      MISSING_W-1:0]            missing;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            reach;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            have_upd;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            bits_upd;
  logic          [          N_ANC-1:0]                                 fill;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            completed;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            defects;
  logic          [    ROUND_SLOTS-1:0]                                 start;
  logic          [    ROUND_SLOTS-1:0]                                 began;
  logic          [    ROUND_SLOTS-1:0][ROUND_TIMEOUT_W-1:0]            timer_upd;
  logic          [    ROUND_SLOTS-1:0]                                 expired_upd;
  logic                                                                expire;
  logic          [      ROUND_SLOTS:0][    ROUND_SLOTS-1:0]            full_after;
  logic          [    ROUND_SLOTS-1:0]                                 full;
  logic          [    ROUND_SLOTS-1:1]                                 room;
  logic          [    ROUND_SLOTS-1:0]                                 advancing;
  logic          [         STEP_W-1:0]                                 advance;
  logic                                                                rounds_over;

  // Next state of the rounds in assembly
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            have_nxt;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            bits_nxt;
  logic          [    ROUND_SLOTS-1:0]                                 started_nxt;
  logic          [    ROUND_SLOTS-1:0][ROUND_TIMEOUT_W-1:0]            timer_nxt;
  logic          [    ROUND_SLOTS-1:0]                                 expired_nxt;

  // Completed rounds and rows
  logic          [         STEP_W-1:0]                                 comp_count_r;
  logic          [    ROUND_SLOTS-1:0][          N_ANC-1:0]            comp_defects_r;
  logic                                                                comp_first_r;
  logic                                                                comp_last_r;
  logic                                                                final_sent_r;
  logic                                                                final_due;
  logic          [         N_STAB-1:0]                                 final_defects;
  logic          [        N_TYPES-1:0][         STEP_W-1:0]            comp_rows;
  logic          [        N_TYPES-1:0][         STEP_W-1:0]            rows_want;
  logic          [        N_TYPES-1:0]                                 last_row_want;
  logic          [        N_TYPES-1:0]                                 type_blocked;
  logic          [        N_TYPES-1:0][         STEP_W-1:0]            push_count;
  logic          [        N_TYPES-1:0][    ROUND_SLOTS-1:0][ROW_W-1:0] push_rows;
  logic          [        N_TYPES-1:0][          ROW_W-1:0]            pop_row;
  logic          [        N_TYPES-1:0][   FIFO_LEVEL_W-1:0]            fifo_level;
  logic          [        N_TYPES-1:0][   FIFO_LEVEL_W-1:0]            fifo_free;
  logic                                                                blocked;
  logic                                                                backlog_r;
  logic                                                                halt;
  logic                                                                halted_r;
  logic                                                                round_fill_r;

  // Data buffer and events
  logic                                                                data_timeout;
  logic          [         N_DATA-1:0]                                 data_stale;
  logic          [         N_DATA-1:0]                                 data_duplicate;
  logic          [         N_DATA-1:0]                                 data_missing;
  logic          [          N_ANC-1:0]                                 stale_r;
  logic          [          N_ANC-1:0]                                 early_r;
  logic          [          N_ANC-1:0]                                 duplicate_r;
  logic          [          N_ANC-1:0][      MISSING_W-1:0]            missing_r;
  logic          [       N_EVENTS-1:0]                                 stale_events;
  logic          [       N_EVENTS-1:0]                                 duplicate_events;
  logic          [       N_EVENTS-1:0][      MISSING_W-1:0]            missing_events;

  // Latch the session settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounded_r    <= 1'b0;
      basis_r      <= 1'b0;
      single_r     <= 1'b0;
      timeout_on_r <= 1'b0;
      timeout_r    <= '0;
    end else if (i_session_start) begin
      bounded_r    <= i_n_rounds != '0;
      basis_r      <= i_basis;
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

  // Flag the far reading of each wrapped distance that lies past the last round
  for (genvar i = 0; i < ROUND_SLOTS; i++) begin : g_wrap
    assign wrap_past_last[i] = bounded_r && remaining_r <= ROUND_W'(2 ** (SEQ_W - 1) + i);
  end

  // Classify each ancilla record against R0 as it is, and keep its distance for an advance.
  // R0 can move by up to four rounds before the placement, which then adjusts the class.
  for (genvar a = 0; a < N_ANC; a++) begin : g_classify
    class_t             now;
    logic   [SEQ_W-1:0] delta;

    assign now   = classify(i_qubit_offset[N_DATA+a], r0_r, remaining_r, bounded_r);
    assign delta = i_qubit_offset[N_DATA+a] - r0_r[SEQ_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_qubit_valid[N_DATA+a] || !fresh) begin
        class_r[a] <= '0;
      end else begin
        class_r[a].kind        <= now.kind;
        class_r[a].in_reach    <= now.kind != KIND_IGNORE && delta < SEQ_W'(REACH);
        class_r[a].distance    <= {delta[DIST_W-1:POS_W], now.pos};
        class_r[a].wrap        <= delta[SEQ_W-1:POS_W] == {1'b1, (SEQ_W - POS_W - 1)'(0)};
        class_r[a].wrap_ignore <= wrap_past_last[delta[POS_W-1:0]];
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
      cls = judge(class_r[a], advanced_r);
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

  // Start the timers of the rounds up to the latest placed, and step the others
  always_comb begin
    for (int j = 0; j < ROUND_SLOTS; j++) begin
      start[j] = |reach[j];
      began[j] = started_r[j] || start[j];
      expired_upd[j] = started_r[j] && (expired_r[j] || timer_r[j] == ROUND_TIMEOUT_W'(1));
      if (start[j] && !started_r[j]) timer_upd[j] = timeout_r;
      else if (started_r[j] && !expired_r[j]) timer_upd[j] = timer_r[j] - 1'b1;
      else timer_upd[j] = timer_r[j];
    end
  end

  // Complete the leading rounds whose last bits are placed, or fill R0 at its timeout. The
  // next records are judged against the new R0, so the ANDs are not registered. An
  // ancilla's bits are in for a prefix of the rounds, so a record that reaches a slot fills
  // it, and the ANDs are formed from registers for every advance of the cycle before, ahead
  // of the select. Each timer keeps its expiry in a register of its own, set as it steps
  // from one to zero, to keep the compare off this path.
  for (genvar s = 0; s <= ROUND_SLOTS; s++) begin : g_step
    for (genvar j = 0; j < ROUND_SLOTS; j++) begin : g_slot
      logic [N_ANC-1:0] in_slot;
      for (genvar a = 0; a < N_ANC; a++) begin : g_ancilla
        assign in_slot[a] = have_r[j][a] || reaches(class_r[a].in_reach, class_r[a].distance, s, j);
      end
      assign full_after[s][j] = &in_slot;
    end
  end

  always_comb begin
    full = '0;
    for (int s = 0; s <= ROUND_SLOTS; s++) begin
      if (advanced_r == STEP_W'(s)) full = full_after[s];
    end
  end

  // Let a round complete only while the rows of the rounds before it in this cycle fit in
  // the FIFOs as they will be in the next cycle, so the first round that finds a FIFO full
  // is the last. A blocked cycle completes nothing, so this cycle's rows count in full. The
  // sums come from registers, and a row taken by the engine now only selects between them.
  always_comb begin
    for (int j = 1; j < ROUND_SLOTS; j++) begin
      room[j] = 1'b1;
      for (int t = 0; t < N_TYPES; t++) begin
        int   ahead;
        int   held;
        logic taken;
        ahead = (basis_r == 1'(t) || !first_r) ? j : j - 1;
        held  = int'(fifo_level[t]) + int'(comp_rows[t]) + ahead;
        taken = o_row_valid[t] && i_row_ready[t];
        if (held > FIFO_DEPTH && !(held == FIFO_DEPTH + 1 && taken)) room[j] = 1'b0;
      end
    end
  end

  // Fill nothing in the first cycle of a session, whose timers are still the last session's.
  // A round filled at its timeout leaves every later round incomplete.
  assign expire = i_running && !i_session_start && timeout_on_r && expired_r[0] && !halt;

  assign advancing[0] = (full[0] || expire) && !halt;

  for (genvar j = 1; j < ROUND_SLOTS; j++) begin : g_advance
    assign advancing[j] = advancing[j-1] && full[j] && room[j];
  end

  always_comb begin
    advance = '0;
    for (int j = 0; j < ROUND_SLOTS; j++) advance = advance + STEP_W'(advancing[j]);
  end

  assign fill = {N_ANC{expire}} & ~have_upd[0];

  always_comb begin
    logic [N_ANC-1:0] earlier;
    earlier = prev_r;
    for (int j = 0; j < ROUND_SLOTS; j++) begin
      completed[j] = j == 0 ? (bits_upd[0] & ~fill) | (prev_r & fill) : bits_upd[j];
      defects[j]   = completed[j] ^ earlier;
      earlier      = completed[j];
    end
  end

  // Step R0 and the rounds left by every possible advance, ahead of the count
  for (genvar s = 1; s <= ROUND_SLOTS; s++) begin : g_count
    assign r0_step[s]        = r0_r + ROUND_W'(s);
    assign remaining_step[s] = remaining_r - ROUND_W'(s);
    assign last_step[s]      = bounded_r && remaining_r == ROUND_W'(s);
  end

  always_comb begin
    rounds_over = 1'b0;
    for (int s = 1; s <= ROUND_SLOTS; s++) begin
      if (advance == STEP_W'(s)) rounds_over = last_step[s];
    end
  end

  // Move the rounds down by the advance
  for (genvar j = 0; j < ROUND_SLOTS; j++) begin : g_shift
    always_comb begin
      have_nxt[j]    = '0;
      bits_nxt[j]    = '0;
      started_nxt[j] = 1'b0;
      timer_nxt[j]   = '0;
      expired_nxt[j] = 1'b0;
      for (int s = 0; s < ROUND_SLOTS - j; s++) begin
        if (advance == STEP_W'(s)) begin
          have_nxt[j]    = have_upd[j+s];
          bits_nxt[j]    = bits_upd[j+s];
          started_nxt[j] = began[j+s];
          timer_nxt[j]   = timer_upd[j+s];
          expired_nxt[j] = expired_upd[j+s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) begin
      r0_r        <= '0;
      remaining_r <= i_rst_n ? i_n_rounds : '0;
      first_r     <= 1'b1;
      advanced_r  <= '0;
      have_r      <= '0;
      bits_r      <= '0;
      prev_r      <= '0;
      started_r   <= '0;
      timer_r     <= '0;
      expired_r   <= '0;
    end else begin
      advanced_r <= advance;
      have_r     <= have_nxt;
      bits_r     <= bits_nxt;
      started_r  <= started_nxt;
      timer_r    <= timer_nxt;
      expired_r  <= expired_nxt;
      for (int s = 1; s <= ROUND_SLOTS; s++) begin
        if (advance == STEP_W'(s)) begin
          r0_r        <= r0_step[s];
          remaining_r <= remaining_step[s];
          first_r     <= 1'b0;
          prev_r      <= completed[s-1];
        end
      end
    end
  end

  // Hand the completed rounds to the row stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) comp_count_r <= '0;
    else comp_count_r <= advance;
  end

  always_ff @(posedge i_clk) begin
    comp_defects_r <= defects;
    comp_first_r   <= first_r;
    comp_last_r    <= rounds_over;
  end

  // Form the final row from the data bits and the last round
  for (genvar k = 0; k < N_STAB; k++) begin : g_final
    logic parity_x;
    logic parity_z;
    assign parity_x = ^(o_data_bits & SUPPORT_X[k]);
    assign parity_z = ^(o_data_bits & SUPPORT_Z[k]);
    assign final_defects[k] = basis_r ? parity_z ^ prev_r[N_STAB+k] : parity_x ^ prev_r[k];
  end

  assign final_due = i_running && bounded_r && remaining_r == '0 && o_data_valid &&
      !final_sent_r && comp_count_r == '0 && !halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) final_sent_r <= 1'b0;
    else if (final_due) final_sent_r <= 1'b1;
  end

  // Line up the rows of each type in round order, the other type having none for round 0.
  // A type is blocked when its rows do not all fit, and then the last round's rows are
  // dropped for every type, because that round is the one that found a FIFO full.
  for (genvar t = 0; t < N_TYPES; t++) begin : g_rows
    logic                              is_basis;
    logic                              skip;
    logic [ROUND_SLOTS-1:0][N_ANC-1:0] from_round;

    assign is_basis = basis_r == 1'(t);
    assign skip = !is_basis && comp_first_r && comp_count_r != '0;
    assign from_round = skip ? comp_defects_r >> N_ANC : comp_defects_r;
    assign comp_rows[t] = comp_count_r - STEP_W'(skip);

    always_comb begin
      if (final_due && is_basis) begin
        rows_want[t] = STEP_W'(1);
        push_rows[t] = '0;
        push_rows[t][0] = {1'b1, final_defects};
      end else begin
        rows_want[t] = comp_rows[t];
        for (int i = 0; i < ROUND_SLOTS; i++) begin
          push_rows[t][i] = {
            comp_last_r && !is_basis && rows_want[t] == STEP_W'(i + 1),
            from_round[i][t*N_STAB+:N_STAB]
          };
        end
      end
    end

    assign last_row_want[t] = rows_want[t] != '0;
    assign fifo_free[t] = FIFO_LEVEL_W'(FIFO_DEPTH) - fifo_level[t];
    assign type_blocked[t] = FIFO_LEVEL_W'(rows_want[t]) > fifo_free[t];
    assign push_count[t] = blocked ? rows_want[t] - STEP_W'(last_row_want[t]) : rows_want[t];
  end

  assign blocked = |type_blocked;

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
    etq_dec_fifo #(
        .WIDTH  (ROW_W),
        .DEPTH  (FIFO_DEPTH),
        .IN_ROWS(ROUND_SLOTS)
    ) u_fifo (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (i_session_start),
        .i_in_count (push_count[t]),
        .i_in_data  (push_rows[t]),
        .o_out_valid(o_row_valid[t]),
        .i_out_ready(i_row_ready[t]),
        .o_out_data (pop_row[t]),
        .o_level    (fifo_level[t])
    );

    assign o_row_defects[t] = pop_row[t][N_STAB-1:0];
    assign o_row_last[t] = pop_row[t][N_STAB];

    // A type without rows is done with the last round
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_session_start) o_type_empty[t] <= 1'b0;
      else o_type_empty[t] <= basis_r != 1'(t) && single_r && remaining_r == '0;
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

  // Rounds complete in order, up to four at a time
  a_rounds_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_session_start |=>
      r0_r - $past(
      r0_r
  ) <= ROUND_W'(ROUND_SLOTS));

  a_no_round_past_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !bounded_r || ROUND_W'(advance) <= remaining_r);

  // A timeout fill completes R0 alone
  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill != '0 |-> advance == STEP_W'(1));

  // The round that finds a FIFO full is the last to complete before the next START
  a_last_round_at_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt |-> advance == '0);

  a_no_rows_after_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> push_count == '0);

  // A bit, once in, stays until its round moves on
  for (genvar j = 0; j < ROUND_SLOTS; j++) begin : g_check_slot
    if (j == 0) begin : g_first
      a_complete_round_full :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          advancing[j] |-> &(have_upd[j] | fill));
    end else begin : g_later
      a_complete_round_full :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) advancing[j] |-> &have_upd[j]);
    end

    a_bit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !i_session_start && advance == '0 |=> (have_r[j] & $past(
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

  // Rows wait for the engine, and a FIFO is never pushed past full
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
        FIFO_LEVEL_W'(push_count[t]) <= fifo_free[t]);
  end

endmodule
