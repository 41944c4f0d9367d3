// Instruction queue

module etq_seq_queue
  import etq_pkg::*;
  import etq_seq_pkg::*;
#(
    parameter  bit DRIVE  = 1'b0,
    parameter  int NEAR_W,
    localparam int HIGH_W = WORD_COUNT_W - NEAR_W
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Timebase view
    input  logic                                i_issue_enable,
    input  logic                                i_dispatch_enable,
    input  logic                                i_stop,
    input  logic                                i_word_advancing,
    input  logic            [ WORD_COUNT_W-1:0] i_word_next,
    input  logic                                i_word_next_negative,
    input  logic            [       HIGH_W-1:0] i_word_next_high_plus,
    input  logic            [        TAG_W-1:0] i_word_lead,
    // Pushes, with the instruction registered one cycle after the valid
    input  logic                                i_push_valid,
    input  etq_instr_t                          i_push_instr,
    input  logic                                i_clear,
    output logic                                o_full,
    output logic            [QUEUE_LEVEL_W-1:0] o_level,
    // Commands
    output etq_cmd_t                            o_play_cmd,
    output etq_window_cmd_t                     o_window_cmd,
    output etq_cmd_t                            o_freq_cmd,
    output etq_cmd_t                            o_phase_cmd,
    output etq_wait_cmd_t                       o_wait_cmd,
    input  etq_outcome_t                        i_outcome,
    // Events
    output logic                                o_late,
    output logic                                o_illegal
);

  localparam int ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int POS_W = QUEUE_LEVEL_W + 1;
  localparam int SLOTS = 3;
  localparam int ALT_SLOTS = 2;
  localparam int COUNT_W = 2;
  localparam int SUM_W = COUNT_W + 1;
  localparam int RANGE_W = $clog2(LEAD + AHEAD + 1);
  localparam int CHUNK_W = 8;
  localparam int CHUNKS = (HIGH_W + CHUNK_W - 1) / CHUNK_W;

  localparam logic [POS_W-1:0] FULL_LEVEL = POS_W'(QUEUE_DEPTH);

  typedef struct packed {
    logic [WORD_COUNT_W-1:0] word;
    logic [OFFSET_W-1:0]     offset;
    logic [KINDS-1:0]        kind;
    logic [SKIP_W-1:0]       skip;
    logic [MAX_TONES-1:0]    tone_mask;
    logic [ARG_W-1:0]        arg;
  } slot_t;

  // Position of a word against the next cycle's issue window
  typedef struct packed {
    logic due;
    logic at_lead;
    logic late;
  } reach_t;

  // First instruction of a buffer, as it would issue
  typedef struct packed {
    logic                ready;
    logic                legal;
    logic                duplicate;
    logic                wait_kind;
    reach_t              reach;
    logic [TAG_BITS-1:0] tag;
  } front_t;

  function automatic slot_t decode(input etq_instr_t instr);
    slot_t slot;
    slot.word      = instr.sample[SAMPLE_COUNT_W-1:OFFSET_W];
    slot.offset    = instr.sample[OFFSET_W-1:0];
    slot.skip      = instr.skip;
    slot.tone_mask = instr.tone_mask;
    slot.arg       = instr.arg;
    slot.kind      = '0;
    case (instr.opcode)
      OP_PLAY:        slot.kind[KIND_PLAY] = DRIVE;
      OP_WINDOW:      slot.kind[KIND_WINDOW] = !DRIVE;
      OP_SET_FREQ:    slot.kind[KIND_FREQ] = 1'b1;
      OP_SET_PHASE:   slot.kind[KIND_PHASE] = 1'b1;
      OP_WAIT_BRANCH: slot.kind[KIND_WAIT] = DRIVE;
      default:        slot.kind = '0;
    endcase
    return slot;
  endfunction

  // Compare the high bits in byte chunks, combined as a tree
  function automatic logic less_than(input logic [HIGH_W-1:0] a, input logic [HIGH_W-1:0] b);
    logic [CHUNKS*CHUNK_W-1:0] a_wide;
    logic [CHUNKS*CHUNK_W-1:0] b_wide;
    logic [        CHUNKS-1:0] less;
    logic [        CHUNKS-1:0] equal;
    logic                      above_equal;
    logic                      result;
    a_wide = (CHUNKS * CHUNK_W)'(a);
    b_wide = (CHUNKS * CHUNK_W)'(b);
    for (int i = 0; i < CHUNKS; i++) begin
      less[i]  = a_wide[i*CHUNK_W+:CHUNK_W] < b_wide[i*CHUNK_W+:CHUNK_W];
      equal[i] = a_wide[i*CHUNK_W+:CHUNK_W] == b_wide[i*CHUNK_W+:CHUNK_W];
    end
    result = 1'b0;
    for (int i = 0; i < CHUNKS; i++) begin
      above_equal = 1'b1;
      for (int j = i + 1; j < CHUNKS; j++) above_equal = above_equal && equal[j];
      result = result || (less[i] && above_equal);
    end
    return result;
  endfunction

  // Compare once against the next cycle's word, so issue only reads flags. That word is
  // W+1 while the word advances and -LEAD otherwise. Only the low NEAR_W bits are subtracted,
  // and the high bits are compared with the next word's and their successor, so no carry
  // chain is long. Instruction words are never negative, so while the pre-roll makes the
  // next word negative, none lies before it and only words below 2**NEAR_W can be in range.
  function automatic reach_t reach(
      input logic [WORD_COUNT_W-1:0] word, input logic [WORD_COUNT_W-1:0] word_next,
      input logic word_next_negative, input logic [HIGH_W-1:0] word_next_high_plus,
      input logic advancing);
    logic   [  NEAR_W:0] low_diff;
    logic                borrow;
    logic   [HIGH_W-1:0] high;
    logic   [HIGH_W-1:0] next_high;
    logic                ahead;
    logic                in_range;
    logic                in_idle_range;
    reach_t              result;
    low_diff = {1'b0, word[NEAR_W-1:0]} - {1'b0, word_next[NEAR_W-1:0]};
    borrow = low_diff[NEAR_W];
    high = word[WORD_COUNT_W-1:NEAR_W];
    next_high = word_next[WORD_COUNT_W-1:NEAR_W];
    ahead = !word_next_negative && (less_than(high, next_high) || ((high == next_high) && borrow));
    in_range = (borrow ? (high == word_next_high_plus) :
        (!word_next_negative && (high == next_high))) &&
        (low_diff[NEAR_W-1:RANGE_W] == '0);

    // Take W as -LEAD while idle or draining
    in_idle_range = word[WORD_COUNT_W-1:RANGE_W] == '0;
    if (advancing) begin
      result.late    = ahead || (in_range && (low_diff[RANGE_W-1:0] < RANGE_W'(LEAD)));
      result.at_lead = ahead || (in_range && (low_diff[RANGE_W-1:0] <= RANGE_W'(LEAD)));
      result.due     = ahead || (in_range && (low_diff[RANGE_W-1:0] <= RANGE_W'(LEAD + AHEAD)));
    end else begin
      result.late    = 1'b0;
      result.at_lead = in_idle_range && (word[RANGE_W-1:0] == '0);
      result.due     = in_idle_range && (word[RANGE_W-1:0] <= RANGE_W'(AHEAD));
    end
    return result;
  endfunction

  function automatic logic earlier(input logic [POS_W-1:0] a, input logic [POS_W-1:0] b);
    logic [POS_W-1:0] diff;
    diff = a - b;
    return diff[POS_W-1];
  endfunction

  // Queue positions
  logic           [  POS_W-1:0] tail_r;
  logic           [  POS_W-1:0] tail_nxt;
  logic           [  POS_W-1:0] head_r;
  logic           [  POS_W-1:0] head_nxt;
  logic           [  POS_W-1:0] level;
  logic                         push;
  logic                         skip_debt;

  // Main head buffer
  slot_t                        main_slot_r       [    SLOTS];
  slot_t                        main_slot_nxt     [    SLOTS];
  reach_t                       main_reach_r;
  reach_t                       main_reach_nxt;
  logic           [COUNT_W-1:0] main_count_r;
  logic           [COUNT_W-1:0] main_count_nxt;
  logic           [  POS_W-1:0] main_fetch_r;
  logic           [  POS_W-1:0] main_fetch_nxt;
  logic                         main_inflight_r;
  logic                         main_inflight_nxt;
  logic           [  POS_W-1:0] main_target_r;
  logic           [  POS_W-1:0] main_target_nxt;

  // Alternate head buffer, the skip continuation of a wait
  slot_t                        alt_slot_r        [ALT_SLOTS];
  slot_t                        alt_slot_nxt      [ALT_SLOTS];
  reach_t                       alt_reach_r;
  reach_t                       alt_reach_nxt;
  logic           [COUNT_W-1:0] alt_count_r;
  logic           [COUNT_W-1:0] alt_count_nxt;
  logic           [  POS_W-1:0] alt_head_r;
  logic           [  POS_W-1:0] alt_head_nxt;
  logic           [  POS_W-1:0] alt_fetch_r;
  logic           [  POS_W-1:0] alt_fetch_nxt;
  logic                         alt_inflight_r;
  logic                         alt_inflight_nxt;
  logic           [  POS_W-1:0] alt_target_r;
  logic           [  POS_W-1:0] alt_target_nxt;
  logic                         keep_alt;

  // Wait state
  logic                         waiting_r;
  logic                         waiting_nxt;
  logic           [ SKIP_W-1:0] skip_r;
  logic           [ SKIP_W-1:0] skip_nxt;
  logic                         skipping_r;
  logic                         skipping_nxt;
  logic                         resume;
  logic                         blocked;
  logic                         use_alt;

  // First instructions of both buffers
  slot_t                        front_slot        [  BUFFERS];
  reach_t                       front_reach       [  BUFFERS];
  logic           [COUNT_W-1:0] front_count       [  BUFFERS];
  etq_seq_key_t                 front_key         [  BUFFERS];
  logic           [BUFFERS-1:0] duplicate;
  front_t                       front             [  BUFFERS];

  // Buffer that issues in this cycle
  slot_t                        live_slot         [    SLOTS];
  front_t                       live;
  logic           [COUNT_W-1:0] live_count;
  logic           [  POS_W-1:0] live_fetch;
  logic           [  POS_W-1:0] live_fetch_next;
  logic           [  POS_W-1:0] live_head;
  logic           [  POS_W-1:0] live_head_next;
  logic           [  POS_W-1:0] live_target;
  logic           [  POS_W-1:0] second_target;
  logic                         live_inflight;
  reach_t                       first_reach;
  reach_t                       second_reach;
  reach_t                       main_first_reach;
  reach_t                       main_second_reach;
  reach_t                       alt_first_reach;
  reach_t                       alt_second_reach;

  // RAM write, one cycle behind the push
  logic                         write_r;
  logic           [ ADDR_W-1:0] write_addr_r;

  // RAM read
  etq_instr_t                   ram_rdata;
  slot_t                        read_slot;
  reach_t                       read_reach;
  logic           [  POS_W-1:0] read_target;
  logic           [  POS_W-1:0] read_target_next;
  logic                         main_room;
  logic                         alt_room;
  logic                         main_fetchable;
  logic                         alt_fetchable;
  logic                         want_main;
  logic                         want_alt;
  logic                         read;
  logic           [  POS_W-1:0] read_position;
  logic                         read_written;
  logic                         forward;
  logic                         forward_r;

  // Issue
  logic                         flush;
  logic                         issue;
  logic                         accept;
  logic                         bypass;
  logic                         insert;
  logic                         wait_start;

  etq_seq_entry_t               issued;
  logic                         pending_full;

  logic                         late_r;
  logic                         illegal_r;

  // Select the continuation on the outcome cycle
  assign resume  = waiting_r && i_outcome.valid;
  assign blocked = waiting_r && !i_outcome.valid;
  assign use_alt = DRIVE && resume && i_outcome.taken && !i_outcome.timeout && skipping_r;

  // Decide issue for both buffers ahead of the outcome, so the outcome only selects
  always_comb begin
    front_slot[MAIN]  = main_slot_r[0];
    front_slot[ALT]   = alt_slot_r[0];
    front_reach[MAIN] = main_reach_r;
    front_reach[ALT]  = alt_reach_r;
    front_count[MAIN] = main_count_r;
    front_count[ALT]  = alt_count_r;
    for (int b = 0; b < BUFFERS; b++) begin
      front_key[b].kind = front_slot[b].kind;
      front_key[b].tag = front_reach[b].late ? i_word_lead[TAG_BITS-1:0] :
          front_slot[b].word[TAG_BITS-1:0];
      front_key[b].offset = front_slot[b].offset;
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      front[b].ready = (front_count[b] != '0) && front_reach[b].due && !pending_full;
      front[b].legal = |front_slot[b].kind;
      front[b].duplicate = duplicate[b];
      front[b].wait_kind = front_slot[b].kind[KIND_WAIT];
      front[b].reach = front_reach[b];
      front[b].tag = front_key[b].tag;
    end
  end

  // Select the positions of the live buffer, each computed from registers
  always_comb begin
    main_room      = (SUM_W'(main_count_r) + SUM_W'(main_inflight_r)) < SUM_W'(SLOTS);
    alt_room       = (SUM_W'(alt_count_r) + SUM_W'(alt_inflight_r)) < SUM_W'(ALT_SLOTS);
    main_fetchable = earlier(main_fetch_r, tail_r);
    alt_fetchable  = earlier(alt_fetch_r, tail_r);
    if (use_alt) begin
      live_fetch_next = alt_fetch_r + 1'b1;
      live_head_next  = alt_head_r + 1'b1;
      second_target   = alt_head_r + POS_W'(2) + POS_W'(alt_slot_r[1].skip);
      skip_debt       = earlier(tail_r, alt_head_r);
      // The alternate buffer holds at most two, so it has room as the main one
      want_main       = alt_fetchable;
    end else begin
      live_fetch_next = main_fetch_r + 1'b1;
      live_head_next  = head_r + 1'b1;
      second_target   = head_r + POS_W'(2) + POS_W'(main_slot_r[1].skip);
      skip_debt       = earlier(tail_r, head_r);
      want_main       = main_room && main_fetchable;
    end
  end

  always_comb begin
    live_slot[0]  = use_alt ? alt_slot_r[0] : main_slot_r[0];
    live_slot[1]  = use_alt ? alt_slot_r[1] : main_slot_r[1];
    live_slot[2]  = main_slot_r[2];
    live          = use_alt ? front[ALT] : front[MAIN];
    live_count    = use_alt ? alt_count_r : main_count_r;
    live_fetch    = use_alt ? alt_fetch_r : main_fetch_r;
    live_head     = use_alt ? alt_head_r : head_r;
    live_target   = use_alt ? alt_target_r : main_target_r;
    live_inflight = use_alt ? alt_inflight_r : main_inflight_r;
  end

  // Compute flags for the next cycle, for both buffers ahead of the outcome
  assign read_slot = decode(forward_r ? i_push_instr : ram_rdata);

  always_comb begin
    read_reach = reach(read_slot.word, i_word_next, i_word_next_negative, i_word_next_high_plus,
                       i_word_advancing);
    main_first_reach = reach(
      main_slot_r[0].word,
      i_word_next,
      i_word_next_negative,
      i_word_next_high_plus,
      i_word_advancing
    );
    main_second_reach = reach(
      main_slot_r[1].word,
      i_word_next,
      i_word_next_negative,
      i_word_next_high_plus,
      i_word_advancing
    );
    alt_first_reach = reach(alt_slot_r[0].word, i_word_next, i_word_next_negative,
                            i_word_next_high_plus, i_word_advancing);
    alt_second_reach = reach(alt_slot_r[1].word, i_word_next, i_word_next_negative,
                             i_word_next_high_plus, i_word_advancing);
    first_reach = use_alt ? alt_first_reach : main_first_reach;
    second_reach = use_alt ? alt_second_reach : main_second_reach;
  end

  assign read_target = live_head + 1'b1 + POS_W'(read_slot.skip);
  assign read_target_next = live_head + POS_W'(2) + POS_W'(read_slot.skip);

  // Decide issue
  // A clear discards the head before it can issue.
  assign flush = i_stop || i_clear;
  assign issue = live.ready && !blocked && !i_clear && i_issue_enable;
  assign accept = issue && live.legal && !live.duplicate;
  assign bypass = accept && live.reach.at_lead && i_dispatch_enable;
  assign insert = accept && !bypass;
  assign wait_start = accept && live.wait_kind;

  // Advance positions
  assign level = tail_r - head_r;
  assign o_full = level == FULL_LEVEL;
  assign o_level = level[POS_W-1] ? '0 : level[QUEUE_LEVEL_W-1:0];
  assign push = i_push_valid && !o_full;
  assign tail_nxt = tail_r + POS_W'(push);

  // Discard unissued instructions, but a clear keeps skip debt
  always_comb begin
    if (i_stop || (i_clear && !skip_debt)) head_nxt = tail_r;
    else if (issue) head_nxt = live_head_next;
    else head_nxt = live_head;
  end

  // Track the wait. A flag keeps skip != 0, so the outcome selects without a compare.
  always_comb begin
    waiting_nxt  = waiting_r;
    skip_nxt     = skip_r;
    skipping_nxt = skipping_r;
    if (i_stop) begin
      waiting_nxt  = 1'b0;
      skip_nxt     = '0;
      skipping_nxt = 1'b0;
    end else if (wait_start) begin
      waiting_nxt  = 1'b1;
      skip_nxt     = live_slot[0].skip;
      skipping_nxt = live_slot[0].skip != '0;
    end else if (resume) begin
      waiting_nxt = 1'b0;
    end
  end

  // Place the skip continuation from the registered target. A waiting queue has no
  // skip debt, so a clear always moves its head to the tail.
  always_comb begin
    if (wait_start) alt_head_nxt = live_target;
    else if (i_clear) alt_head_nxt = tail_r + POS_W'(skip_r);
    else alt_head_nxt = alt_head_r;
  end

  // Prefetch, sharing one read when both streams want the same position
  // While the alternate stream fetches, the queue is blocked and the main buffer is live.
  always_comb begin
    want_alt = DRIVE && blocked && skipping_r && alt_room && alt_fetchable;
    read = (want_main || want_alt) && !flush;
    read_position = (DRIVE && !want_main) ? alt_fetch_r : live_fetch;
    main_inflight_nxt = read && want_main;
    alt_inflight_nxt = read && want_alt && (!want_main || (alt_fetch_r == main_fetch_r));
    if (flush) main_fetch_nxt = head_nxt;
    else if (main_inflight_nxt) main_fetch_nxt = live_fetch_next;
    else main_fetch_nxt = live_fetch;
    if (flush || wait_start) alt_fetch_nxt = alt_head_nxt;
    else if (alt_inflight_nxt) alt_fetch_nxt = alt_fetch_r + 1'b1;
    else alt_fetch_nxt = alt_fetch_r;
  end

  assign read_written = earlier(read_position, tail_r) && !earlier(read_position, head_r);

  // Take an instruction pushed in the previous cycle from the push register, because the
  // RAM writes it only at the end of this cycle
  always_comb begin
    logic main_forward;
    logic alt_forward;
    main_forward = write_r && (main_fetch_r[ADDR_W-1:0] == write_addr_r);
    alt_forward  = write_r && (alt_fetch_r[ADDR_W-1:0] == write_addr_r);
    if ((DRIVE && !want_main) || use_alt) forward = read && alt_forward;
    else forward = read && main_forward;
  end

  // Shift the issuing buffer into the main one
  always_comb begin
    logic               fill;
    logic [COUNT_W-1:0] count;
    main_slot_nxt = live_slot;
    count         = live_count;
    fill          = live_inflight;
    if (issue) begin
      main_slot_nxt[0] = live_slot[1];
      main_slot_nxt[1] = live_slot[2];
      count            = live_count - 1'b1;
    end
    if (fill) begin
      main_slot_nxt[count] = read_slot;
      count                = count + 1'b1;
    end
    main_count_nxt = flush ? '0 : count;

    // Carry the flags and the skip target (head + 1 + skip) of the first instruction
    if (issue) begin
      main_reach_nxt  = (live_count >= COUNT_W'(2)) ? second_reach : read_reach;
      main_target_nxt = (live_count >= COUNT_W'(2)) ? second_target : read_target_next;
    end else begin
      main_reach_nxt  = (live_count != '0) ? first_reach : read_reach;
      main_target_nxt = (live_count != '0) ? live_target : read_target;
    end
  end

  // Fill the alternate buffer while blocked
  always_comb begin
    keep_alt     = DRIVE && blocked && !flush;
    alt_slot_nxt = alt_slot_r;
    // A read lands in the alternate buffer only while it holds at most one instruction
    if (DRIVE && alt_inflight_r) alt_slot_nxt[alt_count_r[0]] = read_slot;
    alt_count_nxt = keep_alt ? alt_count_r + COUNT_W'(alt_inflight_r) : '0;
    alt_reach_nxt = (alt_count_r != '0) ? alt_first_reach : read_reach;
    if (alt_inflight_r && (alt_count_r == '0)) begin
      alt_target_nxt = alt_head_r + 1'b1 + POS_W'(read_slot.skip);
    end else begin
      alt_target_nxt = alt_target_r;
    end
  end

  // Register the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r          <= '0;
      head_r          <= '0;
      main_reach_r    <= '0;
      main_count_r    <= '0;
      main_fetch_r    <= '0;
      main_inflight_r <= 1'b0;
      main_target_r   <= '0;
      alt_reach_r     <= '0;
      alt_count_r     <= '0;
      alt_head_r      <= '0;
      alt_fetch_r     <= '0;
      alt_inflight_r  <= 1'b0;
      alt_target_r    <= '0;
      waiting_r       <= 1'b0;
      skip_r          <= '0;
      skipping_r      <= 1'b0;
      write_r         <= 1'b0;
      forward_r       <= 1'b0;
      late_r          <= 1'b0;
      illegal_r       <= 1'b0;
    end else begin
      tail_r          <= tail_nxt;
      head_r          <= head_nxt;
      main_reach_r    <= main_reach_nxt;
      main_count_r    <= main_count_nxt;
      main_fetch_r    <= main_fetch_nxt;
      main_inflight_r <= main_inflight_nxt;
      main_target_r   <= main_target_nxt;
      alt_reach_r     <= alt_reach_nxt;
      alt_count_r     <= alt_count_nxt;
      alt_head_r      <= alt_head_nxt;
      alt_fetch_r     <= alt_fetch_nxt;
      alt_inflight_r  <= alt_inflight_nxt;
      alt_target_r    <= alt_target_nxt;
      waiting_r       <= waiting_nxt;
      skip_r          <= skip_nxt;
      skipping_r      <= skipping_nxt;
      write_r         <= push;
      forward_r       <= forward;
      late_r          <= issue && live.legal && live.reach.late;
      illegal_r       <= issue && (!live.legal || live.duplicate);
    end
  end

  // Register the buffered data, which the counts qualify
  always_ff @(posedge i_clk) begin
    main_slot_r  <= main_slot_nxt;
    alt_slot_r   <= alt_slot_nxt;
    write_addr_r <= tail_r[ADDR_W-1:0];
  end

  etq_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(etq_instr_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (write_r),
      .i_waddr(write_addr_r),
      .i_wdata(i_push_instr),
      .i_re   (read && !forward),
      .i_raddr(read_position[ADDR_W-1:0]),
      .o_rdata(ram_rdata)
  );

  // Place the issued instruction in the pending list, or send it on at once
  always_comb begin
    issued.kind      = live_slot[0].kind;
    issued.tag       = live.tag;
    issued.offset    = live_slot[0].offset;
    issued.tone_mask = live_slot[0].tone_mask;
    issued.arg       = live_slot[0].arg;
  end

  etq_seq_dispatch #(
      .DRIVE(DRIVE)
  ) u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dispatch_enable(i_dispatch_enable),
      .i_stop           (i_stop),
      .i_word_lead      (i_word_lead),
      .i_front          (front_key),
      .o_duplicate      (duplicate),
      .o_full           (pending_full),
      .i_insert         (insert),
      .i_bypass         (bypass),
      .i_entry          (issued),
      .o_play_cmd       (o_play_cmd),
      .o_window_cmd     (o_window_cmd),
      .o_freq_cmd       (o_freq_cmd),
      .o_phase_cmd      (o_phase_cmd),
      .o_wait_cmd       (o_wait_cmd)
  );

  assign o_late    = late_r;
  assign o_illegal = illegal_r;

  // Check the queue and buffer bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !level[POS_W-1] || ((head_r - tail_r) < POS_W'(1 << SKIP_W)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level[POS_W-1] || (level <= FULL_LEVEL));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push_valid && o_full));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(main_count_r) + SUM_W'(main_inflight_r)) <= SUM_W'(SLOTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(alt_count_r) + SUM_W'(alt_inflight_r)) <= SUM_W'(ALT_SLOTS));

  // Each buffer's fetch position leads its head by the instructions it holds and awaits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (main_fetch_r - head_r) == (POS_W'(main_count_r) + POS_W'(main_inflight_r)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !waiting_r || ((alt_fetch_r - alt_head_r) == (POS_W'(alt_count_r) + POS_W'(alt_inflight_r))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read || read_written);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (main_count_r == '0) || (main_target_r == head_r + 1'b1 + POS_W'(main_slot_r[0].skip)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (alt_count_r == '0) || (alt_target_r == alt_head_r + 1'b1 + POS_W'(alt_slot_r[0].skip)));

  // The RAM never reads the position it writes, and a forwarded read is the pushed one
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(write_r && read && !forward && (read_position[ADDR_W-1:0] == write_addr_r)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !forward || (read_position == tail_r - 1'b1));

  // Check the wait and the outcome
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_outcome.valid || waiting_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) DRIVE || !waiting_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !waiting_r || (alt_head_r == head_r + POS_W'(skip_r)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skipping_r == (skip_r != '0));

endmodule
