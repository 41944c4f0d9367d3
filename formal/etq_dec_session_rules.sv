// Decoder session and commit record rules

module etq_dec_session_rules
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D      = 3,
    localparam int N_DATA = D * D
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_basis,
    input logic                             i_session_start,
    input logic                             i_running,
    input logic                             i_stopping,
    input logic [SESSION_W-1:0]             i_session,
    input logic [  N_TYPES-1:0]             i_commit_valid,
    input logic [  N_TYPES-1:0]             i_commit_ready,
    input logic [  N_TYPES-1:0][N_DATA-1:0] i_commit_flips,
    input logic [  N_TYPES-1:0][ROWS_W-1:0] i_commit_rows,
    input logic [  N_TYPES-1:0]             i_commit_last,
    input logic [  N_TYPES-1:0]             i_commit_overrun,
    input logic [  N_TYPES-1:0]             i_engine_busy,
    input logic                             i_rec_valid,
    input logic [    OUT_W-1:0]             i_rec_data,
    input logic                             i_decode,
    input logic                             i_end
);

  // Cycles that a stopping session with quiet engines may take to end
  localparam int STOP_END_MAX = 3;
  localparam int QUIET_W = 3;

  commit_rec_t                              commit_rec;
  // The end record's outcome, flags and rounds are checked by the testbench's model
  /* verilator lint_off UNUSEDSIGNAL */
  end_rec_t                                 end_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     is_commit;
  logic                                     is_end;
  logic        [  N_TYPES-1:0]              taken;
  logic                                     open_r;
  logic        [SESSION_W-1:0]              session_r;
  logic        [  N_TYPES-1:0][ROUND_W-1:0] next_round_r;
  logic                                     took_r;
  logic                                     took_type_r;
  logic        [   N_DATA-1:0]              took_flips_r;
  logic        [  ROUND_W-1:0]              took_first_r;
  logic        [  ROUND_W-1:0]              took_last_r;
  logic                                     took_end_flag_r;
  logic                                     took_overrun_r;
  logic        [  QUIET_W-1:0]              quiet_r;
  logic        [  N_TYPES-1:0]              stall_r;
  logic        [  N_TYPES-1:0][ N_DATA-1:0] flips_r;
  logic        [  N_TYPES-1:0][ ROWS_W-1:0] rows_r;

  assign commit_rec = commit_rec_t'(i_rec_data);
  assign end_rec = end_rec_t'(i_rec_data);
  assign is_commit = i_rec_valid && commit_rec.kind == REC_KIND_COMMIT;
  assign is_end = i_rec_valid && commit_rec.kind == REC_KIND_END;
  assign taken = i_commit_valid & i_commit_ready;

  // Follow the sessions and the round numbers of each type
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      session_r    <= '0;
      next_round_r <= '0;
    end else begin
      if (i_session_start) begin
        open_r    <= 1'b1;
        session_r <= session_r + 1'b1;
      end else if (is_end) begin
        open_r <= 1'b0;
      end
      for (int t = 0; t < N_TYPES; t++) begin
        if (i_session_start) next_round_r[t] <= (i_basis == 1'(t)) ? '0 : ROUND_W'(1);
        else if (taken[t]) next_round_r[t] <= next_round_r[t] + ROUND_W'(i_commit_rows[t]);
      end
    end
  end

  // Keep the commit taken for its record
  always_ff @(posedge i_clk) begin
    took_r <= i_rst_n && taken != '0;
    took_type_r <= !taken[TYPE_X];
    took_flips_r <= i_commit_flips[!taken[TYPE_X]];
    took_first_r <= next_round_r[!taken[TYPE_X]];
    took_last_r     <= next_round_r[!taken[TYPE_X]] +
        ROUND_W'(i_commit_rows[!taken[TYPE_X]]) - ROUND_W'(1);
    took_end_flag_r <= i_commit_last[!taken[TYPE_X]];
    took_overrun_r <= i_commit_overrun[!taken[TYPE_X]];
  end

  // Count the quiet cycles of a stopping session
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_stopping || i_engine_busy != '0 || i_commit_valid != '0) quiet_r <= '0;
    else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
  end

  // Remember each engine's waiting commit
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < N_TYPES; t++) begin
      stall_r[t] <= i_rst_n && !i_session_start && i_commit_valid[t] && !i_commit_ready[t];
    end
    flips_r <= i_commit_flips;
    rows_r  <= i_commit_rows;
  end

  // Engines offer commits within their contract: only in a session, held with their
  // data until taken, and covered by busy
  for (genvar t = 0; t < N_TYPES; t++) begin : g_engine
`ifdef FORMAL
    m_commit_in_session :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || ((i_running || i_stopping) && !i_session_start));
    m_commit_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !stall_r[t] || (i_commit_valid[t] && i_commit_flips[t] == flips_r[t] &&
        i_commit_rows[t] == rows_r[t]));
    m_commit_busy :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || i_engine_busy[t]);
    m_commit_rows :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || (i_commit_rows[t] != '0 && i_commit_rows[t] <= ROWS_W'(2 * D)));
`else
    a_commit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stall_r[t] || (i_commit_valid[t] && i_commit_flips[t] == flips_r[t] &&
        i_commit_rows[t] == rows_r[t]));
    a_commit_in_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || ((i_running || i_stopping) && !i_session_start));
    a_commit_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || i_engine_busy[t]);
    a_commit_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_commit_valid[t] || (i_commit_rows[t] != '0 && i_commit_rows[t] <= ROWS_W'(2 * D)));
`endif
  end

  // One commit taken at a time, and exactly one commit record for it
  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken != 2'b11);
  a_commit_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_commit == took_r);
  a_commit_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !is_commit || (commit_rec.stab_type == took_type_r &&
      commit_rec.flips == MAX_DATA'(took_flips_r) && commit_rec.first_round == took_first_r &&
      commit_rec.last_round == took_last_r && commit_rec.last == took_end_flag_r &&
      commit_rec.overrun == took_overrun_r && commit_rec.session == session_r &&
      commit_rec.logical_flip == ^(took_flips_r & N_DATA'(logical_support(
      D, int'(took_type_r)
  ))) && commit_rec.reserved == '0));
  a_decode_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decode == is_commit);
  a_commit_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_commit || open_r);

  // Exactly one end record per session, after its commits
  a_end_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end == is_end);
  a_end_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_end || open_r);
  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_session_start || !open_r);
  a_end_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !is_end || (end_rec.session == session_r && end_rec.basis == i_basis &&
      !i_running && !i_stopping));
  a_record_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rec_valid || is_commit || is_end);
  a_session_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_session == session_r + SESSION_W'(i_session_start));
  a_stop_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_stopping || quiet_r < QUIET_W'(STOP_END_MAX));

`ifdef FORMAL
  // Reach an end after a stop with commits, and two sessions
  c_second_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) is_end && session_r == SESSION_W'(2));
`endif

endmodule
