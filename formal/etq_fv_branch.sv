// Branch unit proof harness

module etq_fv_branch
  import etq_pkg::*;
#(
    parameter int N_TONES = 2,
    parameter int N_DRIVE = 2,
    // Build the table hold and the result timing into the inputs, or assume them
    parameter bit BUILT_IN_INPUTS = 1'b1
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_start,
    input logic                              i_stop,
    // Free results, the cut of the readout datapath
    input etq_result_t   [      N_TONES-1:0] i_result,
    input etq_wait_cmd_t [      N_DRIVE-1:0] i_wait_cmd,
    // Symbolic table, held for the whole trace
    input etq_entry_t    [TABLE_ENTRIES-1:0] i_table
);

  logic         [ WORD_COUNT_W-1:0] word;
  logic                             running;
  logic                             run_start;
  logic                             preroll;
  logic                             run_stop;
  logic                             stopping;
  logic                             idle;
  logic                             start_held;
  etq_outcome_t [      N_DRIVE-1:0] outcome;
  etq_start_t   [      N_DRIVE-1:0] fb_start;
  logic         [      N_DRIVE-1:0] timeout;
  logic         [      N_DRIVE-1:0] collision;
  etq_result_t  [      N_TONES-1:0] result;
  etq_entry_t   [TABLE_ENTRIES-1:0] table_held;

  // Start in reset
  logic                             started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  etq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_stop      (i_stop),
      .o_word      (word),
      .o_running   (running),
      .o_start     (run_start),
      .o_preroll   (preroll),
      .o_stop      (run_stop),
      .o_stopping  (stopping),
      .o_idle      (idle),
      .o_start_held(start_held)
  );

  // The unit is elaborated alone with its sizes set, because the unit's own
  // assertions are read without this harness
  etq_branch u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_word     (word),
      .i_running  (running),
      .i_start    (run_start),
      .i_stop     (run_stop),
      .i_result   (result),
      .i_wait_cmd (i_wait_cmd),
      .i_table    (table_held),
      .o_outcome  (outcome),
      .o_fb_start (fb_start),
      .o_timeout  (timeout),
      .o_collision(collision)
  );

  etq_arm_rules #(
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_rules (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_word     (word),
      .i_running  (running),
      .i_start    (run_start),
      .i_stop     (run_stop),
      .i_result   (result),
      .i_wait_cmd (i_wait_cmd),
      .i_table    (table_held),
      .i_outcome  (outcome),
      .i_fb_start (fb_start),
      .i_timeout  (timeout),
      .i_collision(collision)
  );

  // Hold the table, with entries from ENTRIES_LIVE on disabled so that the first-match
  // search stays small enough to prove at the hand-off depth
  localparam int ENTRIES_LIVE = 8;

  etq_entry_t [TABLE_ENTRIES-1:0] table_r;

  always_ff @(posedge i_clk) table_r <= table_held;

  // Results arrive RESULT_LATENCY after their close word, which was a running word after
  // the pre-roll
  logic [RESULT_LATENCY-1:0] counted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) counted_r <= '0;
    else counted_r <= {counted_r[RESULT_LATENCY-2:0], running && !preroll};
  end

  // Both forms admit the same traces. The bounded proof with ABC runs faster on the first,
  // and the cover run with yices on the second.
  if (BUILT_IN_INPUTS) begin : g_built_in
    // Take the table of the first cycle, and gate each result to its arrival cycle
    always_comb begin
      table_held = started_r ? table_r : i_table;
      for (int e = ENTRIES_LIVE; e < TABLE_ENTRIES; e++) table_held[e].enable = 1'b0;
      for (int t = 0; t < N_TONES; t++) begin
        result[t]       = i_result[t];
        result[t].valid = i_result[t].valid && counted_r[RESULT_LATENCY-1];
        if (result[t].valid) result[t].word = word[TAG_W-1:0] - TAG_W'(RESULT_LATENCY);
      end
    end
  end else begin : g_assumed
    assign table_held = i_table;
    assign result     = i_result;

    always_comb begin
      if (started_r) assume (i_table == table_r);
      for (int e = ENTRIES_LIVE; e < TABLE_ENTRIES; e++) assume (!i_table[e].enable);
      for (int t = 0; t < N_TONES; t++) begin
        if (i_result[t].valid) begin
          assume (counted_r[RESULT_LATENCY-1]);
          assume (i_result[t].word == word[TAG_W-1:0] - TAG_W'(RESULT_LATENCY));
        end
      end
    end
  end

endmodule
