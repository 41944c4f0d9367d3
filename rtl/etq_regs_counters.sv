// Event counters and sticky errors

module etq_regs_counters
  import etq_pkg::*;
#(
    parameter  int N_LINES  = 2,
    parameter  int N_TONES  = 16,
    parameter  int N_DRIVE  = 16,
    localparam int N_QUEUES = N_TONES + N_DRIVE,
    localparam int N_CLOSES = N_TONES * SAMPLES_PER_WORD
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Timebase stop cycle
    input  logic                                i_stop,
    // Events, one bit per source
    input  logic [N_QUEUES-1:0]                 i_late,
    input  logic [N_QUEUES-1:0]                 i_illegal,
    input  logic [ N_DRIVE-1:0]                 i_timeout,
    input  logic [ N_DRIVE-1:0]                 i_branch_collision,
    input  logic [ N_DRIVE-1:0]                 i_player_collision,
    input  logic [N_CLOSES-1:0]                 i_overlap,
    input  logic [ N_TONES-1:0]                 i_drop,
    input  logic [ N_LINES-1:0]                 i_adc_gap,
    input  logic [ N_DRIVE-1:0]                 i_dac_stall,
    input  logic                                i_queue_full,
    // Register writes
    input  logic [   ERR_W-1:0]                 i_error_clear,
    input  logic [COUNTERS-1:0]                 i_count_clear,
    input  logic [   ERR_W-1:0]                 i_irq_enable,
    // Register values
    output logic [   ERR_W-1:0]                 o_error,
    output logic [COUNTERS-1:0][AXI_DATA_W-1:0] o_count,
    output logic                                o_irq
);

  localparam int EVENT_MAX_W = MAX_TONES * SAMPLES_PER_WORD;
  localparam int STEP_W = $clog2(EVENT_MAX_W + 1);

  // Add the bits as a balanced tree
  function automatic logic [STEP_W-1:0] count_ones(input logic [EVENT_MAX_W-1:0] bits);
    logic [EVENT_MAX_W-1:0][STEP_W-1:0] partial;
    for (int b = 0; b < EVENT_MAX_W; b++) partial[b] = STEP_W'(bits[b]);
    for (int span = EVENT_MAX_W / 2; span >= 1; span = span / 2) begin
      for (int b = 0; b < span; b++) partial[b] = partial[2*b] + partial[2*b+1];
    end
    return partial[0];
  endfunction

  logic [N_DRIVE-1:0] branch_collision_r;
  logic [N_DRIVE-1:0] collision;
  logic [COLLISION_LEAD-1:0][N_DRIVE-1:0] collision_word_r;
  logic [N_DRIVE-1:0] collision_due;
  logic [COUNTERS-1:0][EVENT_MAX_W-1:0] source;
  logic [COUNTERS-1:0][STEP_W-1:0] step_nxt;
  logic [COUNTERS-1:0][STEP_W-1:0] step_r;
  logic [ERR_W-1:0] raise;
  logic [ERR_W-1:0] error_nxt;
  logic [ERR_W-1:0] error_r;
  logic [COUNTERS-1:0][AXI_DATA_W-1:0] count_nxt;
  logic [COUNTERS-1:0][AXI_DATA_W-1:0] count_r;
  logic irq_r;

  // Align the branch collision with the player's for the same start. A hand-off in the stop
  // cycle starts a word after the stop word, so its collision is dropped here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) branch_collision_r <= '0;
    else branch_collision_r <= i_branch_collision & ~{N_DRIVE{i_stop}};
  end

  // Count one collision per channel and word
  assign collision = branch_collision_r | i_player_collision;

  // Carry each collision to the cycle in which W reads its word. The stop cycle counts the
  // stop word's own entry and clears the rest, because their words never play.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) collision_word_r <= '0;
    else if (i_stop) collision_word_r <= '0;
    else collision_word_r <= {collision_word_r[COLLISION_LEAD-2:0], collision};
  end

  assign collision_due = collision_word_r[COLLISION_LEAD-1];

  // Gather event sources
  always_comb begin
    source = '0;
    source[COUNT_LATE][N_QUEUES-1:0] = i_late;
    source[COUNT_TIMEOUT][N_DRIVE-1:0] = i_timeout;
    source[COUNT_DROP][N_TONES-1:0] = i_drop;
    source[COUNT_COLLISION][N_DRIVE-1:0] = collision_due;
    source[COUNT_OVERLAP][N_CLOSES-1:0] = i_overlap;
    source[COUNT_ILLEGAL][N_QUEUES-1:0] = i_illegal;
    source[COUNT_ADC_GAP][N_LINES-1:0] = i_adc_gap;
    source[COUNT_DAC_STALL][N_DRIVE-1:0] = i_dac_stall;
    for (int k = 0; k < COUNTERS; k++) step_nxt[k] = count_ones(source[k]);
  end

  // Count events of one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_r <= '0;
    else step_r <= step_nxt;
  end

  // Raise sticky bits from the counted events
  always_comb begin
    raise = '0;
    raise[ERR_LATE] = step_r[COUNT_LATE] != '0;
    raise[ERR_ILLEGAL] = step_r[COUNT_ILLEGAL] != '0;
    raise[ERR_QUEUE_FULL] = i_queue_full;
    raise[ERR_TIMEOUT] = step_r[COUNT_TIMEOUT] != '0;
    raise[ERR_OVERLAP] = step_r[COUNT_OVERLAP] != '0;
    raise[ERR_COLLISION] = step_r[COUNT_COLLISION] != '0;
    raise[ERR_DROP] = step_r[COUNT_DROP] != '0;
    raise[ERR_ADC_GAP] = step_r[COUNT_ADC_GAP] != '0;
    raise[ERR_DAC_STALL] = step_r[COUNT_DAC_STALL] != '0;
  end

  // Let a clear win over the registered step, so it drops every event from before the write
  assign error_nxt = (error_r | raise) & ~i_error_clear;

  // Add each step, saturating, with a clear winning as it does for ERROR
  for (genvar k = 0; k < COUNTERS; k++) begin : g_count
    etq_sat_count #(
        .COUNT_W(AXI_DATA_W),
        .STEP_W (STEP_W)
    ) u_count (
        .i_count(count_r[k]),
        .i_step (step_r[k]),
        .i_clear(i_count_clear[k]),
        .o_count(count_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
      count_r <= '0;
      irq_r   <= 1'b0;
    end else begin
      error_r <= error_nxt;
      count_r <= count_nxt;
      irq_r   <= |(error_r & i_irq_enable);
    end
  end

  assign o_error = error_r;
  assign o_count = count_r;
  assign o_irq   = irq_r;

  // Counters saturate and never wrap, sticky bits stay until cleared
  for (genvar k = 0; k < COUNTERS; k++) begin : g_count_check
    logic [AXI_DATA_W:0] full_sum;

    assign full_sum = {1'b0, count_r[k]} + (AXI_DATA_W + 1)'(step_r[k]);

    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_count_clear[k] |-> count_nxt[k] >= count_r[k]);
    a_split_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_count_clear[k] |-> count_nxt[k] == (full_sum[AXI_DATA_W] ? '1 : full_sum[AXI_DATA_W-1:0]));
  end
  for (genvar b = 0; b < ERR_W; b++) begin : g_error_check
    a_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        error_r[b] && !i_error_clear[b] |=> error_r[b]);
  end

  // Check that the cycle after a stop brings no collision
  a_collision_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |=> collision == '0);

`ifndef SYNTHESIS
  localparam int DRAIN_COUNT_W = $clog2(STOP_DRAIN + 1);

  logic [COLLISION_LEAD-1:0][N_DRIVE-1:0] collision_seen_r;
  logic [COLLISION_LEAD-1:0] stop_seen_r;
  logic [DRAIN_COUNT_W-1:0] drain_left_r;

  // Delay collisions and stops and track the drain, for the checks alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collision_seen_r <= '0;
      stop_seen_r      <= '0;
      drain_left_r     <= '0;
    end else begin
      collision_seen_r <= {collision_seen_r[COLLISION_LEAD-2:0], collision};
      stop_seen_r      <= {stop_seen_r[COLLISION_LEAD-2:0], i_stop};
      if (i_stop) drain_left_r <= DRAIN_COUNT_W'(STOP_DRAIN);
      else if (drain_left_r != '0) drain_left_r <= drain_left_r - DRAIN_COUNT_W'(1);
    end
  end

  // Count each collision on its own word unless a stop came first, and none in the drain
  a_collision_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_seen_r == '0 |-> collision_due == collision_seen_r[COLLISION_LEAD-1]);
  a_drain_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_left_r != '0 |-> collision_due == '0);
`endif

endmodule
