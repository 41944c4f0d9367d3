// Etamine-QCS shared types

package etq_pkg;

  // Converter words
  localparam int SAMPLES_PER_WORD = 8;
  localparam int SAMPLE_W = 16;
  localparam int CONV_WORD_W = SAMPLES_PER_WORD * SAMPLE_W;
  localparam int OFFSET_W = 3;

  // Build limits
  localparam int MAX_TONES = 16;
  localparam int MAX_DRIVE = 16;
  localparam int MAX_QUEUES = MAX_TONES + MAX_DRIVE;
  localparam int QUEUE_IDX_W = 5;
  localparam int TONE_IDX_W = 4;
  localparam int RV_W = 2 * MAX_TONES;

  // Timebase
  localparam int SAMPLE_COUNT_W = 64;
  localparam int WORD_COUNT_W = SAMPLE_COUNT_W - OFFSET_W;
  localparam int TAG_W = 24;

  // Timing contract
  localparam int LEAD = 16;
  localparam int AHEAD = 8;
  localparam int FEEDBACK_LATENCY = 32;
  localparam int PLAYER_LEAD = 12;
  localparam int HANDOFF = FEEDBACK_LATENCY - PLAYER_LEAD;
  localparam int CMD_LEAD = LEAD - 1;
  localparam int PLAY_DELAY = CMD_LEAD - PLAYER_LEAD;
  // A collision reaches the counters one cycle after its start is decoded
  localparam int COLLISION_LEAD = PLAYER_LEAD - 1;
  localparam int RESULT_LATENCY = 13;
  localparam int PRODUCT_LATENCY = 3;
  localparam int BOXCAR_LATENCY = 8;
  localparam int STOP_DRAIN = 64;

  // Readout NCO sits one cycle behind the port word, the player's five ahead
  localparam int READOUT_NCO_ADVANCE = -1;
  localparam int PLAYER_NCO_ADVANCE = 5;

  // Queues
  localparam int QUEUE_DEPTH = 256;
  localparam int QUEUE_LEVEL_W = 9;
  localparam int PENDING_DEPTH = AHEAD + 1;
  localparam int SKIP_W = 8;

  // Branch table and waveforms
  localparam int TABLE_ENTRIES = 64;
  localparam int ENTRY_IDX_W = 6;
  localparam int WAVES = 16;
  localparam int WAVE_IDX_W = 4;
  localparam int ENV_SAMPLES = 4096;
  localparam int ENV_WORDS = ENV_SAMPLES / SAMPLES_PER_WORD;
  localparam int ENV_ADDR_W = 9;
  localparam int ENV_BANK_WORDS = ENV_WORDS / 2;
  localparam int ENV_WORD_W = 2 * SAMPLE_W * SAMPLES_PER_WORD;

  // Readout arithmetic
  localparam int PRODUCT_W = 32;
  localparam int ACC_W = 48;
  localparam int WINDOW_LEN_W = 16;
  localparam int SEQ_W = 16;
  localparam int DISC_IN_W = 24;
  localparam int COEF_W = 18;
  localparam int PROJ_W = DISC_IN_W + COEF_W + 1;
  localparam int THR_W = 48;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_MAX = 24;

  // NCO
  localparam int PHASE_W = 32;
  localparam int NCO_AMPLITUDE = 32767;

  // Sticky error bits
  localparam int ERR_LATE = 0;
  localparam int ERR_ILLEGAL = 1;
  localparam int ERR_QUEUE_FULL = 2;
  localparam int ERR_TIMEOUT = 3;
  localparam int ERR_OVERLAP = 4;
  localparam int ERR_COLLISION = 5;
  localparam int ERR_DROP = 6;
  localparam int ERR_ADC_GAP = 7;
  localparam int ERR_DAC_STALL = 8;
  localparam int ERR_W = 9;

  // Register file
  localparam int AXI_ADDR_W = 20;
  localparam int AXI_DATA_W = 32;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  typedef logic [AXI_ADDR_W-1:0] etq_addr_t;
  localparam logic [31:0] BLOCK_ID = 32'h4554_5143;
  localparam logic [7:0] BLOCK_VERSION = 8'h11;

  localparam etq_addr_t REG_ID = 20'h0_0000;
  localparam etq_addr_t REG_BUILD = 20'h0_0004;
  localparam etq_addr_t REG_CTRL = 20'h0_0008;
  localparam etq_addr_t REG_STATUS = 20'h0_000C;
  localparam etq_addr_t REG_ERROR = 20'h0_0010;
  localparam etq_addr_t REG_IRQ_ENABLE = 20'h0_0014;
  localparam etq_addr_t REG_TIME_LO = 20'h0_0018;
  localparam etq_addr_t REG_TIME_HI = 20'h0_001C;
  localparam etq_addr_t REG_COUNT_BASE = 20'h0_0020;
  localparam int COUNT_LATE = 0;
  localparam int COUNT_TIMEOUT = 1;
  localparam int COUNT_DROP = 2;
  localparam int COUNT_COLLISION = 3;
  localparam int COUNT_OVERLAP = 4;
  localparam int COUNT_ILLEGAL = 5;
  localparam int COUNT_ADC_GAP = 6;
  localparam int COUNT_DAC_STALL = 7;
  localparam int COUNTERS = 8;

  localparam etq_addr_t REG_DISC_BASE = 20'h0_1000;
  localparam etq_addr_t DISC_STRIDE = 20'h0_0020;
  localparam etq_addr_t DISC_SHIFT = 20'h0_0000;
  localparam etq_addr_t DISC_COEF_A = 20'h0_0004;
  localparam etq_addr_t DISC_COEF_B = 20'h0_0008;
  localparam etq_addr_t DISC_THR0_LO = 20'h0_000C;
  localparam etq_addr_t DISC_THR0_HI = 20'h0_0010;
  localparam etq_addr_t DISC_THR1_LO = 20'h0_0014;
  localparam etq_addr_t DISC_THR1_HI = 20'h0_0018;
  localparam etq_addr_t DISC_COMMIT = 20'h0_001C;

  localparam etq_addr_t REG_TBL_SHADOW = 20'h0_2000;
  localparam etq_addr_t TBL_MASK = 20'h0_0000;
  localparam etq_addr_t TBL_VALUE = 20'h0_0004;
  localparam etq_addr_t TBL_ACT_ENABLE = 20'h0_0008;
  localparam etq_addr_t TBL_ACT_WAVE_LO = 20'h0_000C;
  localparam etq_addr_t TBL_ACT_WAVE_HI = 20'h0_0010;
  localparam etq_addr_t TBL_ENABLE = 20'h0_0014;
  localparam etq_addr_t REG_TBL_COMMIT = 20'h0_2018;
  localparam etq_addr_t REG_TBL_LIVE = 20'h0_2800;
  localparam etq_addr_t TBL_STRIDE = 20'h0_0020;

  localparam etq_addr_t REG_QUEUE_BASE = 20'h0_4000;
  localparam etq_addr_t QUEUE_STRIDE = 20'h0_0020;
  localparam etq_addr_t QUEUE_PUSH0 = 20'h0_0000;
  localparam etq_addr_t QUEUE_PUSH3 = 20'h0_000C;
  localparam etq_addr_t QUEUE_LEVEL = 20'h0_0010;
  localparam etq_addr_t QUEUE_CLEAR = 20'h0_0014;
  localparam int DRIVE_QUEUE_FIRST = 16;

  localparam etq_addr_t REG_WAVE_BASE = 20'h0_6000;
  localparam etq_addr_t WAVE_STRIDE = 20'h0_0040;

  localparam etq_addr_t REG_ENV_BASE = 20'h8_0000;
  localparam etq_addr_t ENV_STRIDE = 20'h0_4000;

  // Instruction fields
  localparam int ARG_W = 32;
  localparam int OPCODE_W = 8;
  localparam int TIMEOUT_W = 16;
  localparam int WAVE_START_W = 8;
  localparam int WAVE_LEN_W = 12;

  // Opcodes
  typedef enum logic [OPCODE_W-1:0] {
    OP_PLAY        = 8'h01,
    OP_WINDOW      = 8'h02,
    OP_SET_FREQ    = 8'h03,
    OP_SET_PHASE   = 8'h04,
    OP_WAIT_BRANCH = 8'h05
  } etq_opcode_e;

  // Instruction as pushed, push word 0 in bits 31:0
  typedef struct packed {
    logic [ARG_W-1:0]                  arg;
    logic [MAX_TONES-1:0]              tone_mask;
    logic [SKIP_W-1:0]                 skip;
    logic [OPCODE_W-1:0]               opcode;
    logic [SAMPLE_COUNT_W-1:0] sample;
  } etq_instr_t;

  // WAIT_BRANCH argument word
  typedef struct packed {
    logic [TIMEOUT_W-1:0]   timeout;
    logic [1:0]             reserved_hi;
    logic [ENTRY_IDX_W-1:0] last;
    logic [1:0]             reserved_lo;
    logic [ENTRY_IDX_W-1:0] first;
  } etq_wait_arg_t;

  // Command for one word, reaching its unit CMD_LEAD cycles ahead
  typedef struct packed {
    logic                valid;
    logic [TAG_W-1:0]    word;
    logic [OFFSET_W-1:0] offset;
    logic [ARG_W-1:0]    arg;
  } etq_cmd_t;

  // Window starts of one word, one per sample, delivered like a command
  typedef struct packed {
    logic [SAMPLES_PER_WORD-1:0]                   start;
    logic [TAG_W-1:0]                              word;
    logic [SAMPLES_PER_WORD-1:0][WINDOW_LEN_W-1:0] len_m1;
  } etq_window_cmd_t;

  typedef struct packed {
    logic                   valid;
    logic [TAG_W-1:0]       word;
    logic [OFFSET_W-1:0]    offset;
    logic [MAX_TONES-1:0]   tone_mask;
    logic [ENTRY_IDX_W-1:0] first;
    logic [ENTRY_IDX_W-1:0] last;
    logic [TIMEOUT_W-1:0]   timeout;
  } etq_wait_cmd_t;

  typedef struct packed {
    logic valid;
    logic taken;
    logic timeout;
  } etq_outcome_t;

  // Pulse start at the player, PLAYER_LEAD cycles ahead of its word
  typedef struct packed {
    logic                  valid;
    logic [OFFSET_W-1:0]   offset;
    logic [WAVE_IDX_W-1:0] wave;
  } etq_start_t;

  // Window result, from the boxcar and then the discriminator
  typedef struct packed {
    logic                    valid;
    logic [TAG_W-1:0]        word;
    logic [OFFSET_W-1:0]     offset;
    logic [SEQ_W-1:0]        seq;
    logic                    truncated;
    logic                    aborted;
    logic                    state;
    logic                    leak;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } etq_result_t;

  // Record slot on the result stream
  localparam int RECORD_W = 128;
  localparam int RECORD_KEEP_W = RECORD_W / 8;
  typedef struct packed {
    logic [RECORD_W-ACC_W*2-SEQ_W-TONE_IDX_W-5:0] reserved;
    logic                                         aborted;
    logic                                         truncated;
    logic                                         leak;
    logic                                         state;
    logic [TONE_IDX_W-1:0]                        tone;
    logic [SEQ_W-1:0]                             seq;
    logic signed [ACC_W-1:0]                      q;
    logic signed [ACC_W-1:0]                      i;
  } etq_record_t;

  typedef struct packed {
    logic [SHIFT_W-1:0]       shift;
    logic signed [COEF_W-1:0] coef_a;
    logic signed [COEF_W-1:0] coef_b;
    logic signed [THR_W-1:0]  thr0;
    logic signed [THR_W-1:0]  thr1;
  } etq_disc_cfg_t;

  // Result vector bit 16+t is the leakage flag of tone t, bit t its state
  typedef struct packed {
    logic                                 enable;
    logic [RV_W-1:0]                      mask;
    logic [RV_W-1:0]                      value;
    logic [MAX_DRIVE-1:0]                 act_enable;
    logic [MAX_DRIVE-1:0][WAVE_IDX_W-1:0] act_wave;
  } etq_entry_t;

  typedef struct packed {
    logic [WAVE_LEN_W-1:0]   len_m1;
    logic [WAVE_START_W-1:0] start;
  } etq_wave_t;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [ENV_ADDR_W-1:0] addr;
    logic [ENV_WORD_W-1:0] wdata;
  } etq_env_req_t;

  // Signed modular distance between two word tags
  function automatic logic signed [TAG_W-1:0] tag_diff(input logic [TAG_W-1:0] a,
                                                       input logic [TAG_W-1:0] b);
    return signed'(a - b);
  endfunction

endpackage
