// Pulse player, one drive channel

module etq_pulse_player
  import etq_pkg::*;
#(
    localparam int BANKS = ENV_WORDS / ENV_BANK_WORDS
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic         [WORD_COUNT_W-1:0] i_word,
    input  logic                            i_running,
    input  logic                            i_preroll,
    input  logic                            i_stop,
    input  etq_start_t                      i_fb_start,
    input  etq_cmd_t                        i_play_cmd,
    input  etq_cmd_t                        i_freq_cmd,
    input  etq_cmd_t                        i_phase_cmd,
    input  etq_wave_t    [       WAVES-1:0] i_wave_table,
    input  etq_env_req_t                    i_env_req,
    output logic                            o_env_req_ready,
    output logic         [       BANKS-1:0] o_env_bank_free,
    output logic                            o_env_rsp_valid,
    output logic         [  ENV_WORD_W-1:0] o_env_rsp_rdata,
    output logic         [ CONV_WORD_W-1:0] o_dac_tdata,
    output logic                            o_dac_tvalid,
    input  logic                            i_dac_tready,
    output logic                            o_collision,
    output logic                            o_dac_stall
);

  localparam int ROW_W = ENV_ADDR_W - 1;
  localparam int LEN_W = $clog2(ENV_SAMPLES);
  localparam int COUNT_W = LEN_W + 1;
  localparam int PAIR_IDX_W = OFFSET_W + 1;
  localparam int PREROLL_W = $clog2(LEAD);

  // Carrier arithmetic, scaled by the NCO amplitude of 2^15 - 1. Each product is built from
  // the products of its operands' bytes, and the difference is summed in a low and a high part.
  localparam int BYTE_W = SAMPLE_W / 2;
  localparam int PART_W = 2 * BYTE_W + 1;
  localparam int PARTS = 4;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int DIFF_LOW_W = 2 * BYTE_W;
  localparam int DIFF_LOW_SUM_W = DIFF_LOW_W + $clog2(2 * PARTS);
  localparam int DIFF_HIGH_W = DIFF_W - DIFF_LOW_W;
  localparam int ROUND_SHIFT = 15;
  localparam int ROUNDED_W = DIFF_W - ROUND_SHIFT;
  localparam logic signed [DIFF_W-1:0] ROUND_HALF = DIFF_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Cycles from an accepted envelope read to its response
  localparam int ENV_RSP_LATENCY = 3;

  typedef struct packed {
    logic [SAMPLE_W-1:0] q;
    logic [SAMPLE_W-1:0] i;
  } env_sample_t;

  typedef env_sample_t [SAMPLES_PER_WORD-1:0] env_word_t;
  typedef env_sample_t [2*SAMPLES_PER_WORD-1:0] env_pair_t;
  typedef logic [SAMPLES_PER_WORD-1:0] sample_mask_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [PART_W-1:0] part_t;

  // Per-word control from the address stage to the rotator
  typedef struct packed {
    logic                start;
    logic                early;
    logic                pulse_bank;
    logic [OFFSET_W-1:0] pulse_offset;
    logic [OFFSET_W-1:0] start_offset;
    sample_mask_t        start_select;
    sample_mask_t        keep;
  } word_ctl_t;

  logic alive_r;
  logic preroll_next;

  // Mark the cycles out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  assign o_dac_tvalid = alive_r;
  assign o_dac_stall  = i_running & ~i_preroll & ~i_dac_tready;

  // Flag a pre-roll cycle followed by another. The pre-roll reads W = -16 to -1, so its
  // last cycle is the one whose low word bits are all ones.
  assign preroll_next = i_preroll & (i_word[PREROLL_W-1:0] != '1);

  // Start decode and waveform table, cycle T - 12

  logic      [PLAY_DELAY-1:0]                 play_valid_r;
  logic      [PLAY_DELAY-1:0][  OFFSET_W-1:0] play_offset_r;
  logic      [PLAY_DELAY-1:0][WAVE_IDX_W-1:0] play_wave_r;

  logic                                       fb_start;
  logic                                       play_start;
  logic                                       start_live;
  logic      [  OFFSET_W-1:0]                 start_offset;
  logic      [WAVE_IDX_W-1:0]                 start_wave;
  etq_wave_t                                  start_entry;
  logic                                       collision_r;

  logic                                       decoded_valid_r;
  logic      [  OFFSET_W-1:0]                 decoded_offset_r;
  row_t                                       decoded_row_r;
  logic      [     LEN_W-1:0]                 decoded_len_m1_r;

  // Delay PLAY to the feedback start's lead
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) play_valid_r <= '0;
    else play_valid_r <= {play_valid_r[PLAY_DELAY-2:0], i_play_cmd.valid};
  end

  always_ff @(posedge i_clk) begin
    play_offset_r <= {play_offset_r[PLAY_DELAY-2:0], i_play_cmd.offset};
    play_wave_r   <= {play_wave_r[PLAY_DELAY-2:0], i_play_cmd.arg[WAVE_IDX_W-1:0]};
  end

  // Pick the feedback start over a PLAY for the same word. Starts decoded in the stop cycle or
  // later are dropped. Those decoded up to PLAYER_LEAD - 1 cycles before it are also for words
  // after the stop word. They are zeroed at the DAC register, and the counters drop their
  // collisions.
  assign fb_start = i_fb_start.valid;
  assign play_start = play_valid_r[PLAY_DELAY-1];
  assign start_live = i_running & ~i_stop;
  assign start_offset = fb_start ? i_fb_start.offset : play_offset_r[PLAY_DELAY-1];
  assign start_wave = fb_start ? i_fb_start.wave : play_wave_r[PLAY_DELAY-1];
  assign start_entry = i_wave_table[start_wave];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoded_valid_r <= 1'b0;
      collision_r     <= 1'b0;
    end else begin
      decoded_valid_r <= (fb_start | play_start) & start_live;
      collision_r     <= fb_start & play_start & start_live;
    end
  end

  always_ff @(posedge i_clk) begin
    decoded_offset_r <= start_offset;
    decoded_row_r    <= start_entry.start;
    decoded_len_m1_r <= start_entry.len_m1;
  end

  assign o_collision = collision_r;

  // Early word-0 read slot, cycle T - 11

  logic                    early_read;

  logic                    starting_valid_r;
  logic                    starting_early_r;
  logic   [  OFFSET_W-1:0] starting_offset_r;
  row_t                    starting_row_r;
  logic   [     LEN_W-1:0] starting_len_m1_r;

  // Running pulse for the word in the address stage. pulse_end_r counts the samples from
  // sample 0 of that word to the end of the pulse, and pulse_left_r the samples from the
  // pulse's RAM word for that word onwards. pulse_read_r is set while pulse_left_r is above 0,
  // and pulse_more_r while it is above 8.
  logic                    pulse_valid_r;
  logic   [ENV_ADDR_W-1:0] pulse_addr_r;
  logic   [  OFFSET_W-1:0] pulse_offset_r;
  count_t                  pulse_end_r;
  count_t                  pulse_left_r;
  logic                    pulse_read_r;
  logic                    pulse_more_r;

  // Read word 0 now when the running pulse takes bank 0 in the normal slot.
  // The running pulse then reads bank 1 in this slot, because its words
  // alternate banks and it did not start in the previous word.
  assign early_read = decoded_valid_r & ~starting_valid_r & pulse_more_r & pulse_addr_r[0]
                    & (decoded_offset_r > pulse_offset_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starting_valid_r <= 1'b0;
      starting_early_r <= 1'b0;
    end else begin
      starting_valid_r <= decoded_valid_r & ~i_stop;
      starting_early_r <= early_read;
    end
  end

  always_ff @(posedge i_clk) begin
    starting_offset_r <= decoded_offset_r;
    starting_row_r    <= decoded_row_r;
    starting_len_m1_r <= decoded_len_m1_r;
  end

  // Address stage, cycle T - 10

  logic                          pulse_fetch;
  logic                          start_fetch;
  logic         [     BANKS-1:0] play_busy;
  row_t         [     BANKS-1:0] play_row;
  sample_mask_t                  start_select;
  sample_mask_t                  start_keep;
  sample_mask_t                  pulse_keep;
  word_ctl_t                     word_ctl;

  logic                          pulse_valid_nxt;
  logic         [ENV_ADDR_W-1:0] pulse_addr_nxt;
  logic         [  OFFSET_W-1:0] pulse_offset_nxt;
  count_t                        pulse_end_nxt;
  count_t                        pulse_left_nxt;
  logic                          pulse_read_nxt;
  logic                          pulse_more_nxt;
  count_t                        start_end;

  // Skip the running pulse's word when the new start covers all of its use
  assign pulse_fetch  = pulse_read_r & (~starting_valid_r | (starting_offset_r > pulse_offset_r));
  assign start_fetch  = starting_valid_r & ~starting_early_r;

  assign play_busy[0] = early_read | start_fetch | (pulse_fetch & ~pulse_addr_r[0]);
  assign play_busy[1] = pulse_fetch & pulse_addr_r[0];

  always_comb begin
    play_row[0] = pulse_addr_r[ENV_ADDR_W-1:1];
    if (early_read) play_row[0] = decoded_row_r;
    else if (start_fetch) play_row[0] = starting_row_r;
    play_row[1] = pulse_addr_r[ENV_ADDR_W-1:1];
  end

  // Mask the samples of the running and the new pulse
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      start_select[k] = starting_valid_r & (OFFSET_W'(k) >= starting_offset_r);
      start_keep[k] = start_select[k]
                    & (LEN_W'(OFFSET_W'(k) - starting_offset_r) <= starting_len_m1_r);
      pulse_keep[k] = pulse_valid_r & ~start_select[k]
                    & ((pulse_end_r >= count_t'(SAMPLES_PER_WORD)) | (count_t'(k) < pulse_end_r));
    end
  end

  always_comb begin
    word_ctl.start        = starting_valid_r;
    word_ctl.early        = starting_early_r;
    word_ctl.pulse_bank   = pulse_addr_r[0];
    word_ctl.pulse_offset = pulse_offset_r;
    word_ctl.start_offset = starting_offset_r;
    word_ctl.start_select = start_select;
    word_ctl.keep         = start_keep | pulse_keep;
  end

  // Step the running pulse, or hand over to the new one
  assign start_end = count_t'(starting_len_m1_r) + count_t'(starting_offset_r) + count_t'(1);

  always_comb begin
    pulse_valid_nxt  = pulse_valid_r & (pulse_end_r > count_t'(SAMPLES_PER_WORD));
    pulse_addr_nxt   = pulse_addr_r + ENV_ADDR_W'(1);
    pulse_offset_nxt = pulse_offset_r;
    pulse_end_nxt    = pulse_end_r - count_t'(SAMPLES_PER_WORD);
    pulse_left_nxt   = pulse_left_r - count_t'(SAMPLES_PER_WORD);
    pulse_read_nxt   = pulse_more_r;
    pulse_more_nxt   = pulse_more_r & (pulse_left_r > count_t'(2 * SAMPLES_PER_WORD));
    if (starting_valid_r) begin
      pulse_valid_nxt  = start_end > count_t'(SAMPLES_PER_WORD);
      pulse_addr_nxt   = {starting_row_r, 1'b1};
      pulse_offset_nxt = starting_offset_r;
      pulse_end_nxt    = start_end - count_t'(SAMPLES_PER_WORD);
      pulse_left_nxt   = count_t'(starting_len_m1_r) + count_t'(1) - count_t'(SAMPLES_PER_WORD);
      pulse_read_nxt   = starting_len_m1_r >= LEN_W'(SAMPLES_PER_WORD);
      pulse_more_nxt   = starting_len_m1_r >= LEN_W'(2 * SAMPLES_PER_WORD);
    end
    if (i_stop) begin
      pulse_valid_nxt = 1'b0;
      pulse_read_nxt  = 1'b0;
      pulse_more_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_valid_r  <= 1'b0;
      pulse_addr_r   <= '0;
      pulse_offset_r <= '0;
      pulse_end_r    <= '0;
      pulse_left_r   <= '0;
      pulse_read_r   <= 1'b0;
      pulse_more_r   <= 1'b0;
    end else begin
      pulse_valid_r  <= pulse_valid_nxt;
      pulse_addr_r   <= pulse_addr_nxt;
      pulse_offset_r <= pulse_offset_nxt;
      pulse_end_r    <= pulse_end_nxt;
      pulse_left_r   <= pulse_left_nxt;
      pulse_read_r   <= pulse_read_nxt;
      pulse_more_r   <= pulse_more_nxt;
    end
  end

  // Envelope access on a bank that playback leaves free

  logic      [          BANKS-1:0] bank_free;
  logic                            env_bank;
  logic                            env_grant;
  logic                            env_read;

  logic      [          BANKS-1:0] ram_en_r;
  logic      [          BANKS-1:0] ram_we_r;
  row_t      [          BANKS-1:0] ram_row_r;
  logic      [     ENV_WORD_W-1:0] ram_wdata_r;
  env_word_t [          BANKS-1:0] ram_rdata;

  logic      [ENV_RSP_LATENCY-2:0] env_read_r;
  logic      [ENV_RSP_LATENCY-2:0] env_bank_r;
  logic                            env_rsp_valid_r;
  logic      [     ENV_WORD_W-1:0] env_rsp_rdata_r;

  assign bank_free = {BANKS{alive_r}} & ~play_busy;
  assign env_bank = i_env_req.addr[0];
  assign env_grant = i_env_req.valid & bank_free[env_bank];
  assign env_read = env_grant & ~i_env_req.write;

  assign o_env_req_ready = env_grant;
  assign o_env_bank_free = bank_free;

  // Register the RAM ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= '0;
      ram_we_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ram_en_r[bank] <= play_busy[bank] | (env_grant & (env_bank == 1'(bank)));
        ram_we_r[bank] <= env_grant & (env_bank == 1'(bank)) & i_env_req.write;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      ram_row_r[bank] <= play_busy[bank] ? play_row[bank] : i_env_req.addr[ENV_ADDR_W-1:1];
    end
    if (env_grant) ram_wdata_r <= i_env_req.wdata;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    etq_ram_1rw #(
        .DEPTH(ENV_BANK_WORDS),
        .WIDTH(ENV_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en_r[bank]),
        .i_we   (ram_we_r[bank]),
        .i_addr (ram_row_r[bank]),
        .i_wdata(ram_wdata_r),
        .o_rdata(ram_rdata[bank])
    );
  end

  // Return read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      env_read_r      <= '0;
      env_rsp_valid_r <= 1'b0;
    end else begin
      env_read_r      <= {env_read_r[ENV_RSP_LATENCY-3:0], env_read};
      env_rsp_valid_r <= env_read_r[ENV_RSP_LATENCY-2];
    end
  end

  always_ff @(posedge i_clk) begin
    env_bank_r <= {env_bank_r[ENV_RSP_LATENCY-3:0], env_bank};
    if (env_read_r[ENV_RSP_LATENCY-2]) begin
      env_rsp_rdata_r <= ram_rdata[env_bank_r[ENV_RSP_LATENCY-2]];
    end
  end

  assign o_env_rsp_valid = env_rsp_valid_r;
  assign o_env_rsp_rdata = env_rsp_rdata_r;

  // Macro and data stages, cycles T - 9 and T - 8

  word_ctl_t macro_ctl_r;
  word_ctl_t data_ctl_r;
  // The bank fields are spent before the rotator
  // verilator lint_off UNUSEDSIGNAL
  word_ctl_t rotate_ctl_r;
  // verilator lint_on UNUSEDSIGNAL

  env_word_t early_word_r;
  env_word_t pulse_word_r;
  env_word_t prev_word_r;
  env_word_t start_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      macro_ctl_r  <= '0;
      data_ctl_r   <= '0;
      rotate_ctl_r <= '0;
    end else begin
      macro_ctl_r  <= word_ctl;
      data_ctl_r   <= macro_ctl_r;
      rotate_ctl_r <= data_ctl_r;
    end
  end

  // Hold an early word 0 while its bank serves the running pulse
  always_ff @(posedge i_clk) begin
    if (macro_ctl_r.early) early_word_r <= ram_rdata[0];
  end

  // Capture the running pulse's word, its word before and a new word 0
  always_ff @(posedge i_clk) begin
    pulse_word_r <= ram_rdata[data_ctl_r.pulse_bank];
    start_word_r <= data_ctl_r.early ? early_word_r : ram_rdata[0];
    prev_word_r  <= rotate_ctl_r.start ? start_word_r : pulse_word_r;
  end

  // Rotate and mask, cycle T - 7

  env_pair_t pulse_pair;
  env_word_t envelope;
  env_word_t envelope_r;
  env_word_t envelope_late_r;

  assign pulse_pair = {pulse_word_r, prev_word_r};

  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      logic [PAIR_IDX_W-1:0] pulse_idx;
      logic [  OFFSET_W-1:0] start_idx;
      pulse_idx = PAIR_IDX_W'(SAMPLES_PER_WORD + k) - PAIR_IDX_W'(rotate_ctl_r.pulse_offset);
      start_idx = OFFSET_W'(k) - rotate_ctl_r.start_offset;
      if (!rotate_ctl_r.keep[k]) envelope[k] = '0;
      else if (rotate_ctl_r.start_select[k]) envelope[k] = start_word_r[start_idx];
      else envelope[k] = pulse_pair[pulse_idx];
    end
  end

  // Register the envelope twice, the second being the spare stage
  always_ff @(posedge i_clk) begin
    envelope_r      <= envelope;
    envelope_late_r <= envelope_r;
  end

  // Carrier, cycles T - 5 to T - 1

  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] carrier_cos;
  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] carrier_sin;

  part_t i_part_r[SAMPLES_PER_WORD][PARTS];
  part_t q_part_r[SAMPLES_PER_WORD][PARTS];
  logic [DIFF_LOW_SUM_W-1:0] diff_low_r[SAMPLES_PER_WORD];
  logic signed [DIFF_HIGH_W-1:0] diff_high_r[SAMPLES_PER_WORD];
  logic signed [SAMPLES_PER_WORD-1:0][ROUNDED_W-1:0] rounded_r;
  logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sample_r;
  logic [CONV_WORD_W-1:0] dac_r;

  // Byte b of a sample, widened by one bit, with the high byte signed
  function automatic logic signed [BYTE_W:0] sample_byte(input logic [SAMPLE_W-1:0] value,
                                                         input int b);
    if (b == 1) return {value[SAMPLE_W-1], value[SAMPLE_W-1-:BYTE_W]};
    return {1'b0, value[BYTE_W-1:0]};
  endfunction

  // Byte product p of x*s, with byte p / 2 of x and byte p % 2 of s
  function automatic part_t byte_product(input logic [SAMPLE_W-1:0] x, input logic [SAMPLE_W-1:0] s,
                                         input int p);
    return sample_byte(x, p / 2) * sample_byte(s, p % 2);
  endfunction

  // Byte product p of -x*s. Take -x*s as x*~s + x, and add each byte of x to its
  // product with the low byte of ~s, so that no stage needs a negation.
  function automatic part_t negated_byte_product(input logic [SAMPLE_W-1:0] x,
                                                 input logic [SAMPLE_W-1:0] s, input int p);
    if (p % 2 == 1) return byte_product(x, ~s, p);
    return byte_product(x, ~s, p) + part_t'(sample_byte(x, p / 2));
  endfunction

  etq_nco #(
      .ADVANCE(PLAYER_NCO_ADVANCE)
  ) u_nco (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_word     (i_word),
      .i_stop     (i_stop),
      .i_freq_cmd (i_freq_cmd),
      .i_phase_cmd(i_phase_cmd),
      .o_cos      (carrier_cos),
      .o_sin      (carrier_sin)
  );

  // Multiply word T's envelope bytes by the carrier bytes, with the NCO on word T in cycle
  // T - 5, and fold the negation of the Q product in
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      for (int p = 0; p < PARTS; p++) begin
        i_part_r[k][p] <= byte_product(envelope_late_r[k].i, carrier_cos[k], p);
        q_part_r[k][p] <= negated_byte_product(envelope_late_r[k].q, carrier_sin[k], p);
      end
    end
  end

  // Sum the low and the high bits of the weighted byte products apart
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      logic [DIFF_LOW_SUM_W-1:0] low;
      logic signed [DIFF_HIGH_W-1:0] high;
      low  = '0;
      high = '0;
      for (int p = 0; p < PARTS; p++) begin
        logic signed [DIFF_W-1:0] i_term;
        logic signed [DIFF_W-1:0] q_term;
        i_term = DIFF_W'(i_part_r[k][p]) <<< (BYTE_W * (p / 2 + p % 2));
        q_term = DIFF_W'(q_part_r[k][p]) <<< (BYTE_W * (p / 2 + p % 2));
        low = low + DIFF_LOW_SUM_W'(i_term[DIFF_LOW_W-1:0]) +
            DIFF_LOW_SUM_W'(q_term[DIFF_LOW_W-1:0]);
        high = high + DIFF_HIGH_W'(i_term >>> DIFF_LOW_W) + DIFF_HIGH_W'(q_term >>> DIFF_LOW_W);
      end
      diff_low_r[k]  <= low;
      diff_high_r[k] <= high;
    end
  end

  // Join the parts of the difference and round half up
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      rounded_r[k] <= ROUNDED_W'($signed((DIFF_W'(diff_high_r[k]) <<< DIFF_LOW_W) +
                                         DIFF_W'(diff_low_r[k]) + ROUND_HALF) >>> ROUND_SHIFT);
    end
  end

  // Saturate to the sample width
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      logic signed [ROUNDED_W-1:0] value;
      value = $signed(rounded_r[k]);
      if (value > ROUNDED_W'(SAMPLE_MAX)) sample_r[k] <= SAMPLE_MAX;
      else if (value < ROUNDED_W'(SAMPLE_MIN)) sample_r[k] <= SAMPLE_MIN;
      else sample_r[k] <= value[SAMPLE_W-1:0];
    end
  end

  // Register the DAC word, zero in reset, in the pre-roll and from the cycle after the stop cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dac_r <= '0;
    else if (preroll_next) dac_r <= '0;
    else if (i_running & ~i_stop) dac_r <= sample_r;
    else dac_r <= '0;
  end

  assign o_dac_tdata = dac_r;

  // Checks
  logic        [      3:0] bank0_users;
  logic        [      1:0] bank1_users;
  logic signed [TAG_W-1:0] play_lead;

  assign bank0_users = {
    early_read, start_fetch, pulse_fetch & ~pulse_addr_r[0], env_grant & ~env_bank
  };
  assign bank1_users = {pulse_fetch & pulse_addr_r[0], env_grant & env_bank};
  assign play_lead = tag_diff(i_play_cmd.word, i_word[TAG_W-1:0]);

  // One user per bank and cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank0_users));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank1_users));

  // PLAY arrives exactly CMD_LEAD cycles ahead of its word
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_play_cmd.valid |-> play_lead == TAG_W'(CMD_LEAD));

  // DAC words are zero while not running and in the pre-roll
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_running || i_preroll |-> o_dac_tdata == '0);

`ifndef SYNTHESIS
  // Shadow every granted write, so that each read response can be checked against the
  // last word written to its address. Words not written since reset are not checked,
  // because the RAM keeps its contents through a reset.

  logic [     ENV_WORD_W-1:0]                 shadow_word    [ENV_WORDS];
  logic [      ENV_WORDS-1:0]                 shadow_known_r;
  logic [ENV_RSP_LATENCY-1:0]                 expect_valid_r;
  logic [ENV_RSP_LATENCY-1:0]                 expect_known_r;
  logic [ENV_RSP_LATENCY-1:0][ENV_WORD_W-1:0] expect_word_r;

  always_ff @(posedge i_clk) begin
    if (env_grant && i_env_req.write) shadow_word[i_env_req.addr] <= i_env_req.wdata;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shadow_known_r <= '0;
    else if (env_grant && i_env_req.write) shadow_known_r[i_env_req.addr] <= 1'b1;
  end

  // Carry each granted read to its response cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= '0;
    end else begin
      expect_valid_r <= {expect_valid_r[ENV_RSP_LATENCY-2:0], env_read};
    end
    expect_known_r <= {expect_known_r[ENV_RSP_LATENCY-2:0], shadow_known_r[i_env_req.addr]};
    expect_word_r  <= {expect_word_r[ENV_RSP_LATENCY-2:0], shadow_word[i_env_req.addr]};
  end

  // A response comes exactly for each granted read, with the last word written there
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_env_rsp_valid == expect_valid_r[ENV_RSP_LATENCY-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_env_rsp_valid && expect_known_r[ENV_RSP_LATENCY-1]
        |-> o_env_rsp_rdata == expect_word_r[ENV_RSP_LATENCY-1]);
`endif

endmodule
