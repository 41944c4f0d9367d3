// Decoder data-qubit buffer

module etq_dec_data
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter int N_DATA = 49
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_clear,
    input  logic                                  i_running,
    input  logic                                  i_bounded,
    input  logic                                  i_timeout_on,
    input  logic [ROUND_TIMEOUT_W-1:0]            i_round_timeout,
    input  logic                                  i_rounds_over,
    // Records by data qubit
    input  logic [         N_DATA-1:0]            i_record_valid,
    input  logic [         N_DATA-1:0][SEQ_W-1:0] i_record_offset,
    input  logic [         N_DATA-1:0]            i_record_state,
    input  logic [         N_DATA-1:0]            i_record_aborted,
    // Data row
    output logic                                  o_valid,
    output logic [         N_DATA-1:0]            o_bits,
    // Events
    output logic [         N_DATA-1:0]            o_stale,
    output logic [         N_DATA-1:0]            o_duplicate,
    output logic [         N_DATA-1:0]            o_missing,
    output logic                                  o_timeout
);

  logic [         N_DATA-1:0] take_r;
  logic [         N_DATA-1:0] state_r;
  logic [         N_DATA-1:0] aborted_r;
  logic [         N_DATA-1:0] arrived_r;
  logic [         N_DATA-1:0] bits_r;
  logic                       timed_out_r;
  logic                       all_in_r;
  logic                       done_r;
  logic                       started_r;
  logic [ROUND_TIMEOUT_W-1:0] timer_r;
  logic [         N_DATA-1:0] record;
  logic [         N_DATA-1:0] place;
  logic [         N_DATA-1:0] fill;
  logic                       expire;
  logic                       start;

  // Keep the data records of the session, those whose offset is zero
  for (genvar q = 0; q < N_DATA; q++) begin : g_take
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) take_r[q] <= 1'b0;
      else take_r[q] <= i_record_valid[q] && i_record_offset[q] == '0 && i_bounded;
    end
  end

  always_ff @(posedge i_clk) begin
    state_r   <= i_record_state;
    aborted_r <= i_record_aborted;
  end

  // Place first records, and fill what is missing at the timeout. A timer left at zero by a
  // stopped session must not fill in the first cycle of the next, before the clear takes effect.
  assign record = take_r;
  assign place = record & ~arrived_r & {N_DATA{!timed_out_r}};
  assign expire = i_running && !i_clear && i_timeout_on && started_r && timer_r == '0 && !done_r &&
      !all_in_r;
  assign fill = {N_DATA{expire}} & ~arrived_r & ~place;
  assign start = !started_r && (|place || i_rounds_over);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      arrived_r   <= '0;
      bits_r      <= '0;
      timed_out_r <= 1'b0;
      all_in_r    <= 1'b0;
      done_r      <= 1'b0;
      started_r   <= 1'b0;
      timer_r     <= '0;
    end else begin
      arrived_r   <= arrived_r | place;
      bits_r      <= (bits_r & ~place) | (place & state_r & ~aborted_r);
      timed_out_r <= timed_out_r || expire;
      all_in_r    <= &arrived_r;
      done_r      <= done_r || all_in_r || expire;
      started_r   <= started_r || start;
      if (start) timer_r <= i_round_timeout;
      else if (started_r && timer_r != '0) timer_r <= timer_r - 1'b1;
    end
  end

  assign o_valid = done_r;
  assign o_bits  = bits_r;

  // Register the events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stale     <= '0;
      o_duplicate <= '0;
      o_missing   <= '0;
      o_timeout   <= 1'b0;
    end else begin
      o_stale     <= record & ~arrived_r & {N_DATA{timed_out_r}};
      o_duplicate <= record & arrived_r;
      o_missing   <= (place & aborted_r) | fill;
      o_timeout   <= |fill;
    end
  end

  // Buffer rules
  a_bits_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_clear |=> (arrived_r & $past(
      arrived_r
  )) == $past(
      arrived_r
  ));

  a_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !done_r && !i_clear ##1 done_r |-> &arrived_r || timed_out_r);

  a_missing_read_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bits_r & ~arrived_r) == '0);

endmodule
