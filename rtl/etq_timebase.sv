// Timebase

module etq_timebase
  import etq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_stop,
    output logic [WORD_COUNT_W-1:0] o_word,
    output logic                    o_running,
    output logic                    o_start,
    output logic                    o_preroll,
    output logic                    o_stop,
    output logic                    o_stopping,
    output logic                    o_idle,
    output logic                    o_start_held
);

  localparam int LOW_W = 32;
  localparam int HIGH_W = WORD_COUNT_W - LOW_W;
  localparam int DRAIN_W = $clog2(STOP_DRAIN);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(STOP_DRAIN - 1);
  localparam int PREROLL_W = $clog2(LEAD);
  localparam logic [WORD_COUNT_W-1:0] PREROLL_FIRST = '0 - WORD_COUNT_W'(LEAD);
  localparam logic [PREROLL_W-1:0] PREROLL_LAST = PREROLL_W'(LEAD - 1);

  typedef enum logic [1:0] {
    TB_IDLE,
    TB_RUN,
    TB_STOP,
    TB_DRAIN
  } tb_state_e;

  tb_state_e                    state_r;
  tb_state_e                    state_nxt;
  logic      [       LOW_W-1:0] word_low_r;
  logic      [      HIGH_W-1:0] word_high_r;
  logic      [WORD_COUNT_W-1:0] word_count;
  logic      [WORD_COUNT_W-1:0] word_nxt;
  logic      [     DRAIN_W-1:0] drain_r;
  logic      [     DRAIN_W-1:0] drain_nxt;
  logic                         held_r;
  logic                         held_nxt;
  logic                         start_r;
  logic                         start_nxt;
  logic                         preroll_r;
  logic                         preroll_nxt;
  logic                         drain_end;
  logic                         running_r;
  logic                         stop_r;
  logic                         stopping_r;
  logic                         idle_r;

  // Count the word in two halves, so no carry runs past 32 bits
  always_comb begin
    word_count[LOW_W-1:0] = word_low_r + 1'b1;
    word_count[WORD_COUNT_W-1:LOW_W] = (&word_low_r) ? word_high_r + 1'b1 : word_high_r;
  end

  // Advance the run state
  always_comb begin
    state_nxt = state_r;
    word_nxt = word_count;
    drain_nxt = drain_r;
    held_nxt = held_r;
    start_nxt = 1'b0;
    drain_end = (state_r == TB_DRAIN) && (drain_r == DRAIN_LAST);

    // The pre-roll counts W from -LEAD, so its low bits reach all ones on its last cycle
    preroll_nxt = preroll_r && (word_low_r[PREROLL_W-1:0] != PREROLL_LAST);

    unique case (state_r)
      TB_IDLE: begin
        word_nxt = '0;
        if (i_start) begin
          state_nxt   = TB_RUN;
          start_nxt   = 1'b1;
          preroll_nxt = 1'b1;
          word_nxt    = PREROLL_FIRST;
        end
      end
      TB_RUN: begin
        if (i_stop) state_nxt = TB_STOP;
      end
      TB_STOP: begin
        state_nxt   = TB_DRAIN;
        preroll_nxt = 1'b0;
        drain_nxt   = '0;
        if (i_start) held_nxt = 1'b1;
      end
      TB_DRAIN: begin
        drain_nxt = drain_r + 1'b1;
        if (i_start) held_nxt = 1'b1;
        if (drain_end) begin
          word_nxt = '0;
          held_nxt = 1'b0;
          if (held_r || i_start) begin
            state_nxt   = TB_RUN;
            start_nxt   = 1'b1;
            preroll_nxt = 1'b1;
            word_nxt    = PREROLL_FIRST;
          end else begin
            state_nxt = TB_IDLE;
          end
        end
      end
      default: state_nxt = TB_IDLE;
    endcase
  end

  // Register the state and its decoded flags, so no unit sees a decode gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TB_IDLE;
      running_r <= 1'b0;
      stop_r <= 1'b0;
      stopping_r <= 1'b0;
      idle_r <= 1'b1;
      word_low_r <= '0;
      word_high_r <= '0;
      drain_r <= '0;
      held_r <= 1'b0;
      start_r <= 1'b0;
      preroll_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      running_r <= (state_nxt == TB_RUN) || (state_nxt == TB_STOP);
      stop_r <= state_nxt == TB_STOP;
      stopping_r <= state_nxt == TB_DRAIN;
      idle_r <= state_nxt == TB_IDLE;
      word_low_r <= word_nxt[LOW_W-1:0];
      word_high_r <= word_nxt[WORD_COUNT_W-1:LOW_W];
      drain_r <= drain_nxt;
      held_r <= held_nxt;
      start_r <= start_nxt;
      preroll_r <= preroll_nxt;
    end
  end

  // Drive the outputs
  assign o_word       = {word_high_r, word_low_r};
  assign o_running    = running_r;
  assign o_start      = start_r;
  assign o_preroll    = preroll_r;
  assign o_stop       = stop_r;
  assign o_stopping   = stopping_r;
  assign o_idle       = idle_r;
  assign o_start_held = held_r;

  // Check the run state
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      {o_idle, o_running, o_stopping}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_running == ((state_r == TB_RUN) || (state_r == TB_STOP))) && (o_stop == (state_r == TB_STOP))
    && (o_stopping == (state_r == TB_DRAIN)) && (o_idle == (state_r == TB_IDLE)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_stop || o_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_start || (o_running && !o_stop));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_start || (o_preroll && (o_word == PREROLL_FIRST)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_preroll || o_running);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_preroll && !o_stop && (o_word == '1)) |=> (!o_preroll && (o_word == '0)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_running && !o_preroll) |-> (o_word < PREROLL_FIRST));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_preroll |-> (o_word >= PREROLL_FIRST));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle || (o_word == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_start_held || o_stopping);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stop |=> o_stopping);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_running && !o_stop && i_stop) |=> o_stop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_running && !o_stop) |=> (o_word == $past(
      o_word
  ) + 1'b1));

endmodule
