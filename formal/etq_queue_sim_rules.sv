// Queue reference for simulation

module etq_queue_sim_rules
  import etq_pkg::*;
#(
    parameter int N_TONES = 16,
    parameter int N_DRIVE = 16
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic            [   WORD_COUNT_W-1:0] i_word,
    input logic                                  i_running,
    input logic                                  i_stop,
    input logic                                  i_push_valid,
    input logic            [    QUEUE_IDX_W-1:0] i_push_queue,
    input etq_instr_t                            i_push_instr,
    input logic            [N_TONES+N_DRIVE-1:0] i_clear,
    input etq_window_cmd_t [        N_TONES-1:0] i_window_cmd,
    input etq_cmd_t        [        N_TONES-1:0] i_tone_freq_cmd,
    input etq_cmd_t        [        N_TONES-1:0] i_tone_phase_cmd,
    input etq_cmd_t        [        N_DRIVE-1:0] i_play_cmd,
    input etq_cmd_t        [        N_DRIVE-1:0] i_drive_freq_cmd,
    input etq_cmd_t        [        N_DRIVE-1:0] i_drive_phase_cmd,
    input etq_wait_cmd_t   [        N_DRIVE-1:0] i_wait_cmd,
    input etq_outcome_t    [        N_DRIVE-1:0] i_outcome,
    input logic            [N_TONES+N_DRIVE-1:0] i_late,
    input logic            [N_TONES+N_DRIVE-1:0] i_illegal
);

  localparam int N_QUEUES = N_TONES + N_DRIVE;

  // Cycles within which the oldest instruction issues, with margin over the four of a push
  localparam int ISSUE_SLACK = 8;

  // Deliveries kept for the duplicate rule, in words
  localparam int KEEP_WORDS = 64;

  // Command kinds, as on the buses
  localparam int KIND_PLAY = 0;
  localparam int KIND_WINDOW = 1;
  localparam int KIND_FREQ = 2;
  localparam int KIND_PHASE = 3;
  localparam int KIND_WAIT = 4;
  localparam int KIND_NONE = 5;

  // Faults, one bit each
  localparam int FAULT_UNMATCHED = 0;
  localparam int FAULT_PASSED = 1;
  localparam int FAULT_AFTER_WAIT = 2;
  localparam int FAULT_LOST = 3;
  localparam int FAULT_OUTCOME = 4;
  localparam int FAULT_LATE = 5;
  localparam int FAULT_ILLEGAL = 6;
  localparam int FAULT_LEAD = 7;
  localparam int FAULTS = 8;

  typedef struct {
    int         number;
    etq_instr_t instr;
    longint     pushed;
    logic       optional;
  } entry_t;

  typedef struct {
    int     kind;
    longint target;
    int     offset;
    int     number;
    logic   late;
  } delivery_t;

  typedef struct {
    int               kind;
    int               offset;
    logic [TAG_W-1:0] tag;
    logic [ARG_W-1:0] arg;
    etq_wait_cmd_t    wait_cmd;
  } item_t;

  // Each helper reads only the fields of its own question
  /* verilator lint_off UNUSEDSIGNAL */

  // Word of an instruction, and W as a signed number so that the pre-roll words are negative
  function automatic longint instr_word(input etq_instr_t instr);
    return longint'({3'b000, instr.sample[SAMPLE_COUNT_W-1:OFFSET_W]});
  endfunction

  function automatic longint signed_word(input logic [WORD_COUNT_W-1:0] word);
    return longint'($signed(word));
  endfunction

  function automatic int instr_kind(input etq_instr_t instr, input logic drive);
    case (instr.opcode)
      OP_PLAY:        return drive ? KIND_PLAY : KIND_NONE;
      OP_WINDOW:      return drive ? KIND_NONE : KIND_WINDOW;
      OP_SET_FREQ:    return KIND_FREQ;
      OP_SET_PHASE:   return KIND_PHASE;
      OP_WAIT_BRANCH: return drive ? KIND_WAIT : KIND_NONE;
      default:        return KIND_NONE;
    endcase
  endfunction

  // Fields of a delivered command against a pushed instruction
  function automatic logic fields_match(input item_t item, input etq_instr_t instr);
    etq_wait_arg_t wait_arg;

    wait_arg = instr.arg;
    if (item.offset != int'(instr.sample[OFFSET_W-1:0])) return 1'b0;
    case (item.kind)
      KIND_WINDOW: return item.arg[WINDOW_LEN_W-1:0] == instr.arg[WINDOW_LEN_W-1:0];
      KIND_WAIT:
      return item.wait_cmd.tone_mask == instr.tone_mask && item.wait_cmd.first == wait_arg.first &&
          item.wait_cmd.last == wait_arg.last && item.wait_cmd.timeout == wait_arg.timeout;
      default: return item.arg == instr.arg;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Check each queue against its own reference
  for (genvar q = 0; q < N_QUEUES; q++) begin : g_queue
    localparam logic DRIVE = q >= N_TONES;
    localparam int CHANNEL = DRIVE ? q - N_TONES : 0;
    localparam int TONE = DRIVE ? 0 : q;

    etq_cmd_t        play_cmd;
    etq_cmd_t        freq_cmd;
    etq_cmd_t        phase_cmd;
    etq_window_cmd_t window_cmd;
    etq_wait_cmd_t   wait_cmd;
    // A timeout is an outcome that is not taken, so its flag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    etq_outcome_t    outcome;
    /* verilator lint_on UNUSEDSIGNAL */

    // Take the buses of this queue
    if (DRIVE) begin : g_drive
      assign play_cmd   = i_play_cmd[CHANNEL];
      assign freq_cmd   = i_drive_freq_cmd[CHANNEL];
      assign phase_cmd  = i_drive_phase_cmd[CHANNEL];
      assign window_cmd = '0;
      assign wait_cmd   = i_wait_cmd[CHANNEL];
      assign outcome    = i_outcome[CHANNEL];
    end else begin : g_tone
      assign play_cmd   = '0;
      assign freq_cmd   = i_tone_freq_cmd[TONE];
      assign phase_cmd  = i_tone_phase_cmd[TONE];
      assign window_cmd = i_window_cmd[TONE];
      assign wait_cmd   = '0;
      assign outcome    = '0;
    end

    entry_t                 fifo         [$];
    delivery_t              delivered    [$];
    int                     pushed;
    int                     skip_debt;
    logic                   waiting;
    int                     wait_number;
    int                     wait_skip;
    int                     drops;
    int                     illegal_seen;
    logic                   loose;
    logic                   unsure;
    longint                 cycle;
    longint                 resume_cycle;
    int                     head_number;
    longint                 head_since;
    longint                 clear_cycle;
    longint                 skip_cycle;
    logic      [FAULTS-1:0] fault_r;

    // Earliest word on which an instruction can take effect. It issues after every older
    // push that was delivered, so its W + LEAD lies past a late one's word and at most
    // AHEAD words before an on-time one's.
    function automatic longint earliest_word(input entry_t entry);
      longint word;

      word = instr_word(entry.instr);
      foreach (delivered[k]) begin
        if (delivered[k].number < entry.number) begin
          if (delivered[k].late && delivered[k].target + 1 > word) word = delivered[k].target + 1;
          if (!delivered[k].late && delivered[k].target - longint'(AHEAD) > word)
            word = delivered[k].target - longint'(AHEAD);
        end
      end
      return word;
    endfunction

    // Dropped as a second command of its kind: an older instruction of the kind was
    // delivered for a word on which this one can have taken effect, up to the current one
    function automatic logic duplicate(input entry_t entry, input longint target);
      int     kind;
      longint word;

      kind = instr_kind(entry.instr, DRIVE);
      word = earliest_word(entry);
      foreach (delivered[k]) begin
        if (delivered[k].kind == kind && delivered[k].number < entry.number &&
            delivered[k].target >= word &&
            delivered[k].target <= target &&
            (kind != KIND_WINDOW || delivered[k].offset == int'(entry.instr.sample[OFFSET_W-1:0])))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // The reference steps its state in order through the cycle, so it uses blocking
    // assignments and reports its faults through a register
    /* verilator lint_off BLKSEQ */
    always @(posedge i_clk) begin
      logic   [FAULTS-1:0] fault;
      item_t               items      [$];
      int                  claimed    [$];
      logic                claimed_set[int];
      longint              target;
      int                  late_count;

      fault  = '0;
      target = signed_word(i_word) + longint'(CMD_LEAD);

      if (!i_rst_n) begin
        fifo.delete();
        delivered.delete();
        pushed       = 0;
        skip_debt    = 0;
        waiting      = 1'b0;
        wait_number  = -1;
        wait_skip    = 0;
        drops        = 0;
        illegal_seen = 0;
        loose        = 1'b0;
        unsure       = 1'b0;
        resume_cycle = cycle;
        head_number  = -1;
        head_since   = cycle;
        clear_cycle  = cycle - 2;
        skip_cycle   = cycle - 2;
      end else begin
        // Gather the deliveries of this cycle
        items.delete();
        if (play_cmd.valid)
          items.push_back('{KIND_PLAY, int'(play_cmd.offset), play_cmd.word, play_cmd.arg, '0});
        if (freq_cmd.valid)
          items.push_back('{KIND_FREQ, int'(freq_cmd.offset), freq_cmd.word, freq_cmd.arg, '0});
        if (phase_cmd.valid)
          items.push_back('{KIND_PHASE, int'(phase_cmd.offset), phase_cmd.word, phase_cmd.arg, '0});
        if (wait_cmd.valid)
          items.push_back('{KIND_WAIT, int'(wait_cmd.offset), wait_cmd.word, '0, wait_cmd});
        for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
          if (window_cmd.start[o]) begin
            items.push_back('{KIND_WINDOW, o, window_cmd.word, ARG_W'(window_cmd.len_m1[o]), '0});
          end
        end

        // Match each delivery with the oldest pushed instruction that it can be
        late_count = 0;
        claimed.delete();
        claimed_set.delete();
        foreach (items[n]) begin
          int found;
          int on_time;
          int late;
          int late_any;

          if (!i_running || i_stop || items[n].tag != target[TAG_W-1:0]) fault[FAULT_LEAD] = 1'b1;
          // Prefer the instruction on its own word. An older late one is taken only with
          // LATE, and one that looks dropped as a second command of its kind only when no
          // other late one fits.
          on_time  = -1;
          late     = -1;
          late_any = -1;
          foreach (fifo[i]) begin
            longint word;

            word = instr_word(fifo[i].instr);
            if (!claimed_set.exists(
                    i
                ) && !(waiting && fifo[i].number > wait_number) && instr_kind(
                    fifo[i].instr, DRIVE
                ) == items[n].kind && fields_match(
                    items[n], fifo[i].instr
                )) begin
              if (on_time < 0 && word == target) on_time = i;
              if (late < 0 && word < target && !duplicate(fifo[i], target)) late = i;
              if (late_any < 0 && word < target) late_any = i;
            end
          end
          if (late < 0) late = late_any;
          found = on_time;
          if (late >= 0 && (on_time < 0 || (i_late[q] && late < on_time))) found = late;
          if (found < 0) begin
            if (!loose) begin
              fault[FAULT_UNMATCHED] = 1'b1;
              $display(
                  "%m: cycle %0d: delivery of kind %0d for word %0d offset %0d matches no pushed instruction",
                  cycle, items[n].kind, target, items[n].offset);
            end
          end else begin
            claimed.push_back(found);
            claimed_set[found] = 1'b1;
            if (instr_word(fifo[found].instr) < target) late_count++;
            if (items[n].kind == KIND_WAIT) begin
              waiting     = 1'b1;
              wait_number = fifo[found].number;
              wait_skip   = int'(fifo[found].instr.skip);
            end
            delivered.push_back('{items[n].kind, target, items[n].offset, fifo[found].number,
                                instr_word(fifo[found].instr) < target});
          end
        end

        // Instructions passed over must still be ahead, or be dropped. Nothing issues
        // after a WAIT_BRANCH until its outcome.
        if (claimed.size() > 0) begin
          int     last;
          entry_t kept [$];

          kept.delete();
          last = 0;
          foreach (claimed[k]) if (claimed[k] > last) last = claimed[k];
          foreach (fifo[i]) begin
            int     kind;
            longint word;

            kind = instr_kind(fifo[i].instr, DRIVE);
            word = instr_word(fifo[i].instr);
            if (claimed_set.exists(i)) begin
              // delivered
            end else if (i > last) begin
              kept.push_back(fifo[i]);
            end else if (kind == KIND_NONE) begin
              if (!fifo[i].optional) drops++;
            end else if (word <= target && duplicate(fifo[i], target)) begin
              if (!fifo[i].optional) drops++;
            end else if (word > target && kind != KIND_WAIT) begin
              kept.push_back(fifo[i]);
            end else if (!fifo[i].optional && !loose) begin
              fault[kind==KIND_WAIT?FAULT_AFTER_WAIT : FAULT_PASSED] = 1'b1;
              $display("%m: cycle %0d: push %0d (word %0d) passed over by a delivery for word %0d",
                       cycle, fifo[i].number, word, target);
            end
          end
          fifo = kept;
        end

        // A late delivery comes with LATE, and LATE without one with ILLEGAL
        if (!i_stop && (late_count > 1 || (late_count == 1 && !i_late[q]) ||
            (late_count == 0 && i_late[q] && !i_illegal[q]))) begin
          if (!loose) begin
            fault[FAULT_LATE] = 1'b1;
            $display("%m: cycle %0d: %0d late deliveries with LATE %0b", cycle, late_count,
                     i_late[q]);
          end
        end
        if (i_illegal[q]) illegal_seen++;

        // Answer the outcome, and discard the skip of a taken one
        if (outcome.valid) begin
          if (!waiting) begin
            fault[FAULT_OUTCOME] = 1'b1;
            $display("%m: cycle %0d: outcome without a delivered wait", cycle);
          end else if (outcome.taken) begin
            entry_t kept[$];

            kept.delete();
            // Note the skip for a clear next to it
            if (wait_skip > 0) begin
              skip_cycle = cycle;
              if (clear_cycle + 1 >= cycle) loose = 1'b1;
            end
            foreach (fifo[i]) begin
              if (wait_skip > 0 && fifo[i].number > wait_number) wait_skip--;
              else kept.push_back(fifo[i]);
            end
            fifo      = kept;
            skip_debt = wait_skip;
          end
          waiting      = 1'b0;
          resume_cycle = cycle;
        end

        // The oldest instruction is delivered by its own word, or in the cycle after its
        // issue when late. It issues within a few cycles of becoming the oldest, of its
        // push and of an outcome.
        if (fifo.size() > 0 && fifo[0].number != head_number) begin
          head_number = fifo[0].number;
          head_since  = cycle;
        end
        if (fifo.size() > 0 && i_running && !(waiting && fifo[0].number > wait_number) &&
            instr_word(
                fifo[0].instr
            ) < target && head_since + longint'(ISSUE_SLACK) < cycle && fifo[0].pushed +
                longint'(ISSUE_SLACK) < cycle && resume_cycle + longint'(ISSUE_SLACK) < cycle) begin
          if (fifo[0].optional) begin
            void'(fifo.pop_front());
          end else if (instr_kind(
                  fifo[0].instr, DRIVE
              ) == KIND_NONE || duplicate(
                  fifo[0], target
              )) begin
            void'(fifo.pop_front());
            drops++;
          end else begin
            if (!loose) begin
              fault[FAULT_LOST] = 1'b1;
              $display("%m: cycle %0d: push %0d for word %0d never delivered", cycle,
                       fifo[0].number, instr_word(fifo[0].instr));
            end
            void'(fifo.pop_front());
          end
        end

        // Apply a clear. Nothing issues behind a WAIT_BRANCH until its outcome, so a
        // clear discards every instruction behind the wait, or behind the first one
        // still listed. The ones ahead of a delivered wait have issued and stay. The
        // others may have issued, so they are kept as optional.
        if (i_clear[q]) begin
          entry_t kept        [$];
          logic   blocked;
          logic   listed_wait;

          kept.delete();
          blocked     = 1'b0;
          listed_wait = 1'b0;
          foreach (fifo[i]) begin
            if (waiting && fifo[i].number > wait_number) blocked = 1'b1;
            if (!blocked) begin
              if (fifo[i].number > wait_number) fifo[i].optional = 1'b1;
              kept.push_back(fifo[i]);
            end
            if (instr_kind(fifo[i].instr, DRIVE) == KIND_WAIT) begin
              if (!blocked) listed_wait = 1'b1;
              blocked = 1'b1;
            end
          end
          fifo = kept;
          // A push in the cycle of the clear, and a skip of an outcome within a cycle of
          // it, can be ordered either way against it, and the skip then falls elsewhere
          if ((i_push_valid && int'(i_push_queue) == q && (waiting || skip_debt > 0 || listed_wait)) ||
              skip_cycle + 1 >= cycle)
            loose = 1'b1;
          clear_cycle = cycle;
          unsure      = 1'b1;
        end

        // A STOP flushes the queue and its skip, and its errors stand
        if (i_stop) begin
          fifo.delete();
          delivered.delete();
          waiting     = 1'b0;
          wait_number = -1;
          skip_debt   = 0;
          loose       = 1'b0;
          unsure      = 1'b0;
          drops       = illegal_seen;
        end

        // Take the push, or discard it against the skip still owed
        if (i_push_valid && int'(i_push_queue) == q) begin
          if (skip_debt > 0) skip_debt--;
          else fifo.push_back('{pushed, i_push_instr, cycle, i_clear[q]});
          pushed++;
        end

        // Every dropped instruction raised ILLEGAL, and a settled queue raised no other
        if (fifo.size() == 0 && !waiting && skip_debt == 0) begin
          if (unsure || loose) begin
            drops  = illegal_seen;
            unsure = 1'b0;
            loose  = 1'b0;
          end
        end
        if (!unsure && !loose && (drops > illegal_seen ||
            (fifo.size() == 0 && drops != illegal_seen))) begin
          fault[FAULT_ILLEGAL] = 1'b1;
          $display("%m: cycle %0d: %0d drops against %0d ILLEGAL pulses", cycle, drops,
                   illegal_seen);
          drops = illegal_seen;
        end

        // Forget deliveries far behind
        while (delivered.size() > 0 && delivered[0].target + longint'(KEEP_WORDS) < target) begin
          void'(delivered.pop_front());
        end
      end

      cycle = cycle + 1;
      fault_r <= fault;
    end
    /* verilator lint_on BLKSEQ */

    // Each delivery is a pushed instruction in push order, on its own word or late, and
    // every instruction that can issue is delivered or dropped
    a_queue_matched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_UNMATCHED]);
    a_queue_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_PASSED]);
    a_queue_wait_blocks :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_AFTER_WAIT]);
    a_queue_delivered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_LOST]);
    a_queue_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_OUTCOME]);
    a_queue_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_LATE]);
    a_queue_illegal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_ILLEGAL]);
    a_queue_lead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !fault_r[FAULT_LEAD]);
  end

endmodule
