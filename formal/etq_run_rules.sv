// Run state rules against a reference timebase

module etq_run_rules
  import etq_pkg::*;
#(
    // Check the pre-roll word count after START, or only the stop and drain
    parameter bit CHECK_PREROLL = 1'b1
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start,
    input logic                    i_stop,
    input logic [WORD_COUNT_W-1:0] i_word,
    input logic                    i_running,
    input logic                    i_run_start,
    input logic                    i_preroll,
    input logic                    i_run_stop,
    input logic                    i_stopping,
    input logic                    i_idle,
    input logic                    i_start_held
);

  localparam int DRAIN_W = $clog2(STOP_DRAIN + 1);
  localparam logic [WORD_COUNT_W-1:0] FIRST_WORD = -WORD_COUNT_W'(LEAD);
  localparam int PREROLL_W = $clog2(LEAD + 1);

  typedef enum logic [1:0] {
    MODEL_IDLE,
    MODEL_RUN,
    MODEL_STOP,
    MODEL_DRAIN
  } model_e;

  model_e                    state_r;
  logic   [     DRAIN_W-1:0] drain_r;
  logic                      held_r;
  logic                      begin_r;
  logic                      counting_r;
  logic   [WORD_COUNT_W-1:0] word_r;
  logic   [   PREROLL_W-1:0] preroll_r;

  // Step the reference timebase
  always_ff @(posedge i_clk) begin
    word_r <= i_word;
    if (!i_rst_n) begin
      state_r    <= MODEL_IDLE;
      drain_r    <= '0;
      held_r     <= 1'b0;
      begin_r    <= 1'b0;
      counting_r <= 1'b0;
      preroll_r  <= '0;
    end else begin
      begin_r    <= 1'b0;
      counting_r <= state_r != MODEL_IDLE;
      if (preroll_r != '0) preroll_r <= preroll_r - 1'b1;
      unique case (state_r)
        MODEL_IDLE: begin
          if (i_start) begin
            state_r   <= MODEL_RUN;
            begin_r   <= 1'b1;
            preroll_r <= PREROLL_W'(LEAD);
          end
        end
        MODEL_RUN: begin
          if (i_stop) state_r <= MODEL_STOP;
        end
        MODEL_STOP: begin
          state_r <= MODEL_DRAIN;
          drain_r <= DRAIN_W'(1);
          held_r  <= i_start;
        end
        default: begin
          if (drain_r == DRAIN_W'(STOP_DRAIN)) begin
            held_r <= 1'b0;
            if (held_r || i_start) begin
              state_r   <= MODEL_RUN;
              begin_r   <= 1'b1;
              preroll_r <= PREROLL_W'(LEAD);
            end else begin
              state_r <= MODEL_IDLE;
            end
          end else begin
            drain_r <= drain_r + 1'b1;
            held_r  <= held_r || i_start;
          end
        end
      endcase
    end
  end

  // Run flags follow the reference
  a_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_running == (state_r == MODEL_RUN || state_r == MODEL_STOP));
  a_stop_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_stop == (state_r == MODEL_STOP));
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stopping == (state_r == MODEL_DRAIN));
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_idle == (state_r == MODEL_IDLE));
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_held == held_r);
  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start == begin_r);

  // Words count through the run and the drain, and read zero while idle
  a_idle_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != MODEL_IDLE || i_word == '0);
  a_word_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !counting_r || begin_r || state_r == MODEL_IDLE || i_word == word_r + 1'b1);

  if (CHECK_PREROLL) begin : g_preroll
    a_first_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !begin_r || i_word == FIRST_WORD);

    // The first LEAD running cycles are the pre-roll, cut short by the stop cycle
    a_preroll :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_preroll == ((state_r == MODEL_RUN || state_r == MODEL_STOP) && preroll_r != '0));
  end

  // Reach the end of a drain, with and without a held START
  c_drain_to_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == MODEL_DRAIN && drain_r == DRAIN_W'(STOP_DRAIN) && !held_r);
  c_drain_to_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) begin_r && counting_r);

endmodule
