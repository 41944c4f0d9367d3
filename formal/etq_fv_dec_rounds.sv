// Round assembly proof harness

module etq_fv_dec_rounds
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D            = 3,
    // Largest N_ROUNDS and ROUND_TIMEOUT tried
    parameter  int ROUNDS_MAX   = 4,
    parameter  int TIMEOUT_MAX  = 4,
    // Offsets tried, as a signed number of this many bits
    parameter  int OFFSET_W     = 4,
    // Give records to the data qubits or to the ancillas, one kind in each proof
    parameter  bit DATA_RECORDS = 1'b0,
    localparam int N_DATA       = D * D,
    localparam int N_STAB       = (D * D - 1) / 2,
    localparam int N_QUBITS     = 2 * D * D - 1
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_session_start,
    input logic                                     i_stop,
    input logic                                     i_basis,
    input logic [        ROUND_W-1:0]               i_n_rounds,
    input logic [ROUND_TIMEOUT_W-1:0]               i_round_timeout,
    input logic [       N_QUBITS-1:0]               i_qubit_valid,
    input logic [       N_QUBITS-1:0][OFFSET_W-1:0] i_qubit_offset,
    input logic [       N_QUBITS-1:0]               i_qubit_state,
    input logic [       N_QUBITS-1:0]               i_qubit_aborted,
    input logic [        N_TYPES-1:0]               i_row_ready
);

  logic [N_TYPES-1:0]             row_valid;
  logic [N_TYPES-1:0][N_STAB-1:0] row_defects;
  logic [N_TYPES-1:0]             row_last;
  logic [N_TYPES-1:0]             type_empty;
  logic [ROUND_W-1:0]             rounds_done;
  logic                           data_valid;
  logic [ N_DATA-1:0]             data_bits;
  logic                           backlog;
  logic                           timeout;
  logic [EVENT_W-1:0]             count_stale;
  logic [EVENT_W-1:0]             count_early;
  logic [EVENT_W-1:0]             count_duplicate;
  logic [EVENT_W-1:0]             count_missing;
  logic                           started_r = 1'b0;
  logic                           basis_r;
  logic                           running;
  logic                           running_r;
  logic                           was_running_r;
  logic                           opened_r;

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep one basis, start sessions only after an idle cycle, as the session control does, and
  // run until a free stop
  always_ff @(posedge i_clk) begin
    basis_r <= i_basis;
    if (!i_rst_n) begin
      running_r     <= 1'b0;
      was_running_r <= 1'b0;
      opened_r      <= 1'b0;
    end else begin
      running_r     <= running && !i_stop;
      was_running_r <= running;
      opened_r      <= opened_r || i_session_start;
    end
  end

  assign running = running_r || i_session_start;

  m_basis_held :
  assume property (@(posedge i_clk) !started_r || i_basis == basis_r);
  m_start_idle :
  assume property (@(posedge i_clk) !i_session_start || !(running_r || was_running_r));
  // Keep the offsets near round zero, which reaches every case of the rules at these sizes,
  // and give records to one kind of qubit. The intake passes no record before the first
  // session, because it takes records only while a session runs.
  logic [N_QUBITS-1:0]            qubit_valid;
  logic [N_QUBITS-1:0][SEQ_W-1:0] qubit_offset;

  for (genvar q = 0; q < N_QUBITS; q++) begin : g_record
    assign qubit_valid[q]  = i_qubit_valid[q] && opened_r && ((q < N_DATA) == DATA_RECORDS);
    assign qubit_offset[q] = SEQ_W'($signed(i_qubit_offset[q]));
  end

  m_small_session :
  assume property (@(posedge i_clk)
      i_n_rounds <= ROUND_W'(ROUNDS_MAX) && i_round_timeout <= ROUND_TIMEOUT_W'(TIMEOUT_MAX));

  // The unit is elaborated alone with D set, so the harness passes no parameter to it
  etq_dec_rounds u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_session_start  (i_session_start),
      .i_running        (running),
      .i_basis          (i_basis),
      .i_n_rounds       (i_n_rounds),
      .i_round_timeout  (i_round_timeout),
      .i_qubit_valid    (qubit_valid),
      .i_qubit_offset   (qubit_offset),
      .i_qubit_state    (i_qubit_state),
      .i_qubit_aborted  (i_qubit_aborted),
      .o_row_valid      (row_valid),
      .i_row_ready      (i_row_ready),
      .o_row_defects    (row_defects),
      .o_row_last       (row_last),
      .o_type_empty     (type_empty),
      .o_rounds_done    (rounds_done),
      .o_data_valid     (data_valid),
      .o_data_bits      (data_bits),
      .o_backlog        (backlog),
      .o_timeout        (timeout),
      .o_count_stale    (count_stale),
      .o_count_early    (count_early),
      .o_count_duplicate(count_duplicate),
      .o_count_missing  (count_missing)
  );

  etq_dec_rounds_rules #(
      .D(D)
  ) u_rules (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_session_start  (i_session_start),
      .i_running        (running),
      .i_basis          (i_basis),
      .i_n_rounds       (i_n_rounds),
      .i_round_timeout  (i_round_timeout),
      .i_qubit_valid    (qubit_valid),
      .i_qubit_offset   (qubit_offset),
      .i_qubit_aborted  (i_qubit_aborted),
      .i_row_valid      (row_valid),
      .i_row_ready      (i_row_ready),
      .i_row_last       (row_last),
      .i_rounds_done    (rounds_done),
      .i_data_valid     (data_valid),
      .i_backlog        (backlog),
      .i_timeout        (timeout),
      .i_count_stale    (count_stale),
      .i_count_early    (count_early),
      .i_count_duplicate(count_duplicate),
      .i_count_missing  (count_missing)
  );

endmodule
