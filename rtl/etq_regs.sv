// Register file

module etq_regs
  import etq_pkg::*;
#(
    parameter int N_LINES = 2,
    parameter int TONES_PER_LINE = 8,
    parameter int N_DRIVE = 16,
    localparam int N_TONES = N_LINES * TONES_PER_LINE,
    localparam int N_QUEUES = N_TONES + N_DRIVE,
    localparam int N_CLOSES = N_TONES * SAMPLES_PER_WORD,
    localparam int ENV_BANKS = ENV_WORDS / ENV_BANK_WORDS
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // AXI4-Lite slave
    input  logic          [   AXI_ADDR_W-1:0]                    i_s_axil_awaddr,
    input  logic          [              2:0]                    i_s_axil_awprot,
    input  logic                                                 i_s_axil_awvalid,
    output logic                                                 o_s_axil_awready,
    input  logic          [   AXI_DATA_W-1:0]                    i_s_axil_wdata,
    input  logic          [              3:0]                    i_s_axil_wstrb,
    input  logic                                                 i_s_axil_wvalid,
    output logic                                                 o_s_axil_wready,
    output logic          [              1:0]                    o_s_axil_bresp,
    output logic                                                 o_s_axil_bvalid,
    input  logic                                                 i_s_axil_bready,
    input  logic          [   AXI_ADDR_W-1:0]                    i_s_axil_araddr,
    input  logic          [              2:0]                    i_s_axil_arprot,
    input  logic                                                 i_s_axil_arvalid,
    output logic                                                 o_s_axil_arready,
    output logic          [   AXI_DATA_W-1:0]                    o_s_axil_rdata,
    output logic          [              1:0]                    o_s_axil_rresp,
    output logic                                                 o_s_axil_rvalid,
    input  logic                                                 i_s_axil_rready,
    // Timebase
    output logic                                                 o_start,
    output logic                                                 o_stop,
    input  logic          [ WORD_COUNT_W-1:0]                    i_word,
    input  logic                                                 i_running,
    input  logic                                                 i_stop,
    input  logic                                                 i_stopping,
    input  logic                                                 i_start_held,
    // Queues
    output logic                                                 o_push_valid,
    output logic          [  QUEUE_IDX_W-1:0]                    o_push_queue,
    output etq_instr_t                                           o_push_instr,
    output logic          [     N_QUEUES-1:0]                    o_queue_clear,
    input  logic          [     N_QUEUES-1:0]                    i_queue_full,
    input  logic          [     N_QUEUES-1:0][QUEUE_LEVEL_W-1:0] i_queue_level,
    // Settings
    output etq_disc_cfg_t [      N_TONES-1:0]                    o_disc_cfg,
    output etq_entry_t    [TABLE_ENTRIES-1:0]                    o_table,
    output etq_wave_t     [      N_DRIVE-1:0][        WAVES-1:0] o_wave_table,
    // Envelope access
    output etq_env_req_t  [      N_DRIVE-1:0]                    o_env_req,
    input  logic          [      N_DRIVE-1:0]                    i_env_req_ready,
    input  logic          [      N_DRIVE-1:0][    ENV_BANKS-1:0] i_env_bank_free,
    input  logic          [      N_DRIVE-1:0]                    i_env_rsp_valid,
    input  logic          [      N_DRIVE-1:0][   ENV_WORD_W-1:0] i_env_rsp_rdata,
    // Events
    input  logic          [     N_QUEUES-1:0]                    i_late,
    input  logic          [     N_QUEUES-1:0]                    i_illegal,
    input  logic          [      N_DRIVE-1:0]                    i_timeout,
    input  logic          [      N_DRIVE-1:0]                    i_branch_collision,
    input  logic          [      N_DRIVE-1:0]                    i_player_collision,
    input  logic          [     N_CLOSES-1:0]                    i_overlap,
    input  logic          [      N_TONES-1:0]                    i_drop,
    input  logic          [      N_LINES-1:0]                    i_adc_gap,
    input  logic          [      N_DRIVE-1:0]                    i_dac_stall,
    output logic                                                 o_irq
);
  // Address fields
  localparam int WORD_LSB = 2;
  localparam int BLOCK_LSB = $clog2(DISC_STRIDE);
  localparam int FIELD_W = BLOCK_LSB - WORD_LSB;
  localparam int GLOBAL_TOP = $clog2(int'(REG_COUNT_BASE) + COUNTERS * AXI_DATA_W / 8);
  localparam int GLOBAL_IDX_W = GLOBAL_TOP - WORD_LSB;
  localparam int COUNT_LSB = $clog2(REG_COUNT_BASE);
  localparam int COUNT_FIRST = int'(REG_COUNT_BASE) >> WORD_LSB;
  localparam int DISC_TOP = BLOCK_LSB + TONE_IDX_W;
  localparam int TBL_TOP = $clog2(TBL_STRIDE) + ENTRY_IDX_W;
  localparam int QUEUE_TOP = $clog2(QUEUE_STRIDE) + QUEUE_IDX_W;
  localparam int CHANNEL_IDX_W = $clog2(MAX_DRIVE);
  localparam int WAVE_LSB = $clog2(WAVE_STRIDE);
  localparam int WAVE_TOP = WAVE_LSB + CHANNEL_IDX_W;
  localparam int ENV_LSB = $clog2(ENV_STRIDE);
  localparam int ENV_TOP = ENV_LSB + CHANNEL_IDX_W;

  // Field positions inside a register block
  localparam logic [FIELD_W-1:0] FIELD_SHIFT = DISC_SHIFT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_COEF_A = DISC_COEF_A[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_COEF_B = DISC_COEF_B[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_THR0_LO = DISC_THR0_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_THR0_HI = DISC_THR0_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_THR1_LO = DISC_THR1_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_THR1_HI = DISC_THR1_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_DISC_COMMIT = DISC_COMMIT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_MASK = TBL_MASK[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_VALUE = TBL_VALUE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_ACT_ENABLE = TBL_ACT_ENABLE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_ACT_WAVE_LO = TBL_ACT_WAVE_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_ACT_WAVE_HI = TBL_ACT_WAVE_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_ENABLE = TBL_ENABLE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_TABLE_COMMIT = REG_TBL_COMMIT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_PUSH3 = QUEUE_PUSH3[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_LEVEL = QUEUE_LEVEL[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] FIELD_CLEAR = QUEUE_CLEAR[BLOCK_LSB-1:WORD_LSB];

  // Global registers by word
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ID = REG_ID[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_BUILD = REG_BUILD[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_CTRL = REG_CTRL[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_STATUS = REG_STATUS[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_ERROR = REG_ERROR[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_IRQ_ENABLE = REG_IRQ_ENABLE[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_TIME_LO = REG_TIME_LO[GLOBAL_TOP-1:WORD_LSB];
  localparam logic [GLOBAL_IDX_W-1:0] GLOBAL_TIME_HI = REG_TIME_HI[GLOBAL_TOP-1:WORD_LSB];

  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int PUSH_STAGED = 3;
  localparam int WAVE_ACT_HALF = MAX_DRIVE / 2;
  localparam int THR_HI_W = THR_W - AXI_DATA_W;
  localparam int WAVE_LEN_LSB = 16;
  localparam logic [AXI_DATA_W-1:0] BUILD_VALUE = {
    BLOCK_VERSION, 8'(N_DRIVE), 8'(TONES_PER_LINE), 8'(N_LINES)
  };

  typedef struct packed {
    logic                   mapped;
    logic                   globals;
    logic                   disc;
    logic                   tbl_shadow;
    logic                   tbl_live;
    logic                   queues;
    logic                   wave;
    logic                   env;
    logic [QUEUE_IDX_W-1:0] queue_index;
  } access_t;

  // Decode the region and index of an address
  function automatic access_t decode(input logic [AXI_ADDR_W-1:0] addr);
    access_t access;
    logic [FIELD_W-1:0] field;
    logic [QUEUE_IDX_W-1:0] number;
    access = '0;
    field = addr[BLOCK_LSB-1:WORD_LSB];
    number = addr[QUEUE_TOP-1:BLOCK_LSB];

    access.globals = addr[AXI_ADDR_W-1:GLOBAL_TOP] == '0;
    access.disc = addr[AXI_ADDR_W-1:DISC_TOP] == REG_DISC_BASE[AXI_ADDR_W-1:DISC_TOP] &&
        int'(addr[DISC_TOP-1:BLOCK_LSB]) < N_TONES;
    access.tbl_shadow = addr[AXI_ADDR_W-1:BLOCK_LSB] == REG_TBL_SHADOW[AXI_ADDR_W-1:BLOCK_LSB] &&
        field <= FIELD_TABLE_COMMIT;
    access.tbl_live = addr[AXI_ADDR_W-1:TBL_TOP] == REG_TBL_LIVE[AXI_ADDR_W-1:TBL_TOP] &&
        field <= FIELD_ENABLE;
    if (addr[AXI_ADDR_W-1:QUEUE_TOP] == REG_QUEUE_BASE[AXI_ADDR_W-1:QUEUE_TOP] &&
        field <= FIELD_CLEAR) begin
      if (int'(number) < DRIVE_QUEUE_FIRST) begin
        access.queues = int'(number) < N_TONES;
        access.queue_index = number;
      end else begin
        access.queues = int'(number) - DRIVE_QUEUE_FIRST < N_DRIVE;
        access.queue_index = number - QUEUE_IDX_W'(DRIVE_QUEUE_FIRST - N_TONES);
      end
    end
    access.wave = addr[AXI_ADDR_W-1:WAVE_TOP] == REG_WAVE_BASE[AXI_ADDR_W-1:WAVE_TOP] &&
        int'(addr[WAVE_TOP-1:WAVE_LSB]) < N_DRIVE;
    access.env = addr[AXI_ADDR_W-1:ENV_TOP] == REG_ENV_BASE[AXI_ADDR_W-1:ENV_TOP] &&
        int'(addr[ENV_TOP-1:ENV_LSB]) < N_DRIVE;
    access.mapped = access.globals || access.disc || access.tbl_shadow || access.tbl_live ||
        access.queues || access.wave || access.env;

    // Leave byte addresses inside a register unmapped
    if (addr[WORD_LSB-1:0] != '0) access = '0;
    return access;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] disc_field(input etq_disc_cfg_t cfg,
                                                       input logic [FIELD_W-1:0] field);
    logic [AXI_DATA_W-1:0] value;
    value = '0;
    case (field)
      FIELD_SHIFT:   value[SHIFT_W-1:0] = cfg.shift;
      FIELD_COEF_A:  value[COEF_W-1:0] = cfg.coef_a;
      FIELD_COEF_B:  value[COEF_W-1:0] = cfg.coef_b;
      FIELD_THR0_LO: value = cfg.thr0[AXI_DATA_W-1:0];
      FIELD_THR0_HI: value[THR_HI_W-1:0] = cfg.thr0[THR_W-1:AXI_DATA_W];
      FIELD_THR1_LO: value = cfg.thr1[AXI_DATA_W-1:0];
      FIELD_THR1_HI: value[THR_HI_W-1:0] = cfg.thr1[THR_W-1:AXI_DATA_W];
      default:       ;
    endcase
    return value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] entry_field(input etq_entry_t entry,
                                                        input logic [FIELD_W-1:0] field);
    logic [AXI_DATA_W-1:0] value;
    value = '0;
    case (field)
      FIELD_MASK: value = entry.mask;
      FIELD_VALUE: value = entry.value;
      FIELD_ACT_ENABLE: value[MAX_DRIVE-1:0] = entry.act_enable;
      FIELD_ACT_WAVE_LO: value = entry.act_wave[WAVE_ACT_HALF-1:0];
      FIELD_ACT_WAVE_HI: value = entry.act_wave[MAX_DRIVE-1:WAVE_ACT_HALF];
      FIELD_ENABLE: value[0] = entry.enable;
      default: ;
    endcase
    return value;
  endfunction

  // Front end strobes
  logic                                                                   write;
  logic          [     AXI_ADDR_W-1:0]                                    write_addr;
  logic          [     AXI_DATA_W-1:0]                                    write_data;
  logic                                                                   write_error;
  logic                                                                   write_defer;
  logic                                                                   write_done;
  logic                                                                   write_refused;
  logic                                                                   read_start;
  logic                                                                   read_select;
  logic          [     AXI_DATA_W-1:0]                                    read_data;
  logic                                                                   read_error;
  logic                                                                   read_defer;
  logic                                                                   read_done;
  logic                                                                   read_refused;

  // Decoded write
  access_t                                                                write_access;
  logic          [   GLOBAL_IDX_W-1:0]                                    write_global;
  logic          [        FIELD_W-1:0]                                    write_field;
  logic                                                                   global_write;

  // Writes taken a cycle late
  logic                                                                   delayed_disc_r;
  logic                                                                   delayed_table_r;
  logic                                                                   delayed_queue_r;
  logic                                                                   delayed_wave_r;
  logic                                                                   delayed_env_r;
  logic                                                                   delayed_stop_r;
  logic          [    QUEUE_IDX_W-1:0]                                    delayed_queue_index_r;
  logic          [ ENV_TOP-1:WORD_LSB]                                    delayed_addr_r;
  logic          [     AXI_DATA_W-1:0]                                    delayed_data_r;
  logic          [        FIELD_W-1:0]                                    delayed_field;
  etq_wave_t                                                              delayed_wave;

  // Registered read
  access_t                                                                read_access_r;
  logic          [ ENV_TOP-1:WORD_LSB]                                    read_addr_r;
  logic          [   GLOBAL_IDX_W-1:0]                                    read_global;
  logic          [        FIELD_W-1:0]                                    read_field;
  logic          [     TONE_IDX_W-1:0]                                    read_tone;
  logic          [    ENTRY_IDX_W-1:0]                                    read_entry;
  logic          [  CHANNEL_IDX_W-1:0]                                    read_channel;
  logic          [     WAVE_IDX_W-1:0]                                    read_wave;

  // Global registers
  logic                                                                   start_r;
  logic                                                                   stop_r;
  logic                                                                   stop_sent_r;
  logic                                                                   ctrl_write;
  logic                                                                   stop_write;
  logic                                                                   run_stop;
  logic          [          ERR_W-1:0]                                    irq_enable_r;
  logic          [          ERR_W-1:0]                                    error_clear;
  logic          [       COUNTERS-1:0]                                    count_clear;
  logic          [          ERR_W-1:0]                                    error;
  logic          [       COUNTERS-1:0][   AXI_DATA_W-1:0]                 count;
  logic          [ SAMPLE_COUNT_W-1:0]                                    sample_count;
  logic          [     AXI_DATA_W-1:0]                                    time_hi_r;

  // Settings
  etq_disc_cfg_t [        N_TONES-1:0]                                    disc_shadow_r;
  etq_disc_cfg_t [        N_TONES-1:0]                                    disc_live_r;
  etq_entry_t                                                             table_shadow_r;
  etq_entry_t    [  TABLE_ENTRIES-1:0]                                    table_live_r;
  etq_wave_t     [        N_DRIVE-1:0][        WAVES-1:0]                 wave_r;

  // Queues
  logic          [       N_QUEUES-1:0][  PUSH_STAGED-1:0][AXI_DATA_W-1:0] push_stage_r;
  logic          [     MAX_QUEUES-1:0][  PUSH_STAGED-1:0][AXI_DATA_W-1:0] push_stage_all;
  logic          [     MAX_QUEUES-1:0]                                    queue_full_all;
  logic                                                                   push3;
  logic                                                                   push_full;
  logic                                                                   push_valid_r;
  logic          [       N_QUEUES-1:0]                                    queue_clear_r;

  // Envelope access
  logic                                                                   env_write;
  logic                                                                   env_read;
  logic          [     AXI_DATA_W-1:0]                                    env_data;

  // Read data
  logic          [2**GLOBAL_IDX_W-1:0][   AXI_DATA_W-1:0]                 global_words;
  etq_disc_cfg_t [      MAX_TONES-1:0]                                    disc_shadow_all;
  logic          [     MAX_QUEUES-1:0][QUEUE_LEVEL_W-1:0]                 queue_level_all;
  etq_wave_t     [      MAX_DRIVE-1:0][        WAVES-1:0]                 wave_all;
  etq_wave_t                                                              wave_entry;
  logic          [     AXI_DATA_W-1:0]                                    global_value;
  logic          [     AXI_DATA_W-1:0]                                    disc_value;
  logic          [     AXI_DATA_W-1:0]                                    shadow_value;
  logic          [     AXI_DATA_W-1:0]                                    live_value;
  logic          [     AXI_DATA_W-1:0]                                    level_value;
  logic          [     AXI_DATA_W-1:0]                                    wave_value;
  logic          [     AXI_DATA_W-1:0]                                    read_value;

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
      .i_write_defer   (write_defer),
      .i_write_done    (write_done),
      .i_write_refused (write_refused),
      .o_read          (read_start),
      .o_read_select   (read_select),
      .i_read_data     (read_data),
      .i_read_error    (read_error),
      .i_read_defer    (read_defer),
      .i_read_done     (read_done),
      .i_read_refused  (read_refused)
  );

  // Decode the write
  assign write_access = decode(write_addr);
  assign write_global = write_addr[GLOBAL_TOP-1:WORD_LSB];
  assign write_field = write_addr[BLOCK_LSB-1:WORD_LSB];
  assign global_write = write && write_access.globals;

  // Pulse START or STOP from a CTRL write
  assign ctrl_write = global_write && write_global == GLOBAL_CTRL;
  assign stop_write = ctrl_write && write_data[CTRL_STOP];

  // Mark a STOP that ends the run. A second STOP in the stop cycle still sees i_running high,
  // and it must be ignored like any STOP while stopping.
  assign run_stop = stop_write && i_running && !stop_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r     <= 1'b0;
      stop_r      <= 1'b0;
      stop_sent_r <= 1'b0;
    end else begin
      start_r     <= ctrl_write && write_data[CTRL_START] && !write_data[CTRL_STOP];
      stop_r      <= stop_write;
      stop_sent_r <= run_stop || (stop_sent_r && i_running);
    end
  end

  assign o_start = start_r;
  assign o_stop  = stop_r;

  // Every wide register takes its write from this copy, a cycle after the write is accepted,
  // which keeps the AXI inputs off their enables. Only single controls timed to the cycle of
  // the write are decoded from the port. The next write comes two cycles later at the earliest
  // and a read takes its data in the cycle after its address, so every read whose address
  // comes after the write returns it. The copy holds until the next write, which waits for a
  // deferred envelope commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delayed_disc_r  <= 1'b0;
      delayed_table_r <= 1'b0;
      delayed_queue_r <= 1'b0;
      delayed_wave_r  <= 1'b0;
      delayed_env_r   <= 1'b0;
      delayed_stop_r  <= 1'b0;
    end else begin
      delayed_disc_r  <= write && write_access.disc;
      delayed_table_r <= write && write_access.tbl_shadow;
      delayed_queue_r <= write && write_access.queues;
      delayed_wave_r  <= write && write_access.wave;
      delayed_env_r   <= env_write;
      delayed_stop_r  <= run_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delayed_queue_index_r <= '0;
      delayed_addr_r        <= '0;
      delayed_data_r        <= '0;
    end else if (write) begin
      delayed_queue_index_r <= write_access.queue_index;
      delayed_addr_r        <= write_addr[ENV_TOP-1:WORD_LSB];
      delayed_data_r        <= write_data;
    end
  end

  assign delayed_field = delayed_addr_r[BLOCK_LSB-1:WORD_LSB];

  // Write the interrupt enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_enable_r <= '0;
    else if (global_write && write_global == GLOBAL_IRQ_ENABLE)
      irq_enable_r <= write_data[ERR_W-1:0];
  end

  // Clear errors and counters
  always_comb begin
    error_clear = '0;
    if (global_write && write_global == GLOBAL_ERROR) error_clear = write_data[ERR_W-1:0];
    count_clear = '0;
    if (global_write &&
        write_addr[GLOBAL_TOP-1:COUNT_LSB] == REG_COUNT_BASE[GLOBAL_TOP-1:COUNT_LSB])
      count_clear[write_addr[COUNT_LSB-1:WORD_LSB]] = 1'b1;
  end

  etq_regs_counters #(
      .N_LINES(N_LINES),
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stop            (i_stop),
      .i_late            (i_late),
      .i_illegal         (i_illegal),
      .i_timeout         (i_timeout),
      .i_branch_collision(i_branch_collision),
      .i_player_collision(i_player_collision),
      .i_overlap         (i_overlap),
      .i_drop            (i_drop),
      .i_adc_gap         (i_adc_gap),
      .i_dac_stall       (i_dac_stall),
      .i_queue_full      (push3 && push_full),
      .i_error_clear     (error_clear),
      .i_count_clear     (count_clear),
      .i_irq_enable      (irq_enable_r),
      .o_error           (error),
      .o_count           (count),
      .o_irq             (o_irq)
  );

  // Write the discriminator shadow sets and commit them
  for (genvar t = 0; t < N_TONES; t++) begin : g_disc
    logic select;

    assign select = delayed_disc_r && delayed_addr_r[DISC_TOP-1:BLOCK_LSB] == TONE_IDX_W'(t);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        disc_shadow_r[t] <= '0;
        disc_live_r[t]   <= '0;
      end else if (select) begin
        case (delayed_field)
          FIELD_SHIFT: disc_shadow_r[t].shift <= delayed_data_r[SHIFT_W-1:0];
          FIELD_COEF_A: disc_shadow_r[t].coef_a <= delayed_data_r[COEF_W-1:0];
          FIELD_COEF_B: disc_shadow_r[t].coef_b <= delayed_data_r[COEF_W-1:0];
          FIELD_THR0_LO: disc_shadow_r[t].thr0[AXI_DATA_W-1:0] <= delayed_data_r;
          FIELD_THR0_HI: disc_shadow_r[t].thr0[THR_W-1:AXI_DATA_W] <= delayed_data_r[THR_HI_W-1:0];
          FIELD_THR1_LO: disc_shadow_r[t].thr1[AXI_DATA_W-1:0] <= delayed_data_r;
          FIELD_THR1_HI: disc_shadow_r[t].thr1[THR_W-1:AXI_DATA_W] <= delayed_data_r[THR_HI_W-1:0];
          FIELD_DISC_COMMIT: disc_live_r[t] <= disc_shadow_r[t];
          default: ;
        endcase
      end
    end
  end

  assign o_disc_cfg = disc_live_r;

  // Write the branch table shadow entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_shadow_r <= '0;
    end else if (delayed_table_r) begin
      case (delayed_field)
        FIELD_MASK: table_shadow_r.mask <= delayed_data_r;
        FIELD_VALUE: table_shadow_r.value <= delayed_data_r;
        FIELD_ACT_ENABLE: table_shadow_r.act_enable <= delayed_data_r[MAX_DRIVE-1:0];
        FIELD_ACT_WAVE_LO: table_shadow_r.act_wave[WAVE_ACT_HALF-1:0] <= delayed_data_r;
        FIELD_ACT_WAVE_HI: table_shadow_r.act_wave[MAX_DRIVE-1:WAVE_ACT_HALF] <= delayed_data_r;
        FIELD_ENABLE: table_shadow_r.enable <= delayed_data_r[0];
        default: ;
      endcase
    end
  end

  // Commit the shadow into one live entry
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) table_live_r[e] <= '0;
      else if (delayed_table_r && delayed_field == FIELD_TABLE_COMMIT &&
               delayed_data_r[ENTRY_IDX_W-1:0] == ENTRY_IDX_W'(e))
        table_live_r[e] <= table_shadow_r;
    end
  end

  assign o_table = table_live_r;

  // Write the waveform tables
  always_comb begin
    delayed_wave.start  = delayed_data_r[WAVE_START_W-1:0];
    delayed_wave.len_m1 = delayed_data_r[WAVE_LEN_LSB+:WAVE_LEN_W];
  end

  // Show a written entry to its player in the cycle of its delayed write already, so that a
  // start decoded there uses it as if it had been written when the write was accepted
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_wave_channel
    for (genvar w = 0; w < WAVES; w++) begin : g_wave
      logic select;

      assign select = delayed_wave_r && delayed_addr_r[WAVE_TOP-1:WAVE_LSB] == CHANNEL_IDX_W'(d) &&
          delayed_addr_r[WAVE_LSB-1:WORD_LSB] == WAVE_IDX_W'(w);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) wave_r[d][w] <= '0;
        else if (select) wave_r[d][w] <= delayed_wave;
      end

      assign o_wave_table[d][w] = select ? delayed_wave : wave_r[d][w];
    end
  end

  // Stage push words, discarded by CLEAR and by a STOP that ends the run
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue
    logic select;
    logic delayed_select;

    assign select = write && write_access.queues && write_access.queue_index == QUEUE_IDX_W'(q);
    assign delayed_select = delayed_queue_r && delayed_queue_index_r == QUEUE_IDX_W'(q);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) queue_clear_r[q] <= 1'b0;
      else queue_clear_r[q] <= select && write_field == FIELD_CLEAR && write_data[0];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) push_stage_r[q] <= '0;
      else if (queue_clear_r[q] || delayed_stop_r) push_stage_r[q] <= '0;
      else if (delayed_select && delayed_field < FIELD_PUSH3)
        push_stage_r[q][delayed_field[1:0]] <= delayed_data_r;
    end
  end

  assign o_queue_clear = queue_clear_r;

  // Look up the addressed queue
  always_comb begin
    push_stage_all = '0;
    push_stage_all[N_QUEUES-1:0] = push_stage_r;
    queue_full_all = '0;
    queue_full_all[N_QUEUES-1:0] = i_queue_full;
  end

  assign push_full = queue_full_all[write_access.queue_index];

  // Commit an instruction on PUSH3
  assign push3 = write && write_access.queues && write_field == FIELD_PUSH3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_valid_r <= 1'b0;
    else push_valid_r <= push3 && !push_full;
  end

  // Form the pushed instruction in the cycle after the PUSH3 from the write copy and the
  // staging. Nothing changes the staging at the end of the PUSH3's cycle, because that would
  // take a write in the cycle before it.
  assign o_push_valid = push_valid_r;
  assign o_push_queue = delayed_queue_index_r;
  assign o_push_instr = {delayed_data_r, push_stage_all[delayed_queue_index_r]};

  // Pass envelope accesses on, with the staged samples and the commit from the write copy
  assign env_read = read_select && read_access_r.env;
  assign env_write = write && write_access.env;

  etq_regs_env #(
      .N_DRIVE(N_DRIVE)
  ) u_env (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (env_write),
      .i_write_lane     (write_addr[WORD_LSB+:OFFSET_W]),
      .i_delayed_write  (delayed_env_r),
      .i_delayed_channel(delayed_addr_r[ENV_TOP-1:ENV_LSB]),
      .i_delayed_sample (delayed_addr_r[ENV_LSB-1:WORD_LSB]),
      .i_delayed_data   (delayed_data_r),
      .o_write_defer    (write_defer),
      .o_write_done     (write_done),
      .o_write_refused  (write_refused),
      .i_read           (env_read),
      .i_read_channel   (read_addr_r[ENV_TOP-1:ENV_LSB]),
      .i_read_sample    (read_addr_r[ENV_LSB-1:WORD_LSB]),
      .o_read_done      (read_done),
      .o_read_refused   (read_refused),
      .o_read_data      (env_data),
      .o_env_req        (o_env_req),
      .i_env_req_ready  (i_env_req_ready),
      .i_env_bank_free  (i_env_bank_free),
      .i_env_rsp_valid  (i_env_rsp_valid),
      .i_env_rsp_rdata  (i_env_rsp_rdata)
  );

  // Refuse unmapped writes and pushes to a full queue
  assign write_error = !write_access.mapped || (push3 && push_full);

  // Register the read address and its region
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_access_r <= '0;
    else if (read_start) read_access_r <= decode(i_s_axil_araddr);
  end

  always_ff @(posedge i_clk) begin
    if (read_start) read_addr_r <= i_s_axil_araddr[ENV_TOP-1:WORD_LSB];
  end

  assign read_global = read_addr_r[GLOBAL_TOP-1:WORD_LSB];
  assign read_field = read_addr_r[BLOCK_LSB-1:WORD_LSB];
  assign read_tone = read_addr_r[DISC_TOP-1:BLOCK_LSB];
  assign read_entry = read_addr_r[TBL_TOP-1:BLOCK_LSB];
  assign read_channel = read_addr_r[WAVE_TOP-1:WAVE_LSB];
  assign read_wave = read_addr_r[WAVE_LSB-1:WORD_LSB];

  // Capture the upper time on a TIME_LO read
  assign sample_count = {i_word, OFFSET_W'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) time_hi_r <= '0;
    else if (read_select && read_access_r.globals && read_global == GLOBAL_TIME_LO)
      time_hi_r <= sample_count[SAMPLE_COUNT_W-1:AXI_DATA_W];
  end

  // Pad the indexed sets to full index range
  always_comb begin
    global_words = '0;
    global_words[GLOBAL_ID] = BLOCK_ID;
    global_words[GLOBAL_BUILD] = BUILD_VALUE;
    global_words[GLOBAL_STATUS][2:0] = {i_start_held, i_stopping, i_running};
    global_words[GLOBAL_ERROR][ERR_W-1:0] = error;
    global_words[GLOBAL_IRQ_ENABLE][ERR_W-1:0] = irq_enable_r;
    global_words[GLOBAL_TIME_LO] = sample_count[AXI_DATA_W-1:0];
    global_words[GLOBAL_TIME_HI] = time_hi_r;
    global_words[COUNT_FIRST+:COUNTERS] = count;
    disc_shadow_all = '0;
    disc_shadow_all[N_TONES-1:0] = disc_shadow_r;
    queue_level_all = '0;
    queue_level_all[N_QUEUES-1:0] = i_queue_level;
    wave_all = '0;
    wave_all[N_DRIVE-1:0] = wave_r;
  end

  // Select within each region
  assign global_value = global_words[read_global];
  assign disc_value = disc_field(disc_shadow_all[read_tone], read_field);
  assign shadow_value = entry_field(table_shadow_r, read_field);
  assign live_value = entry_field(table_live_r[read_entry], read_field);
  assign level_value = read_field == FIELD_LEVEL ?
      AXI_DATA_W'(queue_level_all[read_access_r.queue_index]) : '0;
  assign wave_entry = wave_all[read_channel][read_wave];

  always_comb begin
    wave_value = '0;
    wave_value[WAVE_START_W-1:0] = wave_entry.start;
    wave_value[WAVE_LEN_LSB+:WAVE_LEN_W] = wave_entry.len_m1;
  end

  // Merge the regions, at most one of which is selected
  assign read_value = {AXI_DATA_W{read_access_r.globals}} & global_value |
      {AXI_DATA_W{read_access_r.disc}} & disc_value |
      {AXI_DATA_W{read_access_r.tbl_shadow}} & shadow_value |
      {AXI_DATA_W{read_access_r.tbl_live}} & live_value |
      {AXI_DATA_W{read_access_r.queues}} & level_value |
      {AXI_DATA_W{read_access_r.wave}} & wave_value;

  assign read_error = !read_access_r.mapped;
  assign read_defer = read_access_r.env;
  assign read_data = read_done ? env_data : read_value;

  // Control pulses
  a_start_or_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start && o_stop));
  a_push_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_valid |=> !o_push_valid);
  a_push_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push_valid |-> int'(o_push_queue) < N_QUEUES);

  // Accesses
  a_read_one_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        read_access_r.globals,
        read_access_r.disc,
        read_access_r.tbl_shadow,
        read_access_r.tbl_live,
        read_access_r.queues,
        read_access_r.wave,
        read_access_r.env
      }
  ));
  a_run_stop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_stop |=> !run_stop [* 2]);
  a_delayed_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> !(delayed_disc_r || delayed_table_r || delayed_queue_r || delayed_wave_r || delayed_env_r ||
      delayed_stop_r));

endmodule
