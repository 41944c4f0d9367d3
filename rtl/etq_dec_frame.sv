// Decoder frames and session records

module etq_dec_frame
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D      = 7,
    localparam int N_DATA = D * D
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Session control
    input  logic                             i_start,
    input  logic                             i_stop,
    input  logic                             i_basis,
    input  logic [  ROUND_W-1:0]             i_n_rounds,
    output logic                             o_session_start,
    output logic                             o_running,
    output logic                             o_stopping,
    output logic [SESSION_W-1:0]             o_session,
    // Commits by type
    input  logic [  N_TYPES-1:0]             i_commit_valid,
    output logic [  N_TYPES-1:0]             o_commit_ready,
    input  logic [  N_TYPES-1:0][N_DATA-1:0] i_commit_flips,
    input  logic [  N_TYPES-1:0][ROWS_W-1:0] i_commit_rows,
    input  logic [  N_TYPES-1:0]             i_commit_last,
    input  logic [  N_TYPES-1:0]             i_commit_overrun,
    input  logic [  N_TYPES-1:0]             i_engine_busy,
    input  logic [  N_TYPES-1:0]             i_engine_done,
    input  logic [  N_TYPES-1:0]             i_type_empty,
    // Round state and events
    input  logic                             i_data_valid,
    input  logic [   N_DATA-1:0]             i_data_bits,
    input  logic [  ROUND_W-1:0]             i_rounds_done,
    input  logic                             i_backlog,
    input  logic                             i_timeout,
    input  logic [  EVENT_W-1:0]             i_count_stale,
    input  logic [  EVENT_W-1:0]             i_count_early,
    input  logic [  EVENT_W-1:0]             i_count_duplicate,
    input  logic [  EVENT_W-1:0]             i_count_missing,
    input  logic                             i_drop,
    // Frames and outcome
    output logic [   N_DATA-1:0]             o_frame_x,
    output logic [   N_DATA-1:0]             o_frame_z,
    output logic                             o_outcome_valid,
    output logic                             o_outcome,
    // Records
    output logic                             o_rec_valid,
    output logic [    OUT_W-1:0]             o_rec_data,
    output logic                             o_decode,
    output logic                             o_overrun,
    output logic                             o_end
);

  localparam logic [N_DATA-1:0] SUPPORT_X = N_DATA'(logical_support(D, TYPE_X));
  localparam logic [N_DATA-1:0] SUPPORT_Z = N_DATA'(logical_support(D, TYPE_Z));

  // Give the engines two stopping cycles before their busy outputs count. A decode started in
  // the last running cycle shows o_busy from the first stopping cycle, and the second covers an
  // engine that registers its stop input.
  localparam int STOP_SETTLE = 2;
  localparam int SETTLE_W = $clog2(STOP_SETTLE + 1);

  typedef enum logic [1:0] {
    SESSION_IDLE,
    SESSION_RUNNING,
    SESSION_STOPPING
  } session_state_e;

  // Session state
  session_state_e                              state_r;
  session_state_e                              state_nxt;
  logic                                        session_start_r;
  logic           [SESSION_W-1:0]              session_r;
  logic           [ SETTLE_W-1:0]              settle_r;
  logic                                        start_take;
  logic                                        stop_take;
  logic                                        normal_end;
  logic                                        stopped_end;
  logic                                        end_take;
  logic                                        in_session;
  logic           [  N_TYPES-1:0]              finished_r;
  logic           [  N_TYPES-1:0]              finished;
  logic                                        commit_quiet;

  // Commit selection
  logic                                        commit_take;
  logic                                        commit_type;
  logic           [   N_DATA-1:0]              flips;
  logic           [  N_TYPES-1:0][ROUND_W-1:0] last_round;
  logic           [  N_TYPES-1:0]              logical_flip;
  logic           [  N_TYPES-1:0][ROUND_W-1:0] next_round_r;
  logic           [  N_TYPES-1:0][ N_DATA-1:0] frame_r;

  // Session flags
  logic           [  FLAGS_W-1:0]              flag_events;
  logic           [  FLAGS_W-1:0]              flags_r;
  logic           [  FLAGS_W-1:0]              flags_now;

  // Records
  commit_rec_t                                 commit_rec;
  end_rec_t                                    end_rec;
  logic                                        data_parity;
  logic                                        frame_parity;
  logic                                        rec_valid_r;
  logic           [    OUT_W-1:0]              rec_data_r;
  logic                                        decode_r;
  logic                                        overrun_r;
  logic                                        end_r;
  logic                                        outcome_valid_r;
  logic                                        outcome_r;

  assign in_session = state_r != SESSION_IDLE;

  // Accept one commit a cycle, the X engine first
  assign o_commit_ready[TYPE_X] = i_commit_valid[TYPE_X];
  assign o_commit_ready[TYPE_Z] = i_commit_valid[TYPE_Z] && !i_commit_valid[TYPE_X];
  assign commit_take = |i_commit_valid;
  assign commit_type = !i_commit_valid[TYPE_X];
  assign commit_quiet = !commit_take;

  // Note finished types. Unit outputs still show the last session in its first cycle.
  assign finished = finished_r | ({N_TYPES{o_running && !session_start_r}} &
      (i_engine_done | i_type_empty));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) finished_r <= '0;
    else if (start_take) finished_r <= '0;
    else finished_r <= finished;
  end

  // Decide the session steps
  assign start_take = state_r == SESSION_IDLE && i_start && !i_stop;
  assign normal_end = state_r == SESSION_RUNNING && !session_start_r && i_n_rounds != '0 &&
      &finished && i_data_valid && commit_quiet;
  assign stop_take = state_r == SESSION_RUNNING && !normal_end && (i_stop || i_backlog);
  assign stopped_end = state_r == SESSION_STOPPING && settle_r == SETTLE_W'(STOP_SETTLE) &&
      i_engine_busy == '0 && commit_quiet;
  assign end_take = normal_end || stopped_end;

  always_comb begin
    state_nxt = state_r;
    if (start_take) state_nxt = SESSION_RUNNING;
    else if (end_take) state_nxt = SESSION_IDLE;
    else if (stop_take) state_nxt = SESSION_STOPPING;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SESSION_IDLE;
      session_start_r <= 1'b0;
      session_r       <= '0;
      settle_r        <= '0;
    end else begin
      state_r         <= state_nxt;
      session_start_r <= start_take;
      if (start_take) session_r <= session_r + SESSION_W'(1);
      if (state_r != SESSION_STOPPING) settle_r <= '0;
      else if (settle_r != SETTLE_W'(STOP_SETTLE)) settle_r <= settle_r + SETTLE_W'(1);
    end
  end

  assign o_session_start = session_start_r;
  assign o_running = state_r == SESSION_RUNNING;
  assign o_stopping = state_r == SESSION_STOPPING;
  assign o_session = session_r;

  // Find the rounds and logical flip of each type ahead of the selection
  assign flips = i_commit_flips[commit_type];
  assign logical_flip[TYPE_X] = ^(i_commit_flips[TYPE_X] & SUPPORT_X);
  assign logical_flip[TYPE_Z] = ^(i_commit_flips[TYPE_Z] & SUPPORT_Z);

  // Count committed rows from the first detector round of each type
  for (genvar t = 0; t < N_TYPES; t++) begin : g_type
    logic [ROWS_W:0] low_sum;
    logic [ROUND_W-ROWS_W-1:0] high;

    // Add the rows as a short low sum and a high part incremented ahead of its carry
    assign low_sum = {1'b0, next_round_r[t][ROWS_W-1:0]} + {1'b0, i_commit_rows[t] - ROWS_W'(1)};
    assign high = next_round_r[t][ROUND_W-1:ROWS_W];
    assign last_round[t] = {
      low_sum[ROWS_W] ? high + (ROUND_W - ROWS_W)'(1) : high, low_sum[ROWS_W-1:0]
    };

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        next_round_r[t] <= '0;
        frame_r[t]      <= '0;
      end else if (start_take) begin
        next_round_r[t] <= (i_basis == 1'(t)) ? '0 : ROUND_W'(1);
        frame_r[t]      <= '0;
      end else if (o_commit_ready[t]) begin
        next_round_r[t] <= next_round_r[t] + ROUND_W'(i_commit_rows[t]);
        frame_r[t]      <= frame_r[t] ^ i_commit_flips[t];
      end
    end
  end

  assign o_frame_x = frame_r[TYPE_X];
  assign o_frame_z = frame_r[TYPE_Z];

  // Form the commit record
  always_comb begin
    commit_rec              = '0;
    commit_rec.kind         = REC_KIND_COMMIT;
    commit_rec.stab_type    = commit_type;
    commit_rec.overrun      = i_commit_overrun[commit_type];
    commit_rec.logical_flip = logical_flip[commit_type];
    commit_rec.last         = i_commit_last[commit_type];
    commit_rec.first_round  = next_round_r[commit_type];
    commit_rec.last_round   = last_round[commit_type];
    commit_rec.session      = session_r;
    commit_rec.flips        = MAX_DATA'(flips);
  end

  // Gather the session flags
  always_comb begin
    flag_events                 = '0;
    flag_events[FLAG_STALE]     = i_count_stale != '0;
    flag_events[FLAG_EARLY]     = i_count_early != '0;
    flag_events[FLAG_DUPLICATE] = i_count_duplicate != '0;
    flag_events[FLAG_MISSING]   = i_count_missing != '0;
    flag_events[FLAG_TIMEOUT]   = i_timeout;
    flag_events[FLAG_BACKLOG]   = i_backlog;
    flag_events[FLAG_OVERRUN]   = commit_take && i_commit_overrun[commit_type];
    flag_events[FLAG_STOPPED]   = stop_take && i_stop;
    flag_events[FLAG_DROP]      = i_drop;
  end

  assign flags_now = flags_r | ({FLAGS_W{in_session}} & flag_events);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flags_r <= '0;
    else if (start_take) flags_r <= '0;
    else flags_r <= flags_now;
  end

  // Form the end record
  always_comb begin
    data_parity           = ^(i_data_bits & (i_basis ? SUPPORT_Z : SUPPORT_X));
    frame_parity          = ^(i_basis ? frame_r[TYPE_Z] & SUPPORT_Z : frame_r[TYPE_X] & SUPPORT_X);

    end_rec               = '0;
    end_rec.kind          = REC_KIND_END;
    end_rec.outcome_valid = normal_end;
    end_rec.outcome       = normal_end && (data_parity ^ frame_parity);
    end_rec.data_parity   = normal_end && data_parity;
    end_rec.frame_parity  = normal_end && frame_parity;
    end_rec.basis         = i_basis;
    end_rec.rounds        = i_rounds_done;
    end_rec.flags         = flags_now;
    end_rec.session       = session_r;
  end

  // Register the record and its events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r     <= 1'b0;
      decode_r        <= 1'b0;
      overrun_r       <= 1'b0;
      end_r           <= 1'b0;
      outcome_valid_r <= 1'b0;
      outcome_r       <= 1'b0;
    end else begin
      rec_valid_r <= commit_take || end_take;
      decode_r    <= commit_take;
      overrun_r   <= commit_take && i_commit_overrun[commit_type];
      end_r       <= end_take;
      if (end_take) begin
        outcome_valid_r <= end_rec.outcome_valid;
        outcome_r       <= end_rec.outcome;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_take) rec_data_r <= OUT_W'(commit_rec);
    else if (end_take) rec_data_r <= OUT_W'(end_rec);
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec_data = rec_data_r;
  assign o_decode = decode_r;
  assign o_overrun = overrun_r;
  assign o_end = end_r;
  assign o_outcome_valid = outcome_valid_r;
  assign o_outcome = outcome_r;

  // Track the end record of each session, for the checks
  logic ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ended_r <= 1'b0;
    else if (start_take) ended_r <= 1'b0;
    else if (end_take) ended_r <= 1'b1;
  end

  // Session rules
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_session_start |-> $past(
      state_r == SESSION_IDLE
  ) && o_running);
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_take |-> in_session && !ended_r);
  a_end_then_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> !o_running && !o_stopping);

  // Commits precede the end record
  a_commit_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_take |-> in_session);
  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_take |-> !commit_take);
  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_commit_ready
  ) && (o_commit_ready & ~i_commit_valid) == '0);

  // Engine handshakes, with the reset sampled in the antecedent so that a short reset ends them
  for (genvar t = 0; t < N_TYPES; t++) begin : g_commit_check
    a_commit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_commit_valid[t] && !o_commit_ready[t] |=> i_commit_valid[t] && $stable(
        i_commit_flips[t]
    ) && $stable(
        i_commit_rows[t]
    ));
    a_last_round :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit_valid[t] |-> last_round[t] == next_round_r[t] + ROUND_W'(i_commit_rows[t]) - 1);
    a_commit_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit_valid[t] |-> i_commit_rows[t] != '0);
  end

endmodule
