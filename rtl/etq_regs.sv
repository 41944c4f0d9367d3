// Register file

module etq_regs
  import etq_pkg::*;
#(
    parameter int N_LINES = 2,
    parameter int TONES_PER_LINE = 8,
    parameter int N_DRIVE = 16,
    localparam int N_TONES = N_LINES * TONES_PER_LINE,
    localparam int N_QUEUES = N_TONES + N_DRIVE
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
    input  logic          [      N_DRIVE-1:0]                    i_env_rsp_valid,
    input  logic          [      N_DRIVE-1:0][   ENV_WORD_W-1:0] i_env_rsp_rdata,
    // Events
    input  logic          [     N_QUEUES-1:0]                    i_late,
    input  logic          [     N_QUEUES-1:0]                    i_illegal,
    input  logic          [      N_DRIVE-1:0]                    i_timeout,
    input  logic          [      N_DRIVE-1:0]                    i_branch_collision,
    input  logic          [      N_DRIVE-1:0]                    i_player_collision,
    input  logic          [      N_TONES-1:0]                    i_overlap,
    input  logic          [    2*N_TONES-1:0]                    i_drop,
    input  logic          [      N_LINES-1:0]                    i_adc_gap,
    input  logic          [      N_DRIVE-1:0]                    i_dac_stall,
    output logic                                                 o_irq
);

  // Address fields
  localparam int WORD_LSB = 2;
  localparam int BLOCK_LSB = $clog2(DISC_STRIDE);
  localparam int FIELD_W = BLOCK_LSB - WORD_LSB;
  localparam int GLOBAL_TOP = $clog2(int'(REG_COUNT_BASE) + COUNTERS * AXI_DATA_W / 8);
  localparam int COUNT_LSB = $clog2(REG_COUNT_BASE);
  localparam int DISC_TOP = BLOCK_LSB + TONE_IDX_W;
  localparam int TBL_TOP = $clog2(TBL_STRIDE) + ENTRY_IDX_W;
  localparam int QUEUE_TOP = $clog2(QUEUE_STRIDE) + QUEUE_IDX_W;
  localparam int CHANNEL_IDX_W = $clog2(MAX_DRIVE);
  localparam int WAVE_LSB = $clog2(WAVE_STRIDE);
  localparam int WAVE_TOP = WAVE_LSB + CHANNEL_IDX_W;
  localparam int ENV_LSB = $clog2(ENV_STRIDE);
  localparam int ENV_TOP = ENV_LSB + CHANNEL_IDX_W;

  // Field positions inside a register block
  localparam logic [FIELD_W-1:0] F_SHIFT = DISC_SHIFT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_COEF_A = DISC_COEF_A[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_COEF_B = DISC_COEF_B[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_THR0_LO = DISC_THR0_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_THR0_HI = DISC_THR0_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_THR1_LO = DISC_THR1_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_THR1_HI = DISC_THR1_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_DISC_COMMIT = DISC_COMMIT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_MASK = TBL_MASK[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_VALUE = TBL_VALUE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_ACT_ENABLE = TBL_ACT_ENABLE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_ACT_WAVE_LO = TBL_ACT_WAVE_LO[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_ACT_WAVE_HI = TBL_ACT_WAVE_HI[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_ENABLE = TBL_ENABLE[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_TBL_COMMIT = REG_TBL_COMMIT[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_PUSH3 = QUEUE_PUSH3[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_LEVEL = QUEUE_LEVEL[BLOCK_LSB-1:WORD_LSB];
  localparam logic [FIELD_W-1:0] F_CLEAR = QUEUE_CLEAR[BLOCK_LSB-1:WORD_LSB];

  localparam int WORD_ADDR_W = AXI_ADDR_W - WORD_LSB;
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

  // Region and index of one address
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
        field <= F_TBL_COMMIT;
    access.tbl_live = addr[AXI_ADDR_W-1:TBL_TOP] == REG_TBL_LIVE[AXI_ADDR_W-1:TBL_TOP] &&
        field <= F_ENABLE;
    if (addr[AXI_ADDR_W-1:QUEUE_TOP] == REG_QUEUE_BASE[AXI_ADDR_W-1:QUEUE_TOP] && field <= F_CLEAR)
    begin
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
      F_SHIFT:   value[SHIFT_W-1:0] = cfg.shift;
      F_COEF_A:  value[COEF_W-1:0] = cfg.coef_a;
      F_COEF_B:  value[COEF_W-1:0] = cfg.coef_b;
      F_THR0_LO: value = cfg.thr0[AXI_DATA_W-1:0];
      F_THR0_HI: value[THR_HI_W-1:0] = cfg.thr0[THR_W-1:AXI_DATA_W];
      F_THR1_LO: value = cfg.thr1[AXI_DATA_W-1:0];
      F_THR1_HI: value[THR_HI_W-1:0] = cfg.thr1[THR_W-1:AXI_DATA_W];
      default:   ;
    endcase
    return value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] entry_field(input etq_entry_t entry,
                                                        input logic [FIELD_W-1:0] field);
    logic [AXI_DATA_W-1:0] value;
    value = '0;
    case (field)
      F_MASK: value = entry.mask;
      F_VALUE: value = entry.value;
      F_ACT_ENABLE: value[MAX_DRIVE-1:0] = entry.act_enable;
      F_ACT_WAVE_LO: value = entry.act_wave[WAVE_ACT_HALF-1:0];
      F_ACT_WAVE_HI: value = entry.act_wave[MAX_DRIVE-1:WAVE_ACT_HALF];
      F_ENABLE: value[0] = entry.enable;
      default: ;
    endcase
    return value;
  endfunction

  // Front end strobes
  logic                                                                        write;
  logic                                                                        write_block;
  logic                                                                        write_error;
  logic                                                                        write_defer;
  logic                                                                        write_done;
  logic                                                                        read;
  logic                                                                        read_block;
  logic          [            AXI_DATA_W-1:0]                                  read_data;
  logic                                                                        read_error;
  logic                                                                        read_defer;
  logic                                                                        read_done;

  // Decoded accesses
  access_t                                                                     write_access;
  access_t                                                                     read_access;
  logic          [           WORD_ADDR_W-1:0]                                  write_word;
  logic          [           WORD_ADDR_W-1:0]                                  read_word;
  logic          [               FIELD_W-1:0]                                  write_field;
  logic          [               FIELD_W-1:0]                                  read_field;
  logic          [            AXI_DATA_W-1:0]                                  wdata;

  // Global registers
  logic                                                                        start_r;
  logic                                                                        stop_r;
  logic                                                                        ctrl_write;
  logic                                                                        stop_write;
  logic          [                 ERR_W-1:0]                                  irq_enable_r;
  logic          [                 ERR_W-1:0]                                  error_clear;
  logic          [              COUNTERS-1:0]                                  count_clear;
  logic          [                 ERR_W-1:0]                                  error;
  logic          [              COUNTERS-1:0][ AXI_DATA_W-1:0]                 count;
  logic          [        SAMPLE_COUNT_W-1:0]                                  sample_count;
  logic          [            AXI_DATA_W-1:0]                                  time_hi_r;

  // Settings
  etq_disc_cfg_t [               N_TONES-1:0]                                  disc_shadow_r;
  etq_disc_cfg_t [               N_TONES-1:0]                                  disc_live_r;
  etq_entry_t                                                                  tbl_shadow_r;
  etq_entry_t    [         TABLE_ENTRIES-1:0]                                  tbl_live_r;
  etq_wave_t     [               N_DRIVE-1:0][      WAVES-1:0]                 wave_r;

  // Queues
  logic          [              N_QUEUES-1:0][PUSH_STAGED-1:0][AXI_DATA_W-1:0] push_stage_r;
  logic                                                                        push3;
  logic                                                                        push_full;
  logic          [PUSH_STAGED*AXI_DATA_W-1:0]                                  push_staged;
  logic                                                                        push_valid_r;
  logic          [           QUEUE_IDX_W-1:0]                                  push_queue_r;
  etq_instr_t                                                                  push_instr_r;
  logic          [              N_QUEUES-1:0]                                  queue_clear_r;
  logic          [         QUEUE_LEVEL_W-1:0]                                  queue_level;

  // Envelope access
  logic                                                                        env_write;
  logic                                                                        env_read;
  logic                                                                        env_busy;
  logic          [            AXI_DATA_W-1:0]                                  env_data;

  // Read data
  logic          [            AXI_DATA_W-1:0]                                  read_value;

  logic                                                                        unused_bits;

  assign unused_bits = ^{i_s_axil_awprot, i_s_axil_wstrb, i_s_axil_arprot, write_access.tbl_live};

  etq_regs_axi u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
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
      .i_write_block   (write_block),
      .i_write_error   (write_error),
      .i_write_defer   (write_defer),
      .i_write_done    (write_done),
      .o_read          (read),
      .i_read_block    (read_block),
      .i_read_data     (read_data),
      .i_read_error    (read_error),
      .i_read_defer    (read_defer),
      .i_read_done     (read_done)
  );

  // Decode both addresses
  assign write_access = decode(i_s_axil_awaddr);
  assign read_access = decode(i_s_axil_araddr);
  assign write_word = i_s_axil_awaddr[AXI_ADDR_W-1:WORD_LSB];
  assign read_word = i_s_axil_araddr[AXI_ADDR_W-1:WORD_LSB];
  assign write_field = i_s_axil_awaddr[BLOCK_LSB-1:WORD_LSB];
  assign read_field = i_s_axil_araddr[BLOCK_LSB-1:WORD_LSB];
  assign wdata = i_s_axil_wdata;

  // Control and status
  assign ctrl_write = write && write_access.globals &&
      write_word == REG_CTRL[AXI_ADDR_W-1:WORD_LSB];
  assign stop_write = ctrl_write && wdata[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      stop_r  <= 1'b0;
    end else begin
      start_r <= ctrl_write && wdata[0] && !wdata[1];
      stop_r  <= stop_write;
    end
  end

  assign o_start = start_r;
  assign o_stop  = stop_r;

  // Interrupt enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_enable_r <= '0;
    else if (write && write_access.globals && write_word == REG_IRQ_ENABLE[AXI_ADDR_W-1:WORD_LSB])
      irq_enable_r <= wdata[ERR_W-1:0];
  end

  // Clear errors and counters
  always_comb begin
    error_clear = '0;
    if (write && write_access.globals && write_word == REG_ERROR[AXI_ADDR_W-1:WORD_LSB])
      error_clear = wdata[ERR_W-1:0];
    count_clear = '0;
    if (write && write_access.globals &&
        i_s_axil_awaddr[GLOBAL_TOP-1:COUNT_LSB] == REG_COUNT_BASE[GLOBAL_TOP-1:COUNT_LSB])
      count_clear[i_s_axil_awaddr[COUNT_LSB-1:WORD_LSB]] = 1'b1;
  end

  etq_regs_counters #(
      .N_LINES(N_LINES),
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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

  // Capture the upper time on a TIME_LO read
  assign sample_count = {i_word, OFFSET_W'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) time_hi_r <= '0;
    else if (read && read_access.globals && read_word == REG_TIME_LO[AXI_ADDR_W-1:WORD_LSB])
      time_hi_r <= sample_count[SAMPLE_COUNT_W-1:AXI_DATA_W];
  end

  // Discriminator shadow and live sets
  for (genvar t = 0; t < N_TONES; t++) begin : g_disc
    logic select;

    assign select = write && write_access.disc &&
        i_s_axil_awaddr[DISC_TOP-1:BLOCK_LSB] == TONE_IDX_W'(t);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        disc_shadow_r[t] <= '0;
        disc_live_r[t]   <= '0;
      end else if (select) begin
        case (write_field)
          F_SHIFT: disc_shadow_r[t].shift <= wdata[SHIFT_W-1:0];
          F_COEF_A: disc_shadow_r[t].coef_a <= wdata[COEF_W-1:0];
          F_COEF_B: disc_shadow_r[t].coef_b <= wdata[COEF_W-1:0];
          F_THR0_LO: disc_shadow_r[t].thr0[AXI_DATA_W-1:0] <= wdata;
          F_THR0_HI: disc_shadow_r[t].thr0[THR_W-1:AXI_DATA_W] <= wdata[THR_HI_W-1:0];
          F_THR1_LO: disc_shadow_r[t].thr1[AXI_DATA_W-1:0] <= wdata;
          F_THR1_HI: disc_shadow_r[t].thr1[THR_W-1:AXI_DATA_W] <= wdata[THR_HI_W-1:0];
          F_DISC_COMMIT: disc_live_r[t] <= disc_shadow_r[t];
          default: ;
        endcase
      end
    end
  end

  assign o_disc_cfg = disc_live_r;

  // Branch table shadow entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_shadow_r <= '0;
    end else if (write && write_access.tbl_shadow) begin
      case (write_field)
        F_MASK: tbl_shadow_r.mask <= wdata;
        F_VALUE: tbl_shadow_r.value <= wdata;
        F_ACT_ENABLE: tbl_shadow_r.act_enable <= wdata[MAX_DRIVE-1:0];
        F_ACT_WAVE_LO: tbl_shadow_r.act_wave[WAVE_ACT_HALF-1:0] <= wdata;
        F_ACT_WAVE_HI: tbl_shadow_r.act_wave[MAX_DRIVE-1:WAVE_ACT_HALF] <= wdata;
        F_ENABLE: tbl_shadow_r.enable <= wdata[0];
        default: ;
      endcase
    end
  end

  // Commit the shadow into one live entry
  for (genvar e = 0; e < TABLE_ENTRIES; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) tbl_live_r[e] <= '0;
      else if (write && write_access.tbl_shadow && write_field == F_TBL_COMMIT &&
               wdata[ENTRY_IDX_W-1:0] == ENTRY_IDX_W'(e))
        tbl_live_r[e] <= tbl_shadow_r;
    end
  end

  assign o_table = tbl_live_r;

  // Waveform tables
  for (genvar d = 0; d < N_DRIVE; d++) begin : g_wave_channel
    for (genvar w = 0; w < WAVES; w++) begin : g_wave
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          wave_r[d][w] <= '0;
        end else if (write && write_access.wave &&
                     i_s_axil_awaddr[WAVE_TOP-1:WAVE_LSB] == CHANNEL_IDX_W'(d) &&
                     i_s_axil_awaddr[WAVE_LSB-1:WORD_LSB] == WAVE_IDX_W'(w)) begin
          wave_r[d][w].start  <= wdata[WAVE_START_W-1:0];
          wave_r[d][w].len_m1 <= wdata[WAVE_LEN_LSB+:WAVE_LEN_W];
        end
      end
    end
  end

  assign o_wave_table = wave_r;

  // Push staging, discarded by CLEAR and STOP
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue
    logic select;
    logic clear;

    assign select = write && write_access.queues && write_access.queue_index == QUEUE_IDX_W'(q);
    assign clear  = select && write_field == F_CLEAR && wdata[0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        push_stage_r[q]  <= '0;
        queue_clear_r[q] <= 1'b0;
      end else begin
        queue_clear_r[q] <= clear;
        if (clear || stop_write) push_stage_r[q] <= '0;
        else if (select && write_field < F_PUSH3) push_stage_r[q][write_field[1:0]] <= wdata;
      end
    end
  end

  assign o_queue_clear = queue_clear_r;

  // Look up the addressed queue
  always_comb begin
    push_full   = 1'b0;
    push_staged = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (write_access.queue_index == QUEUE_IDX_W'(q)) begin
        push_full   = i_queue_full[q];
        push_staged = push_stage_r[q];
      end
    end
    queue_level = '0;
    for (int q = 0; q < N_QUEUES; q++) begin
      if (read_access.queue_index == QUEUE_IDX_W'(q)) queue_level = i_queue_level[q];
    end
  end

  // Commit an instruction on PUSH3
  assign push3 = write && write_access.queues && write_field == F_PUSH3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
      push_queue_r <= '0;
      push_instr_r <= '0;
    end else begin
      push_valid_r <= push3 && !push_full;
      if (push3) begin
        push_queue_r <= write_access.queue_index;
        push_instr_r <= {wdata, push_staged};
      end
    end
  end

  assign o_push_valid = push_valid_r;
  assign o_push_queue = push_queue_r;
  assign o_push_instr = push_instr_r;

  // Envelope window
  assign env_write = write && write_access.env;
  assign env_read = read && read_access.env;

  etq_regs_env #(
      .N_DRIVE(N_DRIVE)
  ) u_env (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (env_write),
      .i_write_channel(i_s_axil_awaddr[ENV_TOP-1:ENV_LSB]),
      .i_write_sample (i_s_axil_awaddr[ENV_LSB-1:WORD_LSB]),
      .i_write_data   (wdata),
      .o_write_defer  (write_defer),
      .o_write_done   (write_done),
      .i_read         (env_read),
      .i_read_channel (i_s_axil_araddr[ENV_TOP-1:ENV_LSB]),
      .i_read_sample  (i_s_axil_araddr[ENV_LSB-1:WORD_LSB]),
      .o_read_done    (read_done),
      .o_read_data    (env_data),
      .o_busy         (env_busy),
      .o_env_req      (o_env_req),
      .i_env_req_ready(i_env_req_ready),
      .i_env_rsp_valid(i_env_rsp_valid),
      .i_env_rsp_rdata(i_env_rsp_rdata)
  );

  // Hold envelope accesses while another is open, reads first
  assign read_block  = read_access.env && env_busy;
  assign write_block = write_access.env && (env_busy || (read && read_access.env));

  // Write responses
  assign write_error = !write_access.mapped || (push3 && push_full);

  // Read multiplexer
  always_comb begin
    read_value = '0;
    if (read_access.globals) begin
      case (read_word)
        REG_ID[AXI_ADDR_W-1:WORD_LSB]: read_value = BLOCK_ID;
        REG_BUILD[AXI_ADDR_W-1:WORD_LSB]: read_value = BUILD_VALUE;
        REG_STATUS[AXI_ADDR_W-1:WORD_LSB]: read_value[2:0] = {i_start_held, i_stopping, i_running};
        REG_ERROR[AXI_ADDR_W-1:WORD_LSB]: read_value[ERR_W-1:0] = error;
        REG_IRQ_ENABLE[AXI_ADDR_W-1:WORD_LSB]: read_value[ERR_W-1:0] = irq_enable_r;
        REG_TIME_LO[AXI_ADDR_W-1:WORD_LSB]: read_value = sample_count[AXI_DATA_W-1:0];
        REG_TIME_HI[AXI_ADDR_W-1:WORD_LSB]: read_value = time_hi_r;
        default: begin
          if (i_s_axil_araddr[GLOBAL_TOP-1:COUNT_LSB] == REG_COUNT_BASE[GLOBAL_TOP-1:COUNT_LSB])
            read_value = count[i_s_axil_araddr[COUNT_LSB-1:WORD_LSB]];
        end
      endcase
    end else if (read_access.disc) begin
      for (int t = 0; t < N_TONES; t++) begin
        if (i_s_axil_araddr[DISC_TOP-1:BLOCK_LSB] == TONE_IDX_W'(t))
          read_value = disc_field(disc_shadow_r[t], read_field);
      end
    end else if (read_access.tbl_shadow) begin
      read_value = entry_field(tbl_shadow_r, read_field);
    end else if (read_access.tbl_live) begin
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        if (i_s_axil_araddr[TBL_TOP-1:BLOCK_LSB] == ENTRY_IDX_W'(e))
          read_value = entry_field(tbl_live_r[e], read_field);
      end
    end else if (read_access.queues) begin
      if (read_field == F_LEVEL) read_value[QUEUE_LEVEL_W-1:0] = queue_level;
    end else if (read_access.wave) begin
      for (int d = 0; d < N_DRIVE; d++) begin
        for (int w = 0; w < WAVES; w++) begin
          if (i_s_axil_araddr[WAVE_TOP-1:WAVE_LSB] == CHANNEL_IDX_W'(d) &&
              i_s_axil_araddr[WAVE_LSB-1:WORD_LSB] == WAVE_IDX_W'(w)) begin
            read_value[WAVE_START_W-1:0] = wave_r[d][w].start;
            read_value[WAVE_LEN_LSB+:WAVE_LEN_W] = wave_r[d][w].len_m1;
          end
        end
      end
    end
  end

  assign read_error = !read_access.mapped;
  assign read_defer = read_access.env;
  assign read_data  = read_done ? env_data : read_value;

  // Control pulses
  a_start_or_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start && o_stop));
  a_push_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_valid |=> !o_push_valid);
  a_push_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push_valid |-> int'(o_push_queue) < N_QUEUES);

endmodule
