// Instruction queue types

package etq_seq_pkg;
  import etq_pkg::*;

  // Command kinds
  localparam int KINDS = 5;
  localparam int KIND_PLAY = 0;
  localparam int KIND_WINDOW = 1;
  localparam int KIND_FREQ = 2;
  localparam int KIND_PHASE = 3;
  localparam int KIND_WAIT = 4;

  // Four low bits tell apart the PENDING_DEPTH consecutive words that pending targets span
  localparam int TAG_BITS = 4;

  // Buffers that can issue, the main one and the skip continuation
  localparam int MAIN = 0;
  localparam int ALT = 1;
  localparam int BUFFERS = 2;

  // Fields that tell a second command of one kind for one word or sample
  typedef struct packed {
    logic [KINDS-1:0]    kind;
    logic [TAG_BITS-1:0] tag;
    logic [OFFSET_W-1:0] offset;
  } etq_seq_key_t;

  typedef struct packed {
    logic [KINDS-1:0]     kind;
    logic [TAG_BITS-1:0]  tag;
    logic [OFFSET_W-1:0]  offset;
    logic [MAX_TONES-1:0] tone_mask;
    logic [ARG_W-1:0]     arg;
  } etq_seq_entry_t;

endpackage
