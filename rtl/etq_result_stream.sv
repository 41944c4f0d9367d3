// Result stream

module etq_result_stream
  import etq_pkg::*;
#(
    parameter int N_TONES = 16
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  etq_result_t [    N_TONES-1:0][1:0] i_result,
    output logic        [N_TONES*128-1:0]      o_tdata,
    output logic        [ N_TONES*16-1:0]      o_tkeep,
    output logic                               o_tvalid,
    input  logic                               i_tready,
    output logic        [  2*N_TONES-1:0]      o_drop
);

  localparam int KEEP_W = RECORD_W / 8;
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_CELLS = STAGE_DEPTH + 1;
  localparam int STAGE_PTR_W = $clog2(STAGE_CELLS);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // Step a pointer around the staging cells
  function automatic logic [STAGE_PTR_W-1:0] advance(input logic [STAGE_PTR_W-1:0] pointer,
                                                     input logic [1:0] step);
    logic [STAGE_PTR_W:0] sum;
    sum = (STAGE_PTR_W + 1)'(pointer) + (STAGE_PTR_W + 1)'(step);
    if (sum >= (STAGE_PTR_W + 1)'(STAGE_CELLS)) sum = sum - (STAGE_PTR_W + 1)'(STAGE_CELLS);
    return sum[STAGE_PTR_W-1:0];
  endfunction

  logic                        load;
  logic        [  N_TONES-1:0] slot_valid_r;
  etq_record_t [  N_TONES-1:0] slot_record_r;
  logic        [2*N_TONES-1:0] drop_nxt;
  logic        [2*N_TONES-1:0] drop_r;

  // Offer a new transfer when the last one is gone or taken
  assign load = !o_tvalid || i_tready;

  for (genvar t = 0; t < N_TONES; t++) begin : g_tone
    etq_record_t [   STAGE_CELLS-1:0] stage_r;
    etq_record_t [2**STAGE_PTR_W-1:0] stage_all;
    logic        [   STAGE_PTR_W-1:0] head_r;
    logic        [   STAGE_PTR_W-1:0] tail_r;
    logic        [   STAGE_PTR_W-1:0] next_cell;
    logic        [ STAGE_COUNT_W-1:0] count_r;
    logic        [ STAGE_COUNT_W-1:0] room;
    logic                             pop;
    logic                             swap;
    etq_record_t [               1:0] lane_record;
    etq_record_t                      older;
    etq_record_t                      newer;
    logic                             older_valid;
    logic                             newer_valid;
    logic                             older_lane;
    logic                             write_older;
    logic                             write_newer;
    logic                             keep_older;
    logic                             keep_newer;
    logic        [               1:0] lane_drop;

    // Build the records of both lanes
    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        lane_record[lane] = '0;
        lane_record[lane].i = i_result[t][lane].i;
        lane_record[lane].q = i_result[t][lane].q;
        lane_record[lane].seq = i_result[t][lane].seq;
        lane_record[lane].tone = TONE_IDX_W'(t);
        lane_record[lane].state = i_result[t][lane].state;
        lane_record[lane].leak = i_result[t][lane].leak;
        lane_record[lane].truncated = i_result[t][lane].truncated;
        lane_record[lane].aborted = i_result[t][lane].aborted;
      end
    end

    // Order the two lanes by close offset, lane 0 first on a tie
    assign swap = i_result[t][0].valid && i_result[t][1].valid &&
        i_result[t][1].offset < i_result[t][0].offset;
    assign older_lane = !i_result[t][0].valid || swap;
    assign older_valid = i_result[t][0].valid || i_result[t][1].valid;
    assign newer_valid = i_result[t][0].valid && i_result[t][1].valid;
    assign older = lane_record[older_lane];
    assign newer = lane_record[!older_lane];

    // Write the two cells at the tail from registered state only. The spare cell keeps
    // them clear of every staged record, so i_tready decides only which writes are kept.
    assign next_cell = advance(tail_r, 2'd1);
    assign write_older = older_valid;
    assign write_newer = newer_valid && count_r < STAGE_COUNT_W'(STAGE_DEPTH);

    for (genvar c = 0; c < STAGE_CELLS; c++) begin : g_cell
      always_ff @(posedge i_clk) begin
        if (write_older && tail_r == STAGE_PTR_W'(c)) stage_r[c] <= older;
        else if (write_newer && next_cell == STAGE_PTR_W'(c)) stage_r[c] <= newer;
      end
    end

    // Count the room left after this cycle's load
    assign pop = load && count_r != '0;
    assign room = STAGE_COUNT_W'(STAGE_DEPTH) - count_r + STAGE_COUNT_W'(pop);
    assign keep_older = older_valid && room >= STAGE_COUNT_W'(1);
    assign keep_newer = newer_valid && room >= STAGE_COUNT_W'(2);

    // Drop what finds no room, the newer record first
    always_comb begin
      lane_drop = '0;
      lane_drop[older_lane] = older_valid && !keep_older;
      lane_drop[!older_lane] = newer_valid && !keep_newer;
    end

    assign drop_nxt[2*t+:2] = lane_drop;

    // Advance the staging pointers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r  <= '0;
        tail_r  <= '0;
        count_r <= '0;
      end else begin
        head_r <= advance(head_r, {1'b0, pop});
        tail_r <= advance(tail_r, 2'(keep_older) + 2'(keep_newer));
        count_r <= count_r - STAGE_COUNT_W'(pop) + STAGE_COUNT_W'(keep_older) +
            STAGE_COUNT_W'(keep_newer);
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
      if (pop) slot_record_r[t] <= stage_all[head_r];
    end

    assign o_tdata[RECORD_W*t+:RECORD_W] = slot_valid_r[t] ? slot_record_r[t] : '0;
    assign o_tkeep[KEEP_W*t+:KEEP_W] = {KEEP_W{slot_valid_r[t]}};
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
  a_valid_matches_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid == (o_tkeep != '0));

  for (genvar t = 0; t < N_TONES; t++) begin : g_check
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_tone[t].count_r <= STAGE_COUNT_W'(STAGE_DEPTH));
    a_pointers_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(g_tone[t].head_r) < STAGE_CELLS && int'(g_tone[t].tail_r) < STAGE_CELLS &&
        (int'(g_tone[t].head_r) + int'(g_tone[t].count_r) - int'(g_tone[t].tail_r))
        inside {0, STAGE_CELLS});
    a_kept_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(g_tone[t].keep_older && !g_tone[t].write_older) &&
        !(g_tone[t].keep_newer && !g_tone[t].write_newer));
    a_keep_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tkeep[KEEP_W*t+:KEEP_W] == '0 || o_tkeep[KEEP_W*t+:KEEP_W] == '1);
    a_empty_slot_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tkeep[KEEP_W*t+:KEEP_W] == '0 |-> o_tdata[RECORD_W*t+:RECORD_W] == '0);
  end

endmodule
