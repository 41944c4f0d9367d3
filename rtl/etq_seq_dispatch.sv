// Pending commands of one queue

module etq_seq_dispatch
  import etq_pkg::*;
  import etq_seq_pkg::*;
#(
    parameter bit DRIVE = 1'b0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_dispatch_enable,
    input  logic                          i_stop,
    input  logic            [  TAG_W-1:0] i_word_lead,
    // Second commands among the first instructions of both buffers
    input  etq_seq_key_t                  i_front          [BUFFERS],
    output logic            [BUFFERS-1:0] o_duplicate,
    output logic                          o_full,
    // Issued instruction, placed in the list or sent on at once
    input  logic                          i_insert,
    input  logic                          i_bypass,
    input  etq_seq_entry_t                i_entry,
    // Commands
    output etq_cmd_t                      o_play_cmd,
    output etq_window_cmd_t               o_window_cmd,
    output etq_cmd_t                      o_freq_cmd,
    output etq_cmd_t                      o_phase_cmd,
    output etq_wait_cmd_t                 o_wait_cmd
);

  if ((1 << TAG_BITS) < PENDING_DEPTH) begin : g_tag_check
    $error("TAG_BITS cannot tell apart the words of the pending list");
  end

  logic            [   PENDING_DEPTH-1:0]                   pending_valid_r;
  logic            [   PENDING_DEPTH-1:0]                   pending_valid_nxt;
  etq_seq_entry_t                                           pending_r         [PENDING_DEPTH];
  logic            [   PENDING_DEPTH-1:0]                   hit;
  logic            [   PENDING_DEPTH-1:0]                   free;
  etq_cmd_t                                                 cmd_r             [        KINDS];
  etq_cmd_t                                                 cmd_nxt           [        KINDS];
  etq_window_cmd_t                                          window_nxt;
  logic            [SAMPLES_PER_WORD-1:0]                   window_start_r;
  logic            [           TAG_W-1:0]                   window_word_r;
  logic            [SAMPLES_PER_WORD-1:0][WINDOW_LEN_W-1:0] window_len_r;
  logic            [       MAX_TONES-1:0]                   wait_mask_r;
  logic            [       MAX_TONES-1:0]                   wait_mask_nxt;

  assign o_full = &pending_valid_r;

  // Drop a second command of one kind for one word, or for one sample for windows
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_duplicate[b] = 1'b0;
      for (int i = 0; i < PENDING_DEPTH; i++) begin
        o_duplicate[b] = o_duplicate[b] || (pending_valid_r[i] &&
            (|(pending_r[i].kind & i_front[b].kind)) && (pending_r[i].tag == i_front[b].tag) &&
            (!i_front[b].kind[KIND_WINDOW] || (pending_r[i].offset == i_front[b].offset)));
      end
    end
  end

  // Load commands due next cycle and retire their entries
  always_comb begin
    logic found;
    found = 1'b0;
    free  = '0;
    for (int i = 0; i < PENDING_DEPTH; i++) begin
      hit[i] = pending_valid_r[i] && i_dispatch_enable &&
          (pending_r[i].tag == i_word_lead[TAG_BITS-1:0]);
      if (!pending_valid_r[i] && !found) begin
        free[i] = 1'b1;
        found   = 1'b1;
      end
    end
    for (int i = 0; i < PENDING_DEPTH; i++) begin
      pending_valid_nxt[i] = !i_stop && ((pending_valid_r[i] && !hit[i]) || (i_insert && free[i]));
    end
  end

  always_comb begin
    wait_mask_nxt = '0;
    for (int k = 0; k < KINDS; k++) begin
      cmd_nxt[k] = '0;
      for (int i = 0; i < PENDING_DEPTH; i++) begin
        if (hit[i] && pending_r[i].kind[k] && (k != KIND_WINDOW)) begin
          cmd_nxt[k].valid  = 1'b1;
          cmd_nxt[k].offset = cmd_nxt[k].offset | pending_r[i].offset;
          cmd_nxt[k].arg    = cmd_nxt[k].arg | pending_r[i].arg;
          if (k == KIND_WAIT) wait_mask_nxt = wait_mask_nxt | pending_r[i].tone_mask;
        end
      end
      if (i_bypass && i_entry.kind[k] && (k != KIND_WINDOW)) begin
        cmd_nxt[k].valid  = 1'b1;
        cmd_nxt[k].offset = cmd_nxt[k].offset | i_entry.offset;
        cmd_nxt[k].arg    = cmd_nxt[k].arg | i_entry.arg;
        if (k == KIND_WAIT) wait_mask_nxt = wait_mask_nxt | i_entry.tone_mask;
      end
      if (cmd_nxt[k].valid) cmd_nxt[k].word = i_word_lead[TAG_W-1:0];
      if (i_stop) cmd_nxt[k] = '0;
    end
  end

  // Gather the window starts of one word, one lane per offset
  always_comb begin
    window_nxt = '0;
    if (!DRIVE) begin
      for (int o = 0; o < SAMPLES_PER_WORD; o++) begin
        for (int i = 0; i < PENDING_DEPTH; i++) begin
          if (hit[i] && pending_r[i].kind[KIND_WINDOW] && (int'(pending_r[i].offset) == o)) begin
            window_nxt.start[o]  = 1'b1;
            window_nxt.len_m1[o] = window_nxt.len_m1[o] | pending_r[i].arg[WINDOW_LEN_W-1:0];
          end
        end
        if (i_bypass && i_entry.kind[KIND_WINDOW] && (int'(i_entry.offset) == o)) begin
          window_nxt.start[o]  = 1'b1;
          window_nxt.len_m1[o] = window_nxt.len_m1[o] | i_entry.arg[WINDOW_LEN_W-1:0];
        end
      end
      window_nxt.word = i_word_lead;
      if (i_stop) window_nxt.start = '0;
    end
  end

  // Register the control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= '0;
      for (int k = 0; k < KINDS; k++) cmd_r[k] <= '0;
      window_start_r <= '0;
    end else begin
      pending_valid_r <= pending_valid_nxt;
      for (int k = 0; k < KINDS; k++) cmd_r[k] <= cmd_nxt[k];
      window_start_r <= window_nxt.start;
    end
  end

  // Register the entries and command data, which the valid bits qualify
  always_ff @(posedge i_clk) begin
    wait_mask_r   <= wait_mask_nxt;
    window_word_r <= window_nxt.word;
    window_len_r  <= window_nxt.len_m1;
    for (int i = 0; i < PENDING_DEPTH; i++) begin
      if (i_insert && free[i]) pending_r[i] <= i_entry;
    end
  end

  // Drive the commands, never in the stop cycle
  always_comb begin
    o_play_cmd          = cmd_r[KIND_PLAY];
    o_window_cmd.word   = window_word_r;
    o_window_cmd.len_m1 = window_len_r;
    o_freq_cmd          = cmd_r[KIND_FREQ];
    o_phase_cmd         = cmd_r[KIND_PHASE];
    o_play_cmd.valid    = cmd_r[KIND_PLAY].valid && !i_stop;
    o_window_cmd.start  = i_stop ? '0 : window_start_r;
    o_freq_cmd.valid    = cmd_r[KIND_FREQ].valid && !i_stop;
    o_phase_cmd.valid   = cmd_r[KIND_PHASE].valid && !i_stop;
  end

  // Reserved argument bits are ignored
  // verilator lint_off UNUSEDSIGNAL
  etq_wait_arg_t wait_arg;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    wait_arg             = cmd_r[KIND_WAIT].arg;
    o_wait_cmd.valid     = cmd_r[KIND_WAIT].valid && !i_stop;
    o_wait_cmd.word      = cmd_r[KIND_WAIT].word;
    o_wait_cmd.offset    = cmd_r[KIND_WAIT].offset;
    o_wait_cmd.tone_mask = wait_mask_r;
    o_wait_cmd.first     = wait_arg.first;
    o_wait_cmd.last      = wait_arg.last;
    o_wait_cmd.timeout   = wait_arg.timeout;
  end

  // Check the pending list and the command buses

  // Keep every pending entry between the dispatched word and the last one due, so no tag
  // is dispatched a second time around
  for (genvar i = 0; i < PENDING_DEPTH; i++) begin : g_pending_check
    logic [TAG_BITS-1:0] words_ahead;
    assign words_ahead = pending_r[i].tag - i_word_lead[TAG_BITS-1:0];
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pending_valid_r[i] || (int'(words_ahead) < PENDING_DEPTH));
  end

  // Check one command per bus and word, one window start per sample, none from the stop
  // cycle on
  for (genvar k = 0; k < KINDS; k++) begin : g_bus_check
    if (k != KIND_WINDOW) begin : g_kind
      logic [PENDING_DEPTH:0] source;
      always_comb begin
        for (int i = 0; i < PENDING_DEPTH; i++) source[i] = hit[i] && pending_r[i].kind[k];
        source[PENDING_DEPTH] = i_bypass && i_entry.kind[k];
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(source));
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !cmd_r[k].valid || i_stop || i_dispatch_enable);
    end
  end

  for (genvar o = 0; o < SAMPLES_PER_WORD; o++) begin : g_window_check
    logic [PENDING_DEPTH:0] source;
    always_comb begin
      for (int i = 0; i < PENDING_DEPTH; i++) begin
        source[i] = hit[i] && pending_r[i].kind[KIND_WINDOW] && (int'(pending_r[i].offset) == o);
      end
      source[PENDING_DEPTH] = i_bypass && i_entry.kind[KIND_WINDOW] && (int'(i_entry.offset) == o);
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(source));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (window_start_r == '0) || i_stop || i_dispatch_enable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_play_cmd.valid || (o_window_cmd.start != '0) || o_freq_cmd.valid || o_phase_cmd.valid ||
      o_wait_cmd.valid) || i_dispatch_enable);

endmodule
