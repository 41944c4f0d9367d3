// Decoder registers

module etq_dec_regs
  import etq_pkg::*;
  import etq_dec_pkg::*;
#(
    parameter  int D        = 7,
    parameter  int N_SRC    = 7,
    parameter  int N_SLOTS  = 16,
    localparam int N_DATA   = D * D,
    localparam int N_QUBITS = 2 * D * D - 1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // AXI4-Lite slave
    input  logic [     AXI_ADDR_W-1:0]                 i_s_axil_awaddr,
    input  logic                                       i_s_axil_awvalid,
    output logic                                       o_s_axil_awready,
    input  logic [     AXI_DATA_W-1:0]                 i_s_axil_wdata,
    input  logic                                       i_s_axil_wvalid,
    output logic                                       o_s_axil_wready,
    output logic [     AXI_RESP_W-1:0]                 o_s_axil_bresp,
    output logic                                       o_s_axil_bvalid,
    input  logic                                       i_s_axil_bready,
    input  logic [     AXI_ADDR_W-1:0]                 i_s_axil_araddr,
    input  logic                                       i_s_axil_arvalid,
    output logic                                       o_s_axil_arready,
    output logic [     AXI_DATA_W-1:0]                 o_s_axil_rdata,
    output logic [     AXI_RESP_W-1:0]                 o_s_axil_rresp,
    output logic                                       o_s_axil_rvalid,
    input  logic                                       i_s_axil_rready,
    // Session control and settings
    output logic                                       o_start,
    output logic                                       o_stop,
    output logic                                       o_basis,
    output logic [        ROUND_W-1:0]                 o_n_rounds,
    output logic [ROUND_TIMEOUT_W-1:0]                 o_round_timeout,
    output logic [        LIMIT_W-1:0]                 o_decode_limit,
    output logic [       N_QUBITS-1:0]                 o_map_mapped,
    output logic [       N_QUBITS-1:0][ SRC_IDX_W-1:0] o_map_source,
    output logic [       N_QUBITS-1:0][SLOT_IDX_W-1:0] o_map_slot,
    output logic [       N_QUBITS-1:0][     SEQ_W-1:0] o_map_seq,
    // Status
    input  logic                                       i_running,
    input  logic                                       i_stopping,
    input  logic [        N_TYPES-1:0]                 i_engine_busy,
    input  logic [      SESSION_W-1:0]                 i_session,
    input  logic [        ROUND_W-1:0]                 i_rounds_done,
    input  logic [         N_DATA-1:0]                 i_frame_x,
    input  logic [         N_DATA-1:0]                 i_frame_z,
    input  logic                                       i_outcome_valid,
    input  logic                                       i_outcome,
    // Events
    input  logic [        EVENT_W-1:0]                 i_count_stale,
    input  logic [        EVENT_W-1:0]                 i_count_early,
    input  logic [        EVENT_W-1:0]                 i_count_duplicate,
    input  logic [        EVENT_W-1:0]                 i_count_missing,
    input  logic                                       i_timeout,
    input  logic                                       i_backlog,
    input  logic                                       i_overrun,
    input  logic                                       i_drop,
    input  logic                                       i_decode,
    input  logic                                       i_end,
    output logic                                       o_irq
);

  // Address fields
  localparam int WORD_LSB = 2;
  localparam int GLOBAL_TOP = 8;
  localparam int GLOBAL_IDX_W = GLOBAL_TOP - WORD_LSB;
  localparam int GLOBAL_WORDS = 2 ** GLOBAL_IDX_W;
  localparam int MAP_TOP = $clog2(int'(DREG_MAP_BASE));
  localparam int MAP_IDX_W = $clog2(N_QUBITS);
  localparam int MAP_WORDS = 2 ** MAP_IDX_W;
  localparam int STEP_W = EVENT_W;

  // Global registers by word
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ID = DREG_ID[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_BUILD = DREG_BUILD[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_CTRL = DREG_CTRL[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_STATUS = DREG_STATUS[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ERROR = DREG_ERROR[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_IRQ_ENABLE = DREG_IRQ_ENABLE[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_CONFIG = DREG_CONFIG[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_N_ROUNDS = DREG_N_ROUNDS[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ROUND_TIMEOUT =
      DREG_ROUND_TIMEOUT[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_DECODE_LIMIT =
      DREG_DECODE_LIMIT[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ROUNDS = DREG_ROUNDS[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_SESSION = DREG_SESSION[GLOBAL_TOP-1:WORD_LSB];
  localparam int COUNT_FIRST = int'(DREG_COUNT_BASE) >> WORD_LSB;
  localparam int FRAME_X_FIRST = int'(DREG_FRAME_X_BASE) >> WORD_LSB;
  localparam int FRAME_Z_FIRST = int'(DREG_FRAME_Z_BASE) >> WORD_LSB;

  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam logic [AXI_DATA_W-1:0] BUILD_VALUE = {
    DEC_BLOCK_VERSION, 8'(N_SLOTS), 8'(N_SRC), 8'(D)
  };
  localparam map_entry_t MAP_FIELDS = '{
      mapped: 1'b1,
      reserved: '0,
      source: '1,
      slot: '1,
      seq: '1
  };

  // Mark the global words that exist
  function automatic logic [GLOBAL_WORDS-1:0] global_map();
    logic [GLOBAL_WORDS-1:0] words;
    words = '0;
    for (int w = int'(GLOBAL_ID); w <= int'(GLOBAL_SESSION); w++) words[w] = 1'b1;
    for (int k = 0; k < DEC_COUNTERS; k++) words[COUNT_FIRST+k] = 1'b1;
    for (int w = 0; w < FRAME_WORDS; w++) begin
      words[FRAME_X_FIRST+w] = 1'b1;
      words[FRAME_Z_FIRST+w] = 1'b1;
    end
    return words;
  endfunction

  localparam logic [GLOBAL_WORDS-1:0] GLOBAL_MAPPED = global_map();

  typedef struct packed {
    logic mapped;
    logic globals;
    logic map;
  } access_t;

  // Decode the region of an address
  function automatic access_t decode(input logic [AXI_ADDR_W-1:0] addr);
    access_t access;
    logic [GLOBAL_IDX_W-1:0] global_index;
    global_index = addr[GLOBAL_TOP-1:WORD_LSB];
    access = '0;
    access.globals = addr[AXI_ADDR_W-1:GLOBAL_TOP] == '0 && GLOBAL_MAPPED[global_index];
    access.map = addr[AXI_ADDR_W-1:MAP_TOP] == DREG_MAP_BASE[AXI_ADDR_W-1:MAP_TOP] &&
        int'(addr[MAP_TOP-1:WORD_LSB]) < N_QUBITS;
    access.mapped = access.globals || access.map;

    // Leave byte addresses inside a register unmapped
    if (addr[WORD_LSB-1:0] != '0) access = '0;
    return access;
  endfunction

  // Front end strobes
  logic                                             write;
  logic       [     AXI_ADDR_W-1:0]                 write_addr;
  logic       [     AXI_DATA_W-1:0]                 write_data;
  logic                                             write_error;
  logic                                             read_start;
  logic                                             read_select;
  logic       [     AXI_DATA_W-1:0]                 read_data;
  logic                                             read_error;

  // Decoded write
  access_t                                          write_access;
  logic       [   GLOBAL_IDX_W-1:0]                 write_global;
  logic                                             global_write;
  logic                                             write_setting;
  logic                                             setting_write;
  logic                                             busy;

  // Control and settings
  logic                                             start_r;
  logic                                             stop_r;
  logic                                             ctrl_write;
  logic       [      DEC_ERR_W-1:0]                 irq_enable_r;
  logic                                             basis_r;
  logic       [        ROUND_W-1:0]                 n_rounds_r;
  logic       [ROUND_TIMEOUT_W-1:0]                 round_timeout_r;
  logic       [        LIMIT_W-1:0]                 decode_limit_r;
  map_entry_t [       N_QUBITS-1:0]                 map_r;
  logic                                             delayed_map_r;
  logic       [      MAP_IDX_W-1:0]                 delayed_index_r;
  map_entry_t                                       delayed_entry_r;

  // Events, errors and counters
  logic       [   DEC_COUNTERS-1:0][    STEP_W-1:0] step_nxt;
  logic       [   DEC_COUNTERS-1:0][    STEP_W-1:0] step_r;
  logic                                             timeout_r;
  logic                                             backlog_r;
  logic                                             end_r;
  logic       [      DEC_ERR_W-1:0]                 raise;
  logic       [      DEC_ERR_W-1:0]                 error_clear;
  logic       [      DEC_ERR_W-1:0]                 error_r;
  logic       [   DEC_COUNTERS-1:0]                 count_clear;
  logic       [   DEC_COUNTERS-1:0][AXI_DATA_W-1:0] count_nxt;
  logic       [   DEC_COUNTERS-1:0][AXI_DATA_W-1:0] count_r;
  logic                                             irq_r;

  // Read data
  logic                                             read_mapped_r;
  logic                                             read_globals_r;
  logic       [   GLOBAL_IDX_W-1:0]                 read_global_r;
  access_t                                          read_access;
  logic       [   GLOBAL_IDX_W-1:0]                 araddr_global;
  logic       [      MAP_IDX_W-1:0]                 araddr_map;
  logic       [      MAP_WORDS-1:0][AXI_DATA_W-1:0] map_words;
  logic       [   GLOBAL_WORDS-1:0][AXI_DATA_W-1:0] wide_words;
  logic       [   GLOBAL_WORDS-1:0][AXI_DATA_W-1:0] narrow_words;
  logic                                             read_delayed_r;
  logic       [     AXI_DATA_W-1:0]                 wide_value;
  logic       [     AXI_DATA_W-1:0]                 wide_value_r;
  logic       [       MAX_DATA-1:0]                 frame_x;
  logic       [       MAX_DATA-1:0]                 frame_z;

  etq_regs_axi u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_write         (write),
      .o_write_addr    (write_addr),
      .o_write_data    (write_data),
      .i_write_error   (write_error),
      .i_write_defer   (1'b0),
      .i_write_done    (1'b0),
      .i_write_refused (1'b0),
      .o_read          (read_start),
      .o_read_select   (read_select),
      .i_read_data     (read_data),
      .i_read_error    (read_error),
      .i_read_defer    (1'b0),
      .i_read_done     (1'b0),
      .i_read_refused  (1'b0)
  );

  // Decode the write
  assign write_access = decode(write_addr);
  assign write_global = write_addr[GLOBAL_TOP-1:WORD_LSB];
  assign write_setting = write_access.map || (write_access.globals &&
      (write_global == GLOBAL_CONFIG || write_global == GLOBAL_N_ROUNDS ||
       write_global == GLOBAL_ROUND_TIMEOUT || write_global == GLOBAL_DECODE_LIMIT));
  assign global_write = write && write_access.globals;
  assign busy = i_running || i_stopping;

  // Refuse settings while a session runs or stops
  assign setting_write = write && write_setting && !busy;
  assign write_error = !write_access.mapped || (write_setting && busy);

  // Pulse START or STOP from a CTRL write
  assign ctrl_write = global_write && write_global == GLOBAL_CTRL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      stop_r  <= 1'b0;
    end else begin
      start_r <= ctrl_write && write_data[CTRL_START] && !write_data[CTRL_STOP];
      stop_r  <= ctrl_write && write_data[CTRL_STOP];
    end
  end

  assign o_start = start_r;
  assign o_stop  = stop_r;

  // Write the interrupt enables and settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r    <= '0;
      basis_r         <= 1'b0;
      n_rounds_r      <= '0;
      round_timeout_r <= '0;
      decode_limit_r  <= '0;
    end else begin
      if (global_write && write_global == GLOBAL_IRQ_ENABLE)
        irq_enable_r <= write_data[DEC_ERR_W-1:0];
      if (setting_write && write_access.globals) begin
        case (write_global)
          GLOBAL_CONFIG:        basis_r <= write_data[0];
          GLOBAL_N_ROUNDS:      n_rounds_r <= write_data[ROUND_W-1:0];
          GLOBAL_ROUND_TIMEOUT: round_timeout_r <= write_data[ROUND_TIMEOUT_W-1:0];
          GLOBAL_DECODE_LIMIT:  decode_limit_r <= write_data[LIMIT_W-1:0];
          default:              ;
        endcase
      end
    end
  end

  assign o_basis = basis_r;
  assign o_n_rounds = n_rounds_r;
  assign o_round_timeout = round_timeout_r;
  assign o_decode_limit = decode_limit_r;

  // Write the qubit map a cycle after the write is accepted, from a copy of the write, which
  // keeps the AXI inputs off the enables of the whole map. No session can start before the
  // next write, and a read whose address is taken in that cycle returns the copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) delayed_map_r <= 1'b0;
    else delayed_map_r <= setting_write && write_access.map;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delayed_index_r <= '0;
      delayed_entry_r <= '0;
    end else if (write) begin
      delayed_index_r <= write_addr[MAP_IDX_W+WORD_LSB-1:WORD_LSB];
      delayed_entry_r <= map_entry_t'(write_data & MAP_FIELDS);
    end
  end

  for (genvar q = 0; q < N_QUBITS; q++) begin : g_map
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) map_r[q] <= '0;
      else if (delayed_map_r && delayed_index_r == MAP_IDX_W'(q)) map_r[q] <= delayed_entry_r;
    end

    assign o_map_mapped[q] = map_r[q].mapped;
    assign o_map_source[q] = map_r[q].source;
    assign o_map_slot[q]   = map_r[q].slot;
    assign o_map_seq[q]    = map_r[q].seq;
  end

  // Register the events of one cycle
  always_comb begin
    step_nxt                      = '0;
    step_nxt[DEC_COUNT_STALE]     = i_count_stale;
    step_nxt[DEC_COUNT_EARLY]     = i_count_early;
    step_nxt[DEC_COUNT_DUPLICATE] = i_count_duplicate;
    step_nxt[DEC_COUNT_MISSING]   = i_count_missing;
    step_nxt[DEC_COUNT_OVERRUN]   = STEP_W'(i_overrun);
    step_nxt[DEC_COUNT_DROP]      = STEP_W'(i_drop);
    step_nxt[DEC_COUNT_DECODES]   = STEP_W'(i_decode);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r    <= '0;
      timeout_r <= 1'b0;
      backlog_r <= 1'b0;
      end_r     <= 1'b0;
    end else begin
      step_r    <= step_nxt;
      timeout_r <= i_timeout;
      backlog_r <= i_backlog;
      end_r     <= i_end;
    end
  end

  // Raise sticky bits from the registered events
  always_comb begin
    raise                    = '0;
    raise[DEC_ERR_STALE]     = step_r[DEC_COUNT_STALE] != '0;
    raise[DEC_ERR_EARLY]     = step_r[DEC_COUNT_EARLY] != '0;
    raise[DEC_ERR_DUPLICATE] = step_r[DEC_COUNT_DUPLICATE] != '0;
    raise[DEC_ERR_TIMEOUT]   = timeout_r;
    raise[DEC_ERR_BACKLOG]   = backlog_r;
    raise[DEC_ERR_OVERRUN]   = step_r[DEC_COUNT_OVERRUN] != '0;
    raise[DEC_ERR_DROP]      = step_r[DEC_COUNT_DROP] != '0;
    raise[DEC_ERR_END]       = end_r;
  end

  // Clear errors and counters
  always_comb begin
    error_clear = '0;
    if (global_write && write_global == GLOBAL_ERROR) error_clear = write_data[DEC_ERR_W-1:0];
    for (int k = 0; k < DEC_COUNTERS; k++)
    count_clear[k] = global_write && write_global == GLOBAL_IDX_W'(COUNT_FIRST + k);
  end

  // Add each step, saturating, with a clear winning over the step of the same cycle
  for (genvar k = 0; k < DEC_COUNTERS; k++) begin : g_count
    etq_sat_count #(
        .COUNT_W(AXI_DATA_W),
        .STEP_W (STEP_W)
    ) u_count (
        .i_count(count_r[k]),
        .i_step (step_r[k]),
        .i_clear(count_clear[k]),
        .o_count(count_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
      count_r <= '0;
      irq_r   <= 1'b0;
    end else begin
      error_r <= (error_r | raise) & ~error_clear;
      count_r <= count_nxt;
      irq_r   <= |(error_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Pad the frames to whole words
  assign frame_x = MAX_DATA'(i_frame_x);
  assign frame_z = MAX_DATA'(i_frame_z);

  // Select the map, counter and frame words while the read address is taken
  assign araddr_global = i_s_axil_araddr[GLOBAL_TOP-1:WORD_LSB];
  assign araddr_map = i_s_axil_araddr[MAP_IDX_W+WORD_LSB-1:WORD_LSB];

  always_comb begin
    map_words = '0;
    map_words[N_QUBITS-1:0] = map_r;
    wide_words = '0;
    wide_words[COUNT_FIRST+:DEC_COUNTERS] = count_r;
    wide_words[FRAME_X_FIRST+:FRAME_WORDS] = frame_x;
    wide_words[FRAME_Z_FIRST+:FRAME_WORDS] = frame_z;
  end

  assign read_access = decode(i_s_axil_araddr);
  assign wide_value  = read_access.map ? map_words[araddr_map] : wide_words[araddr_global];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_mapped_r  <= 1'b0;
      read_globals_r <= 1'b0;
      read_global_r  <= '0;
      read_delayed_r <= 1'b0;
      wide_value_r   <= '0;
    end else if (read_start) begin
      read_mapped_r  <= read_access.mapped;
      read_globals_r <= read_access.globals;
      read_global_r  <= araddr_global;
      read_delayed_r <= read_access.map && delayed_map_r && delayed_index_r == araddr_map;
      wide_value_r   <= wide_value;
    end
  end

  // Select the short global words a cycle later
  always_comb begin
    narrow_words = '0;
    narrow_words[GLOBAL_ID] = DEC_BLOCK_ID;
    narrow_words[GLOBAL_BUILD] = BUILD_VALUE;
    narrow_words[GLOBAL_STATUS][5:0] = {
      i_outcome,
      i_outcome_valid,
      i_engine_busy[TYPE_Z],
      i_engine_busy[TYPE_X],
      i_stopping,
      i_running
    };
    narrow_words[GLOBAL_ERROR][DEC_ERR_W-1:0] = error_r;
    narrow_words[GLOBAL_IRQ_ENABLE][DEC_ERR_W-1:0] = irq_enable_r;
    narrow_words[GLOBAL_CONFIG][0] = basis_r;
    narrow_words[GLOBAL_N_ROUNDS][ROUND_W-1:0] = n_rounds_r;
    narrow_words[GLOBAL_ROUND_TIMEOUT][ROUND_TIMEOUT_W-1:0] = round_timeout_r;
    narrow_words[GLOBAL_DECODE_LIMIT][LIMIT_W-1:0] = decode_limit_r;
    narrow_words[GLOBAL_ROUNDS][ROUND_W-1:0] = i_rounds_done;
    narrow_words[GLOBAL_SESSION][SESSION_W-1:0] = i_session;
  end

  // Merge the two stages. A map read whose address was taken in the cycle of a map entry's
  // delayed write returns the copy, which holds until the next write.
  assign read_data = read_delayed_r ? delayed_entry_r :
      wide_value_r | ({AXI_DATA_W{read_globals_r}} & narrow_words[read_global_r]);
  assign read_error = !read_mapped_r;

  // Control pulses
  a_start_or_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start && o_stop));

  // Settings hold through a session. The antecedent samples the reset too, because disable iff
  // reads its current value, and an attempt from the last edge of a short reset would otherwise
  // compare against the reset values.
  a_settings_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && busy |=> $stable(
      {basis_r, n_rounds_r, round_timeout_r, decode_limit_r, map_r}
  ));

  // Counters saturate and sticky bits stay until cleared
  for (genvar k = 0; k < DEC_COUNTERS; k++) begin : g_count_check
    logic [AXI_DATA_W:0] full_sum;

    assign full_sum = {1'b0, count_r[k]} + (AXI_DATA_W + 1)'(step_r[k]);

    a_split_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_clear[k] |-> count_nxt[k] == (full_sum[AXI_DATA_W] ? '1 : full_sum[AXI_DATA_W-1:0]));
  end
  for (genvar b = 0; b < DEC_ERR_W; b++) begin : g_error_check
    a_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && error_r[b] && !error_clear[b] |=> error_r[b]);
  end

  // Read regions
  a_read_unmapped_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_select && !read_mapped_r |-> !read_globals_r);
  a_read_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_select |-> $past(read_start));

endmodule
