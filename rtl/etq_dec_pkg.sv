// Decoder package

package etq_dec_pkg;
  import etq_pkg::etq_addr_t;
  import etq_pkg::AXI_DATA_W;
  import etq_pkg::SEQ_W;

  // Limits
  localparam int MAX_D = 7;
  localparam int MAX_DATA = 64;
  localparam int SRC_IDX_W = 3;
  localparam int SLOT_IDX_W = 4;
  localparam int ROUND_SLOTS = 4;
  localparam int ROUND_SLOT_W = 2;
  localparam int ROUND_W = 24;
  localparam int ROUND_TIMEOUT_W = 24;
  localparam int LIMIT_W = 16;
  localparam int SESSION_W = 8;
  localparam int ROWS_W = 5;
  localparam int EVENT_W = 10;
  localparam int OUT_DEPTH = 8;

  // Stabilizer types, also the engine index
  localparam int TYPE_X = 0;
  localparam int TYPE_Z = 1;
  localparam int N_TYPES = 2;

  // Edge directions, in the order a vertex picks its parent
  localparam int DIR_NW = 0;
  localparam int DIR_NE = 1;
  localparam int DIR_SW = 2;
  localparam int DIR_SE = 3;
  localparam int DIR_UP = 4;
  localparam int DIR_DOWN = 5;
  localparam int N_SPACE_DIRS = 4;
  localparam int N_DIRS = 6;

  // Neighbour codes of the geometry functions
  localparam int NBR_NONE = -1;
  localparam int NBR_BOUNDARY = -2;

  // Growth of an edge, full at 2
  localparam int GROWTH_W = 2;
  localparam logic [GROWTH_W-1:0] GROWTH_FULL = 2'd2;

  // Window engine phases
  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_PARITY = 3'd1,
    PHASE_FLOOD  = 3'd2,
    PHASE_GROW   = 3'd3,
    PHASE_PEEL   = 3'd4,
    PHASE_FLIP   = 3'd5
  } engine_phase_e;

  // Register stages from a processing element's change to the phase controller
  localparam int REDUCE_STAGES = 3;

  // Cycles from a decode start before its peel or overrun can be decided
  localparam int DECODE_MIN_CYCLES = 8;

  // Direction at the far end of an edge
  function automatic int opposite_dir(input int dir);
    int opposite;
    case (dir)
      DIR_NW:  opposite = DIR_SE;
      DIR_NE:  opposite = DIR_SW;
      DIR_SW:  opposite = DIR_NE;
      DIR_SE:  opposite = DIR_NW;
      DIR_UP:  opposite = DIR_DOWN;
      default: opposite = DIR_UP;
    endcase
    return opposite;
  endfunction

  // Output record
  localparam int OUT_W = 128;
  typedef enum logic [1:0] {
    REC_KIND_NONE   = 2'd0,
    REC_KIND_COMMIT = 2'd1,
    REC_KIND_END    = 2'd2
  } rec_kind_e;

  typedef struct packed {
    logic [MAX_DATA-1:0]  flips;
    logic [SESSION_W-1:0] session;
    logic [ROUND_W-1:0]   last_round;
    logic [ROUND_W-1:0]   first_round;
    logic [1:0]           reserved;
    logic                 last;
    logic                 logical_flip;
    logic                 overrun;
    logic                 stab_type;
    rec_kind_e            kind;
  } commit_rec_t;

  // Session flags of the end record
  localparam int FLAG_STALE = 0;
  localparam int FLAG_EARLY = 1;
  localparam int FLAG_DUPLICATE = 2;
  localparam int FLAG_MISSING = 3;
  localparam int FLAG_TIMEOUT = 4;
  localparam int FLAG_BACKLOG = 5;
  localparam int FLAG_OVERRUN = 6;
  localparam int FLAG_STOPPED = 7;
  localparam int FLAG_DROP = 8;
  localparam int FLAGS_W = 16;

  typedef struct packed {
    logic [OUT_W-57:0]    reserved_high;
    logic [SESSION_W-1:0] session;
    logic [FLAGS_W-1:0]   flags;
    logic [ROUND_W-1:0]   rounds;
    logic                 reserved_low;
    logic                 basis;
    logic                 frame_parity;
    logic                 data_parity;
    logic                 outcome;
    logic                 outcome_valid;
    rec_kind_e            kind;
  } end_rec_t;

  // Sticky errors
  localparam int DEC_ERR_STALE = 0;
  localparam int DEC_ERR_EARLY = 1;
  localparam int DEC_ERR_DUPLICATE = 2;
  localparam int DEC_ERR_TIMEOUT = 3;
  localparam int DEC_ERR_BACKLOG = 4;
  localparam int DEC_ERR_OVERRUN = 5;
  localparam int DEC_ERR_DROP = 6;
  localparam int DEC_ERR_END = 7;
  localparam int DEC_ERR_W = 8;

  // Counters
  localparam int DEC_COUNT_STALE = 0;
  localparam int DEC_COUNT_EARLY = 1;
  localparam int DEC_COUNT_DUPLICATE = 2;
  localparam int DEC_COUNT_MISSING = 3;
  localparam int DEC_COUNT_OVERRUN = 4;
  localparam int DEC_COUNT_DROP = 5;
  localparam int DEC_COUNT_DECODES = 6;
  localparam int DEC_COUNTERS = 7;

  // Register map
  localparam logic [31:0] DEC_BLOCK_ID = 32'h4554_5144;
  localparam logic [7:0] DEC_BLOCK_VERSION = 8'h11;
  localparam etq_addr_t DREG_ID = 20'h0_0000;
  localparam etq_addr_t DREG_BUILD = 20'h0_0004;
  localparam etq_addr_t DREG_CTRL = 20'h0_0008;
  localparam etq_addr_t DREG_STATUS = 20'h0_000C;
  localparam etq_addr_t DREG_ERROR = 20'h0_0010;
  localparam etq_addr_t DREG_IRQ_ENABLE = 20'h0_0014;
  localparam etq_addr_t DREG_CONFIG = 20'h0_0018;
  localparam etq_addr_t DREG_N_ROUNDS = 20'h0_001C;
  localparam etq_addr_t DREG_ROUND_TIMEOUT = 20'h0_0020;
  localparam etq_addr_t DREG_DECODE_LIMIT = 20'h0_0024;
  localparam etq_addr_t DREG_ROUNDS = 20'h0_0028;
  localparam etq_addr_t DREG_SESSION = 20'h0_002C;
  localparam etq_addr_t DREG_COUNT_BASE = 20'h0_0040;
  localparam etq_addr_t DREG_FRAME_X_BASE = 20'h0_0080;
  localparam etq_addr_t DREG_FRAME_Z_BASE = 20'h0_0090;
  localparam etq_addr_t DREG_MAP_BASE = 20'h0_1000;
  localparam int FRAME_WORDS = MAX_DATA / AXI_DATA_W;

  // Qubit map entry
  typedef struct packed {
    logic                  mapped;
    logic [7:0]            reserved;
    logic [SRC_IDX_W-1:0]  source;
    logic [SLOT_IDX_W-1:0] slot;
    logic [SEQ_W-1:0]      seq;
  } map_entry_t;

  // Code sizes
  function automatic int num_data(input int d);
    return d * d;
  endfunction

  function automatic int num_stab(input int d);
    return (d * d - 1) / 2;
  endfunction

  function automatic int num_qubits(input int d);
    return 2 * d * d - 1;
  endfunction

  function automatic int window_rows(input int d);
    return 2 * d;
  endfunction

  function automatic int key_width(input int d);
    return $clog2(window_rows(d) * num_stab(d) + 1);
  endfunction

  // Plaquette (row, col), 0 to d each, covers data rows row-1..row and columns col-1..col
  function automatic bit plaq_exists(input int d, input int stab_type, input int row,
                                     input int col);
    bit is_z;
    bit exists;
    is_z   = ((row % 2) == (col % 2));
    exists = 1'b0;
    if (row >= 0 && col >= 0 && row <= d && col <= d) begin
      if (stab_type == TYPE_Z) exists = is_z && row != 0 && row != d;
      else exists = !is_z && col != 0 && col != d;
    end
    return exists;
  endfunction

  // Stabilizer index of a plaquette, numbered row-major within its type. X rows hold
  // (d - 1) / 2 plaquettes each and Z rows (d + 1) / 2, so the index has a closed form.
  function automatic int stab_index(input int d, input int stab_type, input int row, input int col);
    int index;
    index = NBR_NONE;
    if (plaq_exists(d, stab_type, row, col)) begin
      if (stab_type == TYPE_X) index = row * ((d - 1) / 2) + (col - 1 - (row % 2)) / 2;
      else index = (row - 1) * ((d + 1) / 2) + col / 2;
    end
    return index;
  endfunction

  function automatic int stab_row(input int d, input int stab_type, input int k);
    return (stab_type == TYPE_X) ? k / ((d - 1) / 2) : 1 + k / ((d + 1) / 2);
  endfunction

  function automatic int stab_col(input int d, input int stab_type, input int k);
    int row;
    row = stab_row(d, stab_type, k);
    if (stab_type == TYPE_X) return 2 * (k % ((d - 1) / 2)) + 1 + (row % 2);
    return 2 * (k % ((d + 1) / 2)) + (row % 2);
  endfunction

  // Data qubit on a space direction of a stabilizer, or NBR_NONE
  function automatic int stab_data(input int d, input int stab_type, input int k, input int dir);
    int data_row;
    int data_col;
    int qubit;
    data_row = stab_row(d, stab_type, k) - ((dir == DIR_NW || dir == DIR_NE) ? 1 : 0);
    data_col = stab_col(d, stab_type, k) - ((dir == DIR_NW || dir == DIR_SW) ? 1 : 0);
    qubit = NBR_NONE;
    if (dir < N_SPACE_DIRS && data_row >= 0 && data_row < d && data_col >= 0 && data_col < d)
      qubit = data_row * d + data_col;
    return qubit;
  endfunction

  // Same-type neighbour across a space direction, NBR_BOUNDARY or NBR_NONE
  function automatic int stab_nbr(input int d, input int stab_type, input int k, input int dir);
    int row;
    int col;
    int nbr;
    row = stab_row(d, stab_type, k) + ((dir == DIR_NW || dir == DIR_NE) ? -1 : 1);
    col = stab_col(d, stab_type, k) + ((dir == DIR_NW || dir == DIR_SW) ? -1 : 1);
    nbr = NBR_NONE;
    if (stab_data(d, stab_type, k, dir) != NBR_NONE) begin
      if (plaq_exists(d, stab_type, row, col)) nbr = stab_index(d, stab_type, row, col);
      else nbr = NBR_BOUNDARY;
    end
    return nbr;
  endfunction

  // Owner of a space edge: the upper stabilizer, or the only one on a boundary edge
  function automatic bit stab_owns(input int d, input int stab_type, input int k, input int dir);
    int nbr;
    nbr = stab_nbr(d, stab_type, k, dir);
    return (nbr == NBR_BOUNDARY) || (nbr >= 0 && (dir == DIR_SW || dir == DIR_SE));
  endfunction

  function automatic logic [N_SPACE_DIRS-1:0] stab_owned_dirs(input int d, input int stab_type,
                                                              input int k);
    logic [N_SPACE_DIRS-1:0] owned;
    for (int dir = 0; dir < N_SPACE_DIRS; dir++) owned[dir] = stab_owns(d, stab_type, k, dir);
    return owned;
  endfunction

  function automatic logic [MAX_DATA-1:0] stab_support(input int d, input int stab_type,
                                                       input int k);
    logic [MAX_DATA-1:0] support;
    support = '0;
    for (int dir = 0; dir < N_SPACE_DIRS; dir++) begin
      if (stab_data(d, stab_type, k, dir) != NBR_NONE)
        support[stab_data(d, stab_type, k, dir)] = 1'b1;
    end
    return support;
  endfunction

  // Logical supports: Z along data row 0, X along data column 0
  function automatic logic [MAX_DATA-1:0] logical_support(input int d, input int stab_type);
    logic [MAX_DATA-1:0] support;
    support = '0;
    for (int q = 0; q < d * d; q++) begin
      if (stab_type == TYPE_Z) support[q] = (q < d);
      else support[q] = ((q % d) == 0);
    end
    return support;
  endfunction

endpackage
