// Decoder record intake

module etq_dec_intake
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 7,
    parameter  int N_SRC    = 7,
    parameter  int N_SLOTS  = 16,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic [   N_SRC-1:0][     N_SLOTS*RECORD_W-1:0] i_src_tdata,
    input  logic [   N_SRC-1:0][N_SLOTS*RECORD_KEEP_W-1:0] i_src_tkeep,
    input  logic [   N_SRC-1:0]                            i_src_tvalid,
    output logic [   N_SRC-1:0]                            o_src_tready,
    input  logic                                           i_running,
    input  logic [N_QUBITS-1:0]                            i_map_mapped,
    input  logic [N_QUBITS-1:0][            SRC_IDX_W-1:0] i_map_source,
    input  logic [N_QUBITS-1:0][           SLOT_IDX_W-1:0] i_map_slot,
    input  logic [N_QUBITS-1:0][                SEQ_W-1:0] i_map_seq,
    output logic [N_QUBITS-1:0]                            o_qubit_valid,
    output logic [N_QUBITS-1:0][                SEQ_W-1:0] o_qubit_offset,
    output logic [N_QUBITS-1:0]                            o_qubit_state,
    output logic [N_QUBITS-1:0]                            o_qubit_aborted
);

  // The slot table is indexed by {source, slot}, so the map fields select it directly
  localparam int SLOT_INDEX_W = SRC_IDX_W + SLOT_IDX_W;
  localparam int TABLE_SIZE = 2 ** SLOT_INDEX_W;

  // Fields of a record slot that the decoder reads
  typedef struct packed {
    logic             filled;
    logic             aborted;
    logic             state;
    logic [SEQ_W-1:0] seq;
  } slot_t;

  logic                              tready_r;
  slot_t [TABLE_SIZE-1:0]            table_w;
  logic  [  N_QUBITS-1:0]            pick_valid_r;
  logic  [  N_QUBITS-1:0]            pick_state_r;
  logic  [  N_QUBITS-1:0]            pick_aborted_r;
  logic  [  N_QUBITS-1:0][SEQ_W-1:0] pick_seq_r;

  // Accept from the second cycle after reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tready_r <= 1'b0;
    else tready_r <= 1'b1;
  end

  assign o_src_tready = {N_SRC{tready_r}};

  // Register the used fields of every slot, filled only for a transfer taken in a session
  for (genvar index = 0; index < TABLE_SIZE; index++) begin : g_slot
    localparam int SOURCE = index / (2 ** SLOT_IDX_W);
    localparam int SLOT = index % (2 ** SLOT_IDX_W);

    if (SOURCE < N_SRC && SLOT < N_SLOTS) begin : g_used
      // Only the sequence number, state and ABORTED are read, and the I and Q sums are not
      // verilator lint_off UNUSEDSIGNAL
      etq_record_t             record;
      // verilator lint_on UNUSEDSIGNAL
      logic                    filled_r;
      logic                    aborted_r;
      logic                    state_r;
      logic        [SEQ_W-1:0] seq_r;

      assign record = i_src_tdata[SOURCE][RECORD_W*SLOT+:RECORD_W];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) filled_r <= 1'b0;
        else
          filled_r <= i_src_tvalid[SOURCE] && tready_r &&
              i_src_tkeep[SOURCE][RECORD_KEEP_W*SLOT] && i_running;
      end

      always_ff @(posedge i_clk) begin
        aborted_r <= record.aborted;
        state_r   <= record.state;
        seq_r     <= record.seq;
      end

      assign table_w[index] = '{
              filled: filled_r,
              aborted: aborted_r,
              state: state_r,
              seq: seq_r
          };
    end else begin : g_absent
      assign table_w[index] = '0;
    end
  end

  // Select each qubit's slot by its map entry
  for (genvar q = 0; q < N_QUBITS; q++) begin : g_qubit
    logic  [SLOT_INDEX_W-1:0] index;
    logic                     usable;
    slot_t                    picked;

    assign index = {i_map_source[q], i_map_slot[q]};
    assign usable = i_map_mapped[q] && int'(i_map_source[q]) < N_SRC &&
        int'(i_map_slot[q]) < N_SLOTS;
    assign picked = table_w[index];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) pick_valid_r[q] <= 1'b0;
      else pick_valid_r[q] <= usable && picked.filled;
    end

    always_ff @(posedge i_clk) begin
      pick_state_r[q]   <= picked.state;
      pick_aborted_r[q] <= picked.aborted;
      pick_seq_r[q]     <= picked.seq;
    end

    // Form the offset from the qubit's sequence base
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) o_qubit_valid[q] <= 1'b0;
      else o_qubit_valid[q] <= pick_valid_r[q];
    end

    always_ff @(posedge i_clk) begin
      o_qubit_offset[q]  <= pick_seq_r[q] - i_map_seq[q];
      o_qubit_state[q]   <= pick_state_r[q];
      o_qubit_aborted[q] <= pick_aborted_r[q];
    end
  end

  // Input rules
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !tready_r);

  a_tready_high_after_reset :
  assert property (@(posedge i_clk) i_rst_n |=> tready_r);

  for (genvar q = 0; q < N_QUBITS; q++) begin : g_check
    a_unmapped_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_map_mapped[q] |=> !pick_valid_r[q]);
  end

endmodule
