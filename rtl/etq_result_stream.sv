// Result stream

module etq_result_stream
  import etq_pkg::*;
#(
    parameter int N_TONES = 16
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  etq_result_t [              N_TONES-1:0] i_record,
    output logic        [     N_TONES*RECORD_W-1:0] o_tdata,
    output logic        [N_TONES*RECORD_KEEP_W-1:0] o_tkeep,
    output logic                                    o_tvalid,
    input  logic                                    i_tready,
    output logic        [              N_TONES-1:0] o_drop
);

  localparam int STAGE_DEPTH = 16;
  localparam int STAGE_CELLS = STAGE_DEPTH + 1;
  localparam int STAGE_PTR_W = $clog2(STAGE_CELLS);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // Step a pointer around the staging cells
  function automatic logic [STAGE_PTR_W-1:0] advance(input logic [STAGE_PTR_W-1:0] pointer,
                                                     input logic step);
    logic [STAGE_PTR_W:0] sum;
    sum = (STAGE_PTR_W + 1)'(pointer) + (STAGE_PTR_W + 1)'(step);
    if (sum >= (STAGE_PTR_W + 1)'(STAGE_CELLS)) sum = sum - (STAGE_PTR_W + 1)'(STAGE_CELLS);
    return sum[STAGE_PTR_W-1:0];
  endfunction

  // Fields kept in staging, the tone being known from the slot
  typedef struct packed {
    logic                    aborted;
    logic                    truncated;
    logic                    leak;
    logic                    state;
    logic [SEQ_W-1:0]        seq;
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } staged_t;

  logic                  load;
  logic    [N_TONES-1:0] slot_valid_r;
  staged_t [N_TONES-1:0] slot_r;
  logic    [N_TONES-1:0] drop_nxt;
  logic    [N_TONES-1:0] drop_r;

  // Offer a new transfer when the last one is gone or taken
  assign load = !o_tvalid || i_tready;

  for (genvar t = 0; t < N_TONES; t++) begin : g_tone
    staged_t     [   STAGE_CELLS-1:0] stage_r;
    staged_t     [2**STAGE_PTR_W-1:0] stage_all;
    staged_t                          incoming;
    logic        [   STAGE_PTR_W-1:0] head_r;
    logic        [   STAGE_PTR_W-1:0] tail_r;
    logic        [ STAGE_COUNT_W-1:0] count_r;
    logic                             pop;
    logic                             keep;
    etq_record_t                      record;

    always_comb begin
      incoming.aborted = i_record[t].aborted;
      incoming.truncated = i_record[t].truncated;
      incoming.leak = i_record[t].leak;
      incoming.state = i_record[t].state;
      incoming.seq = i_record[t].seq;
      incoming.q = i_record[t].q;
      incoming.i = i_record[t].i;
    end

    // Write the cell at the tail from registered state only. The spare cell keeps it clear of
    // every staged record, so i_tready decides only whether the write is kept.
    for (genvar c = 0; c < STAGE_CELLS; c++) begin : g_cell
      always_ff @(posedge i_clk) begin
        if (i_record[t].valid && tail_r == STAGE_PTR_W'(c)) stage_r[c] <= incoming;
      end
    end

    // Keep the record when this cycle's load leaves room, and drop it otherwise
    assign pop = load && count_r != '0;
    assign keep = i_record[t].valid && (count_r != STAGE_COUNT_W'(STAGE_DEPTH) || pop);
    assign drop_nxt[t] = i_record[t].valid && !keep;

    // Advance the staging pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r  <= '0;
        tail_r  <= '0;
        count_r <= '0;
      end else begin
        head_r  <= advance(head_r, pop);
        tail_r  <= advance(tail_r, keep);
        count_r <= count_r - STAGE_COUNT_W'(pop) + STAGE_COUNT_W'(keep);
      end
    end

    // Load the transfer slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) slot_valid_r[t] <= 1'b0;
      else if (load) slot_valid_r[t] <= count_r != '0;
    end

    always_comb begin
      stage_all = '0;
      stage_all[STAGE_CELLS-1:0] = stage_r;
    end

    always_ff @(posedge i_clk) begin
      if (pop) slot_r[t] <= stage_all[head_r];
    end

    always_comb begin
      record = '0;
      record.aborted = slot_r[t].aborted;
      record.truncated = slot_r[t].truncated;
      record.leak = slot_r[t].leak;
      record.state = slot_r[t].state;
      record.tone = TONE_IDX_W'(t);
      record.seq = slot_r[t].seq;
      record.q = slot_r[t].q;
      record.i = slot_r[t].i;
    end

    assign o_tdata[RECORD_W*t+:RECORD_W] = slot_valid_r[t] ? record : '0;
    assign o_tkeep[RECORD_KEEP_W*t+:RECORD_KEEP_W] = {RECORD_KEEP_W{slot_valid_r[t]}};
  end

  // Register the drops for the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_r <= '0;
    else drop_r <= drop_nxt;
  end

  assign o_tvalid = |slot_valid_r;
  assign o_drop   = drop_r;

  // Stream rules
  logic stall;

  assign stall = o_tvalid && !i_tready;

  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> o_tvalid);
  a_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> $stable({o_tdata, o_tkeep}));

  for (genvar t = 0; t < N_TONES; t++) begin : g_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_tone[t].count_r <= STAGE_COUNT_W'(STAGE_DEPTH));
    a_pointers_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(g_tone[t].head_r) < STAGE_CELLS && int'(g_tone[t].tail_r) < STAGE_CELLS &&
        (int'(g_tone[t].head_r) + int'(g_tone[t].count_r) - int'(g_tone[t].tail_r))
        inside {0, STAGE_CELLS});
    a_drop_only_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drop_nxt[t] |-> g_tone[t].count_r == STAGE_COUNT_W'(STAGE_DEPTH) && !i_tready);

`ifndef SYNTHESIS
    // Count the records kept and not yet transferred, for the checks alone
    logic [STAGE_COUNT_W:0] held_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) held_r <= '0;
      else
        held_r <= held_r + (STAGE_COUNT_W + 1)'(g_tone[t].keep) -
          (STAGE_COUNT_W + 1)'(slot_valid_r[t] && i_tready);
    end

    // Every record kept is staged or in the slot until its transfer
    a_records_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r == (STAGE_COUNT_W + 1)'(g_tone[t].count_r) + (STAGE_COUNT_W + 1)'(slot_valid_r[t]));
`endif
  end

endmodule
