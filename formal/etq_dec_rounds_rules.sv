// Round assembly rules against a reference round buffer

module etq_dec_rounds_rules
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 3,
    localparam int N_DATA   = D * D,
    localparam int N_STAB   = (D * D - 1) / 2,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_session_start,
    input logic                                  i_running,
    input logic                                  i_basis,
    input logic [        ROUND_W-1:0]            i_n_rounds,
    input logic [ROUND_TIMEOUT_W-1:0]            i_round_timeout,
    input logic [       N_QUBITS-1:0]            i_qubit_valid,
    input logic [       N_QUBITS-1:0][SEQ_W-1:0] i_qubit_offset,
    input logic [       N_QUBITS-1:0]            i_qubit_aborted,
    input logic [        N_TYPES-1:0]            i_row_valid,
    input logic [        N_TYPES-1:0]            i_row_ready,
    input logic [        N_TYPES-1:0]            i_row_last,
    input logic [        ROUND_W-1:0]            i_rounds_done,
    input logic                                  i_data_valid,
    input logic                                  i_backlog,
    input logic                                  i_timeout,
    input logic [        EVENT_W-1:0]            i_count_stale,
    input logic [        EVENT_W-1:0]            i_count_early,
    input logic [        EVENT_W-1:0]            i_count_duplicate,
    input logic [        EVENT_W-1:0]            i_count_missing
);

  localparam int N_ANC = 2 * N_STAB;
  localparam int ROUND_SPAN = ROUND_W + 2;
  // Register stages from a record's classification to the event counts
  localparam int COUNT_DELAY = 2;
  // Cycles of a ready FIFO output after which every owed row has left
  localparam int DRAIN_CYCLES = 2 * D + 2;
  localparam int QUIET_W = $clog2(DRAIN_CYCLES + 1);
  localparam int STEP_W = $clog2(ROUND_SLOTS + 1);

  typedef logic signed [ROUND_SPAN-1:0] round_t;

  typedef struct packed {
    logic [EVENT_W-1:0] stale;
    logic [EVENT_W-1:0] early;
    logic [EVENT_W-1:0] duplicate;
    logic [EVENT_W-1:0] missing;
  } events_t;

  // Session settings
  logic    [            1:0]                 opening_r;
  logic                                      fresh;
  logic                                      bounded_r;
  logic                                      basis_r;
  logic                                      timeout_on_r;
  round_t                                    n_rounds_r;

  // Records one cycle on, as the unit classifies them
  logic    [      N_ANC-1:0]                 anc_valid_r;
  logic    [      N_ANC-1:0][     SEQ_W-1:0] anc_offset_r;
  logic    [      N_ANC-1:0]                 anc_aborted_r;
  logic    [     N_DATA-1:0]                 data_take_r;
  logic    [     N_DATA-1:0]                 data_aborted_r;

  // Reference round buffer: the oldest incomplete round and each ancilla's first missing round
  round_t                                    r0_r;
  round_t  [      N_ANC-1:0]                 next_r;
  round_t                                    r0;
  round_t  [      N_ANC-1:0]                 next_now;
  round_t  [      N_ANC-1:0]                 next_upd;
  logic                                      round_fill;
  logic    [     STEP_W-1:0]                 complete;
  logic    [    EVENT_W-1:0]                 fill_missing;

  // Reference data row
  logic    [     N_DATA-1:0]                 arrived_r;
  logic    [     N_DATA-1:0]                 arrived_upd;
  logic                                      timed_out_r;
  logic                                      timed_out;
  logic                                      all_in_r;
  logic                                      all_in_prev_r;
  logic                                      data_valid_r;
  logic                                      data_fill;
  logic    [    EVENT_W-1:0]                 data_fill_missing;

  // Events of each cycle, completed a cycle later by the fills that the unit shows
  events_t                                   anc_events;
  logic    [    EVENT_W-1:0]                 data_stale;
  logic    [    EVENT_W-1:0]                 data_duplicate;
  logic    [    EVENT_W-1:0]                 data_missing;
  events_t                                   placed;
  events_t                                   placed_r;
  events_t                                   cycle_events;
  events_t [COUNT_DELAY-1:0]                 events_r;
  events_t                                   counted;

  // Rows owed and taken by type
  logic    [    N_TYPES-1:0][ROUND_SPAN-1:0] owed_r;
  logic    [    N_TYPES-1:0][ROUND_SPAN-1:0] popped_r;
  logic    [    N_TYPES-1:0]                 popped_last_r;
  logic                                      final_seen_r;
  logic                                      backlog_seen_r;
  logic                                      frozen;
  logic    [     STEP_W-1:0]                 complete_r;
  logic    [     STEP_W-1:0]                 completed;
  round_t                                    completed_first;
  logic    [    QUIET_W-1:0]                 quiet_r;
  logic                                      running_r;
  logic                                      rounds_short;
  logic                                      rounds_short_r;

  // Drop the records of the first cycles of a session, as the intake marks them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) opening_r <= '0;
    else opening_r <= {opening_r[0], i_session_start};
  end

  assign fresh = !i_session_start && opening_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounded_r    <= 1'b0;
      basis_r      <= 1'b0;
      timeout_on_r <= 1'b0;
      n_rounds_r   <= '0;
    end else if (i_session_start) begin
      bounded_r    <= i_n_rounds != '0;
      basis_r      <= i_basis;
      timeout_on_r <= i_round_timeout != '0;
      n_rounds_r   <= round_t'(i_n_rounds);
    end
  end

  // Take the records of this cycle
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < N_ANC; a++) begin
      anc_valid_r[a]   <= i_rst_n && fresh && i_qubit_valid[N_DATA+a];
      anc_offset_r[a]  <= i_qubit_offset[N_DATA+a];
      anc_aborted_r[a] <= i_qubit_aborted[N_DATA+a];
    end
    for (int q = 0; q < N_DATA; q++) begin
      data_take_r[q] <= i_rst_n && fresh && i_qubit_valid[q] && i_qubit_offset[q] == '0 &&
          bounded_r;
      data_aborted_r[q] <= i_qubit_aborted[q];
    end
  end

  // Take a round advance that the reference did not predict as a timeout fill of R0
  assign round_fill = i_rounds_done == ROUND_W'(r0_r + 1'b1);

  always_comb begin
    r0 = r0_r + round_t'(round_fill);
    fill_missing = '0;
    for (int a = 0; a < N_ANC; a++) begin
      next_now[a] = next_r[a];
      if (round_fill && next_r[a] == r0_r) begin
        next_now[a]  = r0;
        fill_missing = fill_missing + 1'b1;
      end
    end
  end

  // Likewise take a data row completed without every bit as a timeout fill
  assign data_fill = i_data_valid && !data_valid_r && !all_in_prev_r && !i_session_start;
  assign timed_out = timed_out_r || data_fill;

  always_comb begin
    data_fill_missing = '0;
    for (int q = 0; q < N_DATA; q++) begin
      if (data_fill && !arrived_r[q]) data_fill_missing = data_fill_missing + 1'b1;
    end
  end

  // Judge each ancilla record by the round nearest to R0, every record of the cycle against
  // the rounds as they stood before it, then complete the leading rounds that are full
  always_comb begin
    anc_events = '0;
    next_upd   = next_now;
    complete   = '0;
    for (int a = 0; a < N_ANC; a++) begin
      round_t round;
      logic   counted_record;
      round = r0 + round_t'($signed(anc_offset_r[a] - SEQ_W'(r0)));
      counted_record = anc_valid_r[a] && round >= 0 && !(bounded_r && round >= n_rounds_r);
      if (counted_record) begin
        if (round < r0) begin
          anc_events.stale = anc_events.stale + 1'b1;
        end else if (round > r0 + 3) begin
          anc_events.early = anc_events.early + 1'b1;
        end else if (round < next_now[a]) begin
          anc_events.duplicate = anc_events.duplicate + 1'b1;
        end else begin
          anc_events.missing = anc_events.missing + EVENT_W'(round - next_now[a]) +
              EVENT_W'(anc_aborted_r[a]);
          next_upd[a] = round + 1'b1;
        end
      end
    end
    for (int k = 0; k < ROUND_SLOTS; k++) begin
      logic full;
      full = 1'b1;
      for (int a = 0; a < N_ANC; a++) begin
        if (next_upd[a] <= r0 + round_t'(k)) full = 1'b0;
      end
      if (full && complete == STEP_W'(k)) complete = STEP_W'(k + 1);
    end
  end

  // Judge each data record against the data row
  always_comb begin
    data_stale     = '0;
    data_duplicate = '0;
    data_missing   = '0;
    arrived_upd    = arrived_r;
    for (int q = 0; q < N_DATA; q++) begin
      if (data_take_r[q]) begin
        if (arrived_r[q]) data_duplicate = data_duplicate + 1'b1;
        else if (timed_out) data_stale = data_stale + 1'b1;
        else begin
          arrived_upd[q] = 1'b1;
          data_missing   = data_missing + EVENT_W'(data_aborted_r[q]);
        end
      end
    end
  end

  always_comb begin
    placed.stale     = anc_events.stale + data_stale;
    placed.early     = anc_events.early;
    placed.duplicate = anc_events.duplicate + data_duplicate;
    placed.missing   = anc_events.missing + data_missing;
  end

  // Step the reference
  always_ff @(posedge i_clk) begin
    data_valid_r <= i_data_valid;
    running_r    <= i_running;
    if (!i_rst_n || i_session_start) begin
      r0_r          <= '0;
      next_r        <= '0;
      arrived_r     <= '0;
      timed_out_r   <= 1'b0;
      all_in_r      <= 1'b0;
      all_in_prev_r <= 1'b0;
      complete_r    <= '0;
    end else begin
      r0_r          <= r0 + round_t'(complete);
      next_r        <= next_upd;
      arrived_r     <= arrived_upd;
      timed_out_r   <= timed_out;
      all_in_r      <= &arrived_r;
      all_in_prev_r <= all_in_r;
      complete_r    <= complete;
    end
  end

  // Rounds that left the buffer in the last cycle, completed or filled
  assign completed = round_fill ? STEP_W'(1) : complete_r;
  assign completed_first = round_fill ? r0_r : r0_r - round_t'(complete_r);

  // Count the events as the unit does, fills a cycle after the records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= '0;
      events_r <= '0;
    end else begin
      placed_r <= placed;
      events_r <= {events_r[COUNT_DELAY-2:0], cycle_events};
    end
  end

  always_comb begin
    cycle_events         = placed_r;
    cycle_events.missing = placed_r.missing + fill_missing + data_fill_missing;
  end

  assign counted = events_r[COUNT_DELAY-1];

  // Count the rows owed to each engine and the rows it took
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) begin
      owed_r         <= '0;
      popped_r       <= '0;
      popped_last_r  <= '0;
      final_seen_r   <= 1'b0;
      backlog_seen_r <= 1'b0;
    end else begin
      for (int t = 0; t < N_TYPES; t++) begin
        if (basis_r == 1'(t) || completed_first != 0)
          owed_r[t] <= owed_r[t] + ROUND_SPAN'(completed);
        else if (completed != '0) owed_r[t] <= owed_r[t] + ROUND_SPAN'(completed) - 1'b1;
        if (i_row_valid[t] && i_row_ready[t]) begin
          popped_r[t] <= popped_r[t] + 1'b1;
          if (i_row_last[t]) popped_last_r[t] <= 1'b1;
        end
      end
      if (bounded_r && r0 == n_rounds_r && i_data_valid) final_seen_r <= 1'b1;
      if (i_backlog) backlog_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || completed != '0 || i_row_ready != '1) quiet_r <= '0;
    else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
  end

  // Stop comparing with the reference at BACKLOG, which freezes the rounds and their counts
  // in the cycle before it is raised and ends the session
  assign frozen = i_backlog || backlog_seen_r;

  // Rounds after the one that finds a FIFO full do not complete in its cycle, so ROUNDS falls
  // short of the reference there, and BACKLOG follows in the next cycle
  assign rounds_short = round_t'(i_rounds_done) < r0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) rounds_short_r <= 1'b0;
    else rounds_short_r <= rounds_short && !frozen;
  end

  // Rounds complete in order, each exactly once, when the reference completes them
  a_rounds_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
      frozen || i_rounds_done == ROUND_W'(r0_r) || round_fill || rounds_short);
  a_rounds_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
      !rounds_short_r || frozen);
  a_fill_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
      frozen || !round_fill || (timeout_on_r && running_r && fill_missing != '0 && i_timeout));
  a_data_fill_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
      frozen || !data_fill || (timeout_on_r && running_r && (data_fill_missing == '0 || i_timeout)));
  a_no_round_past_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
      !bounded_r || r0_r <= n_rounds_r);

  // Records taken equal records placed, ignored or counted, event for event
  a_count_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen || i_count_stale == counted.stale);
  a_count_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen || i_count_early == counted.early);
  a_count_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen || i_count_duplicate == counted.duplicate);
  a_count_missing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen || i_count_missing == counted.missing);

  // Each completed round leaves as exactly one row per engine that owes one, in order
  for (genvar t = 0; t < N_TYPES; t++) begin : g_rows
    logic is_basis;
    logic [ROUND_SPAN-1:0] rows_total;

    assign is_basis   = basis_r == 1'(t);
    assign rows_total = is_basis ? n_rounds_r + 1'b1 : n_rounds_r - 1'b1;

    a_rows_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
        popped_r[t] <= owed_r[t] + (is_basis && final_seen_r));
    a_rows_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
        backlog_seen_r || quiet_r < QUIET_W'(DRAIN_CYCLES) || popped_r[t] >= owed_r[t]);
    a_last_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
        !(i_row_valid[t] && i_row_ready[t]) || backlog_seen_r || !bounded_r ||
        i_row_last[t] == (popped_r[t] + 1'b1 == rows_total));
    a_nothing_after_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
        !(i_row_valid[t] && i_row_ready[t]) || !popped_last_r[t]);
  end

`ifdef FORMAL
  // Reach a round completed by its records, several completed in one cycle and one filled
  // at its timeout
  c_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) complete_r != '0 && r0_r == 2);
  c_rounds_at_once :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) complete_r > STEP_W'(1));
  c_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) round_fill);
`endif

endmodule
