// Surface-code decoder top level

module etq_dec_top
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 7,
    parameter  int N_SRC    = 7,
    parameter  int N_SLOTS  = 16,
    localparam int N_DATA   = D * D,
    localparam int N_STAB   = (D * D - 1) / 2,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // AXI4-Lite slave
    input  logic [AXI_ADDR_W-1:0]                            i_s_axil_awaddr,
    input  logic [AXI_PROT_W-1:0]                            i_s_axil_awprot,
    input  logic                                             i_s_axil_awvalid,
    output logic                                             o_s_axil_awready,
    input  logic [AXI_DATA_W-1:0]                            i_s_axil_wdata,
    input  logic [AXI_STRB_W-1:0]                            i_s_axil_wstrb,
    input  logic                                             i_s_axil_wvalid,
    output logic                                             o_s_axil_wready,
    output logic [AXI_RESP_W-1:0]                            o_s_axil_bresp,
    output logic                                             o_s_axil_bvalid,
    input  logic                                             i_s_axil_bready,
    input  logic [AXI_ADDR_W-1:0]                            i_s_axil_araddr,
    input  logic [AXI_PROT_W-1:0]                            i_s_axil_arprot,
    input  logic                                             i_s_axil_arvalid,
    output logic                                             o_s_axil_arready,
    output logic [AXI_DATA_W-1:0]                            o_s_axil_rdata,
    output logic [AXI_RESP_W-1:0]                            o_s_axil_rresp,
    output logic                                             o_s_axil_rvalid,
    input  logic                                             i_s_axil_rready,
    // Result stream inputs
    input  logic [     N_SRC-1:0][     N_SLOTS*RECORD_W-1:0] i_src_tdata,
    input  logic [     N_SRC-1:0][N_SLOTS*RECORD_KEEP_W-1:0] i_src_tkeep,
    input  logic [     N_SRC-1:0]                            i_src_tvalid,
    output logic [     N_SRC-1:0]                            o_src_tready,
    // Decoder records
    output logic [     OUT_W-1:0]                            o_rec_tdata,
    output logic                                             o_rec_tvalid,
    output logic                                             o_rec_tlast,
    input  logic                                             i_rec_tready,
    output logic                                             o_irq
);

  // Port handshakes before the reset gate
  logic                                       axil_awready;
  logic                                       axil_wready;
  logic                                       axil_bvalid;
  logic                                       axil_arready;
  logic                                       axil_rvalid;
  logic [          N_SRC-1:0]                 src_tready;
  logic                                       rec_tvalid;
  logic                                       irq;

  // Settings and session control
  logic                                       ctrl_start;
  logic                                       ctrl_stop;
  logic                                       basis;
  logic [        ROUND_W-1:0]                 n_rounds;
  logic [ROUND_TIMEOUT_W-1:0]                 round_timeout;
  logic [        LIMIT_W-1:0]                 decode_limit;
  logic [       N_QUBITS-1:0]                 map_mapped;
  logic [       N_QUBITS-1:0][ SRC_IDX_W-1:0] map_source;
  logic [       N_QUBITS-1:0][SLOT_IDX_W-1:0] map_slot;
  logic [       N_QUBITS-1:0][     SEQ_W-1:0] map_seq;
  logic                                       session_start;
  logic                                       running;
  logic                                       stopping;
  logic [      SESSION_W-1:0]                 session;

  // Records by qubit
  logic [       N_QUBITS-1:0]                 qubit_valid;
  logic [       N_QUBITS-1:0][     SEQ_W-1:0] qubit_offset;
  logic [       N_QUBITS-1:0]                 qubit_state;
  logic [       N_QUBITS-1:0]                 qubit_aborted;

  // Detector rows and round state
  logic [        N_TYPES-1:0]                 row_valid;
  logic [        N_TYPES-1:0]                 row_ready;
  logic [        N_TYPES-1:0][    N_STAB-1:0] row_defects;
  logic [        N_TYPES-1:0]                 row_last;
  logic [        N_TYPES-1:0]                 type_empty;
  logic [        ROUND_W-1:0]                 rounds_done;
  logic                                       data_valid;
  logic [         N_DATA-1:0]                 data_bits;
  logic                                       backlog;
  logic                                       timeout;
  logic [        EVENT_W-1:0]                 count_stale;
  logic [        EVENT_W-1:0]                 count_early;
  logic [        EVENT_W-1:0]                 count_duplicate;
  logic [        EVENT_W-1:0]                 count_missing;

  // Engines
  logic [        N_TYPES-1:0]                 commit_valid;
  logic [        N_TYPES-1:0]                 commit_ready;
  logic [        N_TYPES-1:0][    N_DATA-1:0] commit_flips;
  logic [        N_TYPES-1:0][    ROWS_W-1:0] commit_rows;
  logic [        N_TYPES-1:0]                 commit_last;
  logic [        N_TYPES-1:0]                 commit_overrun;
  logic [        N_TYPES-1:0]                 engine_busy;
  logic [        N_TYPES-1:0]                 engine_done;

  // Frames and records
  logic [         N_DATA-1:0]                 frame_x;
  logic [         N_DATA-1:0]                 frame_z;
  logic                                       outcome_valid;
  logic                                       outcome;
  logic                                       out_valid;
  logic [          OUT_W-1:0]                 out_data;
  logic                                       drop;
  logic                                       decode_event;
  logic                                       overrun_event;
  logic                                       end_event;

  // Registers
  etq_dec_regs #(
      .D      (D),
      .N_SRC  (N_SRC),
      .N_SLOTS(N_SLOTS)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_axil_awaddr  (i_s_axil_awaddr),
      .i_s_axil_awvalid (i_s_axil_awvalid),
      .o_s_axil_awready (axil_awready),
      .i_s_axil_wdata   (i_s_axil_wdata),
      .i_s_axil_wvalid  (i_s_axil_wvalid),
      .o_s_axil_wready  (axil_wready),
      .o_s_axil_bresp   (o_s_axil_bresp),
      .o_s_axil_bvalid  (axil_bvalid),
      .i_s_axil_bready  (i_s_axil_bready),
      .i_s_axil_araddr  (i_s_axil_araddr),
      .i_s_axil_arvalid (i_s_axil_arvalid),
      .o_s_axil_arready (axil_arready),
      .o_s_axil_rdata   (o_s_axil_rdata),
      .o_s_axil_rresp   (o_s_axil_rresp),
      .o_s_axil_rvalid  (axil_rvalid),
      .i_s_axil_rready  (i_s_axil_rready),
      .o_start          (ctrl_start),
      .o_stop           (ctrl_stop),
      .o_basis          (basis),
      .o_n_rounds       (n_rounds),
      .o_round_timeout  (round_timeout),
      .o_decode_limit   (decode_limit),
      .o_map_mapped     (map_mapped),
      .o_map_source     (map_source),
      .o_map_slot       (map_slot),
      .o_map_seq        (map_seq),
      .i_running        (running),
      .i_stopping       (stopping),
      .i_engine_busy    (engine_busy),
      .i_session        (session),
      .i_rounds_done    (rounds_done),
      .i_frame_x        (frame_x),
      .i_frame_z        (frame_z),
      .i_outcome_valid  (outcome_valid),
      .i_outcome        (outcome),
      .i_count_stale    (count_stale),
      .i_count_early    (count_early),
      .i_count_duplicate(count_duplicate),
      .i_count_missing  (count_missing),
      .i_timeout        (timeout),
      .i_backlog        (backlog),
      .i_overrun        (overrun_event),
      .i_drop           (drop),
      .i_decode         (decode_event),
      .i_end            (end_event),
      .o_irq            (irq)
  );

  // Record intake
  etq_dec_intake #(
      .D      (D),
      .N_SRC  (N_SRC),
      .N_SLOTS(N_SLOTS)
  ) u_intake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_src_tdata    (i_src_tdata),
      .i_src_tkeep    (i_src_tkeep),
      .i_src_tvalid   (i_src_tvalid),
      .o_src_tready   (src_tready),
      .i_running      (running),
      .i_map_mapped   (map_mapped),
      .i_map_source   (map_source),
      .i_map_slot     (map_slot),
      .i_map_seq      (map_seq),
      .o_qubit_valid  (qubit_valid),
      .o_qubit_offset (qubit_offset),
      .o_qubit_state  (qubit_state),
      .o_qubit_aborted(qubit_aborted)
  );

  // Round assembly and detector rows
  etq_dec_rounds #(
      .D(D)
  ) u_rounds (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_session_start  (session_start),
      .i_running        (running),
      .i_basis          (basis),
      .i_n_rounds       (n_rounds),
      .i_round_timeout  (round_timeout),
      .i_qubit_valid    (qubit_valid),
      .i_qubit_offset   (qubit_offset),
      .i_qubit_state    (qubit_state),
      .i_qubit_aborted  (qubit_aborted),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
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

  // Window decoders, one per stabilizer type. They start no decode outside a running session,
  // so rows left in a window after a STOP or BACKLOG are never committed.
  for (genvar stab_type = 0; stab_type < N_TYPES; stab_type++) begin : g_engine
    etq_dec_engine #(
        .D        (D),
        .STAB_TYPE(stab_type)
    ) u_engine (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_session_start (session_start),
        .i_time_boundary (basis != 1'(stab_type)),
        .i_stop          (!running),
        .i_decode_limit  (decode_limit),
        .i_row_valid     (row_valid[stab_type]),
        .o_row_ready     (row_ready[stab_type]),
        .i_row_defects   (row_defects[stab_type]),
        .i_row_last      (row_last[stab_type]),
        .o_commit_valid  (commit_valid[stab_type]),
        .i_commit_ready  (commit_ready[stab_type]),
        .o_commit_flips  (commit_flips[stab_type]),
        .o_commit_rows   (commit_rows[stab_type]),
        .o_commit_last   (commit_last[stab_type]),
        .o_commit_overrun(commit_overrun[stab_type]),
        .o_busy          (engine_busy[stab_type]),
        .o_done          (engine_done[stab_type])
    );
  end

  // Frames, session state and records
  etq_dec_frame #(
      .D(D)
  ) u_frame (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (ctrl_start),
      .i_stop           (ctrl_stop),
      .i_basis          (basis),
      .i_n_rounds       (n_rounds),
      .o_session_start  (session_start),
      .o_running        (running),
      .o_stopping       (stopping),
      .o_session        (session),
      .i_commit_valid   (commit_valid),
      .o_commit_ready   (commit_ready),
      .i_commit_flips   (commit_flips),
      .i_commit_rows    (commit_rows),
      .i_commit_last    (commit_last),
      .i_commit_overrun (commit_overrun),
      .i_engine_busy    (engine_busy),
      .i_engine_done    (engine_done),
      .i_type_empty     (type_empty),
      .i_data_valid     (data_valid),
      .i_data_bits      (data_bits),
      .i_rounds_done    (rounds_done),
      .i_backlog        (backlog),
      .i_timeout        (timeout),
      .i_count_stale    (count_stale),
      .i_count_early    (count_early),
      .i_count_duplicate(count_duplicate),
      .i_count_missing  (count_missing),
      .i_drop           (drop),
      .o_frame_x        (frame_x),
      .o_frame_z        (frame_z),
      .o_outcome_valid  (outcome_valid),
      .o_outcome        (outcome),
      .o_rec_valid      (out_valid),
      .o_rec_data       (out_data),
      .o_decode         (decode_event),
      .o_overrun        (overrun_event),
      .o_end            (end_event)
  );

  // Output staging
  etq_dec_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (out_valid),
      .i_rec_data  (out_data),
      .o_drop      (drop),
      .o_rec_tdata (o_rec_tdata),
      .o_rec_tvalid(rec_tvalid),
      .o_rec_tlast (o_rec_tlast),
      .i_rec_tready(i_rec_tready)
  );

  // Hold every handshake low while reset is asserted. The units reset on the clock edge, so
  // their registered outputs would otherwise show their old values in the first reset cycle.
  assign o_s_axil_awready = axil_awready && i_rst_n;
  assign o_s_axil_wready  = axil_wready && i_rst_n;
  assign o_s_axil_bvalid  = axil_bvalid && i_rst_n;
  assign o_s_axil_arready = axil_arready && i_rst_n;
  assign o_s_axil_rvalid  = axil_rvalid && i_rst_n;
  assign o_src_tready     = i_rst_n ? src_tready : '0;
  assign o_rec_tvalid     = rec_tvalid && i_rst_n;
  assign o_irq            = irq && i_rst_n;

  // Session states exclusive
  a_session_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(running && stopping));

  // Sessions start only when idle
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) session_start |-> $past(
      !running && !stopping
  ));

  // Idle from the end record on, because a START in that cycle may run in the next
  a_idle_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event |-> !running && !stopping);

endmodule
