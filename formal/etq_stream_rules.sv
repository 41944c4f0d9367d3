// Result stream rules and record accounting

module etq_stream_rules
  import etq_pkg::*;
#(
    parameter int N_TONES = 2,
    // Staging for 16 records, the offered transfer and a result whose drop is reported
    // a cycle after its arrival
    parameter int HELD_MAX = 18,
    // Check the record order, which needs results numbered from zero since reset
    parameter bit CHECK_ORDER = 1'b1
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input etq_result_t [              N_TONES-1:0] i_result,
    input logic        [     N_TONES*RECORD_W-1:0] i_tdata,
    input logic        [N_TONES*RECORD_KEEP_W-1:0] i_tkeep,
    input logic                                    i_tvalid,
    input logic                                    i_tready,
    input logic        [              N_TONES-1:0] i_drop
);

  localparam int COUNT_W = 8;
  localparam int WINDOW = 32;
  localparam int DISTANCE_W = $clog2(WINDOW);

  typedef logic [SEQ_W-1:0] seq_t;

  logic                                    fire;
  logic                                    stall_r;
  logic        [     N_TONES*RECORD_W-1:0] tdata_r;
  logic        [N_TONES*RECORD_KEEP_W-1:0] tkeep_r;
  etq_record_t [              N_TONES-1:0] slot;
  logic        [              N_TONES-1:0] filled;

  assign fire = i_tvalid && i_tready;

  always_comb begin
    for (int t = 0; t < N_TONES; t++) begin
      slot[t]   = i_tdata[RECORD_W*t+:RECORD_W];
      filled[t] = i_tkeep[RECORD_KEEP_W*t+:RECORD_KEEP_W] == '1;
    end
  end

  // Remember the previous cycle
  always_ff @(posedge i_clk) begin
    stall_r <= i_rst_n && i_tvalid && !i_tready;
    tdata_r <= i_tdata;
    tkeep_r <= i_tkeep;
  end

  // Stream handshake
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stall_r || i_tvalid);
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stall_r || (i_tdata == tdata_r && i_tkeep == tkeep_r));
  a_tvalid_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid == (i_tkeep != '0));

  for (genvar t = 0; t < N_TONES; t++) begin : g_tone
    logic [RECORD_KEEP_W-1:0] keep;
    seq_t                     in_next_r;
    seq_t                     out_next_r;
    logic [       WINDOW-1:0] gone_r;
    logic [       WINDOW-1:0] gone_nxt;
    logic [     DISTANCE_W:0] skipped;
    // Only the order check reads the expected number, and simulation leaves it out
    /* verilator lint_off UNUSEDSIGNAL */
    seq_t                     expected;
    /* verilator lint_on UNUSEDSIGNAL */
    seq_t                     seq_r;
    logic [      COUNT_W-1:0] held_r;
    logic                     arrived;
    logic                     arrived_r;
    logic                     dropped;
    logic                     taken;
    logic [      COUNT_W-1:0] quiet_r;

    assign keep    = i_tkeep[RECORD_KEEP_W*t+:RECORD_KEEP_W];
    assign arrived = i_result[t].valid;
    assign dropped = i_drop[t];
    assign taken   = fire && filled[t];

    // Skip the dropped sequence numbers ahead of the next expected record
    always_comb begin
      skipped = (DISTANCE_W + 1)'(WINDOW);
      for (int k = WINDOW - 1; k >= 0; k--) begin
        if (!gone_r[k]) skipped = (DISTANCE_W + 1)'(k);
      end
      expected = out_next_r + seq_t'(skipped);
    end

    // Mark a drop by its distance from the next expected record, a cycle after its arrival
    always_comb begin
      gone_nxt = gone_r;
      if (dropped) gone_nxt[DISTANCE_W'(seq_r-out_next_r)] = 1'b1;
      if (taken) gone_nxt = gone_nxt >> (skipped + 1'b1);
    end

    // Count records into the staging and out of it, and cycles of a drained stream
    always_ff @(posedge i_clk) begin
      arrived_r <= i_rst_n && arrived;
      seq_r     <= i_result[t].seq;
      if (!i_rst_n) begin
        in_next_r  <= '0;
        out_next_r <= '0;
        gone_r     <= '0;
        held_r     <= '0;
        quiet_r    <= '0;
      end else begin
        in_next_r <= in_next_r + seq_t'(arrived);
        held_r <= held_r + COUNT_W'(arrived) - COUNT_W'(dropped) - COUNT_W'(taken);
        gone_r <= gone_nxt;
        if (taken) out_next_r <= slot[t].seq + 1'b1;
        if (arrived || !i_tready) quiet_r <= '0;
        else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
      end
    end

`ifdef FORMAL
    // Results arrive in window order, numbered from zero
    m_sequence :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !arrived || i_result[t].seq == in_next_r);
`endif

    // One record or one drop per result, never more than the staging holds
    a_no_excess :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= COUNT_W'(HELD_MAX));
    a_drop_arrived :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !dropped || arrived_r);
    a_record_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        COUNT_W'(dropped) + COUNT_W'(taken) <= held_r);

    // Records leave in window order, each once, and none is skipped without its drop
    if (CHECK_ORDER) begin : g_order
      a_record_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !taken || (slot[t].seq == expected && slot[t].tone == TONE_IDX_W'(t)));
    end

    a_record_tone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !taken || slot[t].tone == TONE_IDX_W'(t));

    // A stream that is ready and gets no results empties, so no record is lost unseen
    a_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        quiet_r < COUNT_W'(HELD_MAX + 2) || held_r == '0);

    a_keep_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) keep == '0 || keep == '1);

    // Reach a drop, a record taken after a stall, and a record taken as one arrives
    c_drop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) dropped);
    c_taken_after_stall :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) taken && stall_r);
    c_arrive_taken :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) arrived && taken);
    a_empty_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        keep != '0 || i_tdata[RECORD_W*t+:RECORD_W] == '0);
  end

endmodule
