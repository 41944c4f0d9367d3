// Window engine phase rules

module etq_dec_ctrl_rules
  import etq_dec_pkg::*;
#(
    // Cycles of a phase after which the array shows no more change
    parameter int SETTLE_MAX  = 32,
    // Check the decode time against DECODE_LIMIT
    parameter bit CHECK_LIMIT = 1'b1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_session_start,
    input logic               i_stop,
    input logic [LIMIT_W-1:0] i_decode_limit,
    input logic               i_window_full,
    input logic               i_last_decode,
    input logic               i_any_change,
    input logic               i_any_odd,
    input logic [        2:0] i_phase,
    input logic               i_decode_start,
    input logic               i_slide,
    input logic               i_overrun,
    input logic               i_commit_valid,
    input logic               i_commit_ready,
    input logic               i_busy,
    input logic               i_done
);

  // A parity or flood phase waits for the array to settle and, in the first parity phase,
  // for the minimum decode time
  localparam int SEARCH_MAX = SETTLE_MAX > DECODE_MIN_CYCLES ? SETTLE_MAX : DECODE_MIN_CYCLES + 1;
  localparam int CYCLE_W = $clog2(SEARCH_MAX + 2) + 1;
  localparam logic [LIMIT_W-1:0] LIMIT_MIN = LIMIT_W'(DECODE_MIN_CYCLES);

  logic [        2:0] phase_r;
  logic [CYCLE_W-1:0] in_phase_r;
  logic [LIMIT_W-1:0] decode_cycles_r;
  logic               owed_r;
  logic               stall_r;
  logic               done_r;
  logic               last_taken_r;
  logic               limited_r;
  logic [LIMIT_W-1:0] limit;
  logic               phase_step;
  logic               taken;

  assign phase_step = i_phase != phase_r;
  assign taken = i_commit_valid && i_commit_ready;
  assign limit = i_decode_limit > LIMIT_MIN ? i_decode_limit : LIMIT_MIN;

  // Count the cycles of each phase and of each decode
  always_ff @(posedge i_clk) begin
    phase_r <= i_phase;
    if (!i_rst_n) begin
      in_phase_r      <= '0;
      decode_cycles_r <= '0;
    end else begin
      if (i_phase != phase_r) in_phase_r <= CYCLE_W'(1);
      else if (in_phase_r != '1) in_phase_r <= in_phase_r + 1'b1;
      if (i_decode_start) decode_cycles_r <= '0;
      else if (decode_cycles_r != '1) decode_cycles_r <= decode_cycles_r + 1'b1;
    end
  end

  // Track the decode that owes its commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_session_start) begin
      owed_r       <= 1'b0;
      done_r       <= 1'b0;
      last_taken_r <= 1'b0;
    end else begin
      if (i_decode_start) owed_r <= 1'b1;
      else if (taken) owed_r <= 1'b0;
      done_r       <= i_done;
      last_taken_r <= taken && i_last_decode;
    end
  end

  always_ff @(posedge i_clk) begin
    stall_r <= i_rst_n && !i_session_start && i_commit_valid && !i_commit_ready;
    if (!i_rst_n || i_decode_start) limited_r <= 1'b0;
    else if (phase_r inside {PHASE_PARITY, PHASE_FLOOD, PHASE_GROW} && i_phase == PHASE_FLIP)
      limited_r <= 1'b1;
  end

  // The array settles within its bound in every phase
`ifdef FORMAL
  m_settles :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_step || in_phase_r < CYCLE_W'(SETTLE_MAX) || !i_any_change);
`else
  a_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_step || in_phase_r < CYCLE_W'(SETTLE_MAX) || !i_any_change);
`endif

  // Every phase but IDLE ends within its bound
  a_grow_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase != PHASE_GROW || phase_step);
  a_peel_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase != PHASE_PEEL || phase_step);
  a_flip_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_phase != PHASE_FLIP || phase_step);
  a_search_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_phase inside {PHASE_PARITY, PHASE_FLOOD}) || phase_step ||
      in_phase_r <= CYCLE_W'(SEARCH_MAX));

  // A decode with a limit reaches FLIP within the limit
  if (CHECK_LIMIT) begin : g_limit
    a_decode_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_decode_limit == '0 || i_phase == PHASE_IDLE || i_phase == PHASE_FLIP ||
        decode_cycles_r <= limit);
  end

  // Exactly one commit per decode
  a_start_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_decode_start || !owed_r);
  a_commit_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit_valid || owed_r);
  a_commit_after_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !owed_r || i_phase != PHASE_IDLE || i_commit_valid || i_session_start);
  a_commit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stall_r || i_commit_valid);
  a_slide_at_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slide == (i_phase == PHASE_FLIP && !i_session_start));
  a_overrun_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_commit_valid || i_overrun == limited_r);

  // Decodes start only from a full window in a running session
  a_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_decode_start || (i_window_full && !i_stop && !i_session_start && i_phase == PHASE_IDLE));
  a_start_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_window_full && !i_stop && !i_session_start && i_phase == PHASE_IDLE && !i_commit_valid)
      || i_decode_start);

  // DONE rises only with the last commit, and busy covers every decode and commit
  a_done_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r || !i_done || i_session_start || last_taken_r);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_busy == (i_phase != PHASE_IDLE || i_commit_valid));

`ifdef FORMAL
  // Reach a grow step and a decode cut at its limit
  c_grow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_GROW && i_any_odd);
  c_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid && i_overrun);
`endif

endmodule
