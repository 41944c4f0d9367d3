// Result stream proof harness

module etq_fv_result_stream
  import etq_pkg::*;
#(
    parameter int N_TONES = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input etq_result_t [N_TONES-1:0] i_result,
    input logic                      i_tready
);

  logic [     N_TONES*RECORD_W-1:0] tdata;
  logic [N_TONES*RECORD_KEEP_W-1:0] tkeep;
  logic                             tvalid;
  logic [              N_TONES-1:0] drop;

  // Start in reset
  logic                             started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // The unit is elaborated alone with N_TONES set, because the unit's own assertions
  // are read without this harness
  etq_result_stream u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_record(i_result),
      .o_tdata (tdata),
      .o_tkeep (tkeep),
      .o_tvalid(tvalid),
      .i_tready(i_tready),
      .o_drop  (drop)
  );

  etq_stream_rules #(
      .N_TONES(N_TONES)
  ) u_rules (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_result(i_result),
      .i_tdata (tdata),
      .i_tkeep (tkeep),
      .i_tvalid(tvalid),
      .i_tready(i_tready),
      .i_drop  (drop)
  );

  // Tie the low payload bits to the sequence number, so a record that leaves with
  // another record's payload, or a mix of two, shows as a mismatch. The upper I and Q
  // bits stay free and unchecked, to keep the proof fast.
  typedef struct packed {
    logic [SEQ_W-1:0]      i_low;
    logic [SEQ_W-1:0]      q_low;
    logic [TONE_IDX_W-1:0] tone;
    logic                  state;
    logic                  leak;
    logic                  truncated;
    logic                  aborted;
  } tag_t;

  function automatic tag_t tag_of(input etq_record_t record);
    return
    '{
        record.i[SEQ_W-1:0],
        record.q[SEQ_W-1:0],
        record.tone,
        record.state,
        record.leak,
        record.truncated,
        record.aborted
    }
    ;
  endfunction

  function automatic tag_t tag_record(input logic [SEQ_W-1:0] seq, input int tone);
    return '{seq, ~seq, TONE_IDX_W'(tone), seq[0], seq[1], seq[2], seq[3]};
  endfunction

  for (genvar t = 0; t < N_TONES; t++) begin : g_payload
    etq_record_t seen;
    etq_record_t arriving;

    assign seen = tdata[RECORD_W*t+:RECORD_W];

    always_comb begin
      arriving           = '0;
      arriving.i         = i_result[t].i;
      arriving.q         = i_result[t].q;
      arriving.seq       = i_result[t].seq;
      arriving.tone      = TONE_IDX_W'(t);
      arriving.state     = i_result[t].state;
      arriving.leak      = i_result[t].leak;
      arriving.truncated = i_result[t].truncated;
      arriving.aborted   = i_result[t].aborted;
    end

    m_tagged :
    assume property (@(posedge i_clk) !i_result[t].valid || tag_of(
        arriving
    ) == tag_record(
        i_result[t].seq, t
    ));

    a_payload :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !tkeep[RECORD_KEEP_W*t] || tag_of(
        seen
    ) == tag_record(
        seen.seq, t
    ));
  end

endmodule
