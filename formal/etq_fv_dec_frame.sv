// Decoder session proof harness

module etq_fv_dec_frame
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D      = 3,
    localparam int N_DATA = D * D
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_start,
    input logic                           i_stop,
    input logic                           i_basis,
    input logic [ROUND_W-1:0]             i_n_rounds,
    input logic [N_TYPES-1:0]             i_commit_valid,
    input logic [N_TYPES-1:0][N_DATA-1:0] i_commit_flips,
    input logic [N_TYPES-1:0][ROWS_W-1:0] i_commit_rows,
    input logic [N_TYPES-1:0]             i_commit_last,
    input logic [N_TYPES-1:0]             i_commit_overrun,
    input logic [N_TYPES-1:0]             i_engine_busy,
    input logic [N_TYPES-1:0]             i_engine_done,
    input logic [N_TYPES-1:0]             i_type_empty,
    input logic                           i_data_valid,
    input logic [ N_DATA-1:0]             i_data_bits,
    input logic [ROUND_W-1:0]             i_rounds_done,
    input logic                           i_backlog,
    input logic                           i_timeout,
    input logic [EVENT_W-1:0]             i_count_stale,
    input logic [EVENT_W-1:0]             i_count_early,
    input logic [EVENT_W-1:0]             i_count_duplicate,
    input logic [EVENT_W-1:0]             i_count_missing,
    input logic                           i_drop
);

  logic                 session_start;
  logic                 running;
  logic                 stopping;
  logic [SESSION_W-1:0] session;
  logic [  N_TYPES-1:0] commit_ready;
  logic [   N_DATA-1:0] frame_x;
  logic [   N_DATA-1:0] frame_z;
  logic                 outcome_valid;
  logic                 outcome;
  logic                 rec_valid;
  logic [    OUT_W-1:0] rec_data;
  logic                 decode;
  logic                 overrun;
  logic                 end_event;
  logic                 started_r = 1'b0;
  logic                 basis_r;

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep one basis over the trace
  always_ff @(posedge i_clk) basis_r <= i_basis;

  m_basis_held :
  assume property (@(posedge i_clk) !started_r || i_basis == basis_r);

  // The unit is elaborated alone with D set, so the harness passes no parameter to it
  etq_dec_frame u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_stop           (i_stop),
      .i_basis          (i_basis),
      .i_n_rounds       (i_n_rounds),
      .o_session_start  (session_start),
      .o_running        (running),
      .o_stopping       (stopping),
      .o_session        (session),
      .i_commit_valid   (i_commit_valid),
      .o_commit_ready   (commit_ready),
      .i_commit_flips   (i_commit_flips),
      .i_commit_rows    (i_commit_rows),
      .i_commit_last    (i_commit_last),
      .i_commit_overrun (i_commit_overrun),
      .i_engine_busy    (i_engine_busy),
      .i_engine_done    (i_engine_done),
      .i_type_empty     (i_type_empty),
      .i_data_valid     (i_data_valid),
      .i_data_bits      (i_data_bits),
      .i_rounds_done    (i_rounds_done),
      .i_backlog        (i_backlog),
      .i_timeout        (i_timeout),
      .i_count_stale    (i_count_stale),
      .i_count_early    (i_count_early),
      .i_count_duplicate(i_count_duplicate),
      .i_count_missing  (i_count_missing),
      .i_drop           (i_drop),
      .o_frame_x        (frame_x),
      .o_frame_z        (frame_z),
      .o_outcome_valid  (outcome_valid),
      .o_outcome        (outcome),
      .o_rec_valid      (rec_valid),
      .o_rec_data       (rec_data),
      .o_decode         (decode),
      .o_overrun        (overrun),
      .o_end            (end_event)
  );

  etq_dec_session_rules #(
      .D(D)
  ) u_rules (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_basis         (i_basis),
      .i_session_start (session_start),
      .i_running       (running),
      .i_stopping      (stopping),
      .i_session       (session),
      .i_commit_valid  (i_commit_valid),
      .i_commit_ready  (commit_ready),
      .i_commit_flips  (i_commit_flips),
      .i_commit_rows   (i_commit_rows),
      .i_commit_last   (i_commit_last),
      .i_commit_overrun(i_commit_overrun),
      .i_engine_busy   (i_engine_busy),
      .i_rec_valid     (rec_valid),
      .i_rec_data      (rec_data),
      .i_decode        (decode),
      .i_end           (end_event)
  );

endmodule
