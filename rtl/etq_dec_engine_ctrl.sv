// Window engine phase controller

module etq_dec_engine_ctrl
  import etq_dec_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_session_start,
    input  logic                        i_stop,
    input  logic          [LIMIT_W-1:0] i_decode_limit,
    // Window and array state
    input  logic                        i_window_full,
    input  logic                        i_last_decode,
    input  logic                        i_any_change,
    input  logic                        i_any_odd,
    // Phases
    output engine_phase_e               o_phase,
    output engine_phase_e               o_phase_next,
    output logic                        o_decode_start,
    output logic                        o_slide,
    output logic                        o_overrun,
    // Commit handshake
    output logic                        o_commit_valid,
    input  logic                        i_commit_ready,
    output logic                        o_busy,
    output logic                        o_done
);

  localparam int AGE_W = $clog2(REDUCE_STAGES + 1);
  localparam logic [AGE_W-1:0] AGE_SETTLED = AGE_W'(REDUCE_STAGES);
  localparam logic [LIMIT_W-1:0] COUNT_MAX = '1;
  localparam logic [LIMIT_W-1:0] COUNT_MIN = LIMIT_W'(DECODE_MIN_CYCLES);

  engine_phase_e               phase_r;
  engine_phase_e               phase_nxt;
  logic          [  AGE_W-1:0] age_r;
  logic          [  AGE_W-1:0] age_nxt;
  logic                        flood_changed_r;
  logic                        flood_changed_nxt;
  logic          [LIMIT_W-1:0] count_r;
  logic          [LIMIT_W-1:0] count_nxt;
  logic                        overrun_r;
  logic                        overrun_nxt;
  logic                        commit_valid_r;
  logic                        commit_valid_nxt;
  logic                        done_r;
  logic                        done_nxt;

  logic                        searching;
  logic                        settled;
  logic                        limit_hit;
  logic                        decode_start;
  logic                        commit_taken;

  // Results older than the phase are still in the reduction pipeline, so a phase only
  // settles once the first cycle it ran has reached the controller.
  assign searching = (phase_r == PHASE_PARITY) || (phase_r == PHASE_FLOOD) ||
      (phase_r == PHASE_GROW);
  assign settled = (age_r == AGE_SETTLED) && !i_any_change;
  assign limit_hit = searching && (i_decode_limit != '0) && (count_r >= i_decode_limit) &&
      (count_r >= COUNT_MIN);
  assign decode_start = (phase_r == PHASE_IDLE) && i_window_full && !commit_valid_r && !i_stop &&
      !i_session_start;
  assign commit_taken = commit_valid_r && i_commit_ready;

  // Step the phases
  always_comb begin
    phase_nxt   = phase_r;
    overrun_nxt = overrun_r;
    case (phase_r)
      PHASE_IDLE: begin
        if (decode_start) begin
          phase_nxt   = PHASE_PARITY;
          overrun_nxt = 1'b0;
        end
      end
      PHASE_PARITY: begin
        if (settled && i_any_odd) begin
          phase_nxt = PHASE_GROW;
        end else if (settled && count_r >= COUNT_MIN) begin
          phase_nxt = PHASE_PEEL;
        end
      end
      PHASE_FLOOD: begin
        // A flood that changed nothing leaves the trees and their parities as they were
        if (settled) begin
          phase_nxt = flood_changed_r ? PHASE_PARITY : PHASE_GROW;
        end
      end
      PHASE_GROW: begin
        phase_nxt = PHASE_FLOOD;
      end
      PHASE_PEEL: begin
        phase_nxt = PHASE_FLIP;
      end
      default: begin
        phase_nxt = PHASE_IDLE;
      end
    endcase
    if (limit_hit) begin
      phase_nxt   = PHASE_FLIP;
      overrun_nxt = 1'b1;
    end
    if (i_session_start) begin
      phase_nxt   = PHASE_IDLE;
      overrun_nxt = 1'b0;
    end
  end

  // Count phase and decode cycles
  always_comb begin
    age_nxt = (phase_nxt != phase_r) ? '0 : (age_r == AGE_SETTLED) ? age_r : age_r + AGE_W'(1);
    flood_changed_nxt = flood_changed_r;
    if (phase_nxt != phase_r) begin
      flood_changed_nxt = 1'b0;
    end else if (phase_r == PHASE_FLOOD && age_r == AGE_SETTLED && i_any_change) begin
      flood_changed_nxt = 1'b1;
    end
    count_nxt = count_r;
    if (decode_start) begin
      count_nxt = '0;
    end else if (phase_r != PHASE_IDLE && count_r != COUNT_MAX) begin
      count_nxt = count_r + LIMIT_W'(1);
    end
  end

  // Hold the commit until it is taken
  always_comb begin
    commit_valid_nxt = commit_valid_r;
    done_nxt         = done_r;
    if (commit_taken) begin
      commit_valid_nxt = 1'b0;
      done_nxt         = done_r || i_last_decode;
    end
    if (phase_r == PHASE_FLIP) begin
      commit_valid_nxt = 1'b1;
    end
    if (i_session_start) begin
      commit_valid_nxt = 1'b0;
      done_nxt         = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= PHASE_IDLE;
      age_r           <= '0;
      flood_changed_r <= 1'b0;
      count_r         <= '0;
      overrun_r       <= 1'b0;
      commit_valid_r  <= 1'b0;
      done_r          <= 1'b0;
    end else begin
      phase_r         <= phase_nxt;
      age_r           <= age_nxt;
      flood_changed_r <= flood_changed_nxt;
      count_r         <= count_nxt;
      overrun_r       <= overrun_nxt;
      commit_valid_r  <= commit_valid_nxt;
      done_r          <= done_nxt;
    end
  end

  assign o_phase        = phase_r;
  assign o_phase_next   = phase_nxt;
  assign o_decode_start = decode_start;
  assign o_slide        = phase_r == PHASE_FLIP && !i_session_start;
  assign o_overrun      = overrun_r;
  assign o_commit_valid = commit_valid_r;
  assign o_busy         = (phase_r != PHASE_IDLE) || commit_valid_r;
  assign o_done         = done_r;

  // Commit held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && commit_valid_r && !i_commit_ready && !i_session_start |=> commit_valid_r);

  // Exactly one commit per decode, and a decode only with no commit waiting
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decode_start |-> !commit_valid_r && !i_stop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_FLIP |-> !commit_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      commit_valid_r
  ) |-> $past(
      phase_r == PHASE_FLIP
  ));

  // Phase order
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    phase_r == PHASE_IDLE && phase_nxt != PHASE_IDLE |-> phase_nxt == PHASE_PARITY);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    phase_nxt == PHASE_GROW && phase_r != PHASE_GROW |->
      phase_r == PHASE_PARITY || phase_r == PHASE_FLOOD);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && phase_r == PHASE_GROW |=> phase_r == PHASE_FLOOD || phase_r == PHASE_FLIP ||
      phase_r == PHASE_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    phase_nxt == PHASE_PEEL && phase_r != PHASE_PEEL |-> phase_r == PHASE_PARITY);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    phase_nxt == PHASE_FLIP && phase_r != PHASE_FLIP |-> phase_r == PHASE_PEEL || limit_hit);

  // No peel and no overrun before the minimum decode time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_PEEL |-> count_r > COUNT_MIN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_hit |-> count_r >= COUNT_MIN);

  // Done only after the last commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      done_r
  ) |-> $past(
      commit_taken && i_last_decode
  ));

endmodule
