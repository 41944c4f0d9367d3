// Envelope window access

module etq_regs_env
  import etq_pkg::*;
#(
    parameter int N_DRIVE = 16,
    localparam int CHANNEL_IDX_W = $clog2(MAX_DRIVE),
    localparam int SAMPLE_IDX_W = $clog2(ENV_SAMPLES),
    localparam int ENV_BANKS = ENV_WORDS / ENV_BANK_WORDS
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // Accepted envelope accesses
    input  logic                                             i_write,
    input  logic         [     OFFSET_W-1:0]                 i_write_lane,
    input  logic                                             i_delayed_write,
    input  logic         [CHANNEL_IDX_W-1:0]                 i_delayed_channel,
    input  logic         [ SAMPLE_IDX_W-1:0]                 i_delayed_sample,
    input  logic         [   AXI_DATA_W-1:0]                 i_delayed_data,
    output logic                                             o_write_defer,
    output logic                                             o_write_done,
    output logic                                             o_write_refused,
    input  logic                                             i_read,
    input  logic         [CHANNEL_IDX_W-1:0]                 i_read_channel,
    input  logic         [ SAMPLE_IDX_W-1:0]                 i_read_sample,
    output logic                                             o_read_done,
    output logic                                             o_read_refused,
    output logic         [   AXI_DATA_W-1:0]                 o_read_data,
    // Player ports
    output etq_env_req_t [      N_DRIVE-1:0]                 o_env_req,
    input  logic         [      N_DRIVE-1:0]                 i_env_req_ready,
    input  logic         [      N_DRIVE-1:0][ ENV_BANKS-1:0] i_env_bank_free,
    input  logic         [      N_DRIVE-1:0]                 i_env_rsp_valid,
    input  logic         [      N_DRIVE-1:0][ENV_WORD_W-1:0] i_env_rsp_rdata
);

  localparam int STAGED = SAMPLES_PER_WORD - 1;

  // Cycles that an access is offered to its player before it is refused
  localparam int ENV_WAIT = 32;
  localparam int AGE_W = $clog2(ENV_WAIT);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(ENV_WAIT - 1);

  // Cycles from a placed read to the player's answer
  localparam int RSP_LATENCY = 3;

  typedef logic [AGE_W-1:0] age_t;

  // Write slot
  logic                                     write_valid_r;
  age_t                                     write_age_r;
  logic [       STAGED-1:0][AXI_DATA_W-1:0] stage_r;
  logic [     OFFSET_W-1:0]                 delayed_lane;
  logic [   ENV_ADDR_W-1:0]                 write_addr;
  logic [CHANNEL_IDX_W-1:0]                 write_channel;
  logic [   ENV_WORD_W-1:0]                 write_data;
  logic                                     commit;

  // Read slot and its answer
  logic                                     read_valid_r;
  age_t                                     read_age_r;
  logic [   ENV_ADDR_W-1:0]                 read_addr_r;
  logic [CHANNEL_IDX_W-1:0]                 read_channel_r;
  logic [     OFFSET_W-1:0]                 read_lane_r;
  logic                                     read_answer_r;
  logic [    MAX_DRIVE-1:0]                 rsp_valid_all;
  logic [    MAX_DRIVE-1:0][ENV_WORD_W-1:0] rsp_rdata_all;
  logic [   ENV_WORD_W-1:0]                 rdata;

  // Offers to the players
  logic [      N_DRIVE-1:0]                 read_offer;
  logic [      N_DRIVE-1:0]                 write_offer;
  logic [      N_DRIVE-1:0]                 offer_valid;
  logic                                     read_placed;
  logic                                     write_placed;
  logic                                     read_expired;
  logic                                     write_expired;

  assign commit = i_write && i_write_lane == OFFSET_W'(STAGED);

  // Stage the first seven samples of a group from the delayed copy of their writes. A refused
  // commit leaves them in place so that the commit write alone can be repeated.
  assign delayed_lane = i_delayed_sample[OFFSET_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_r <= '0;
    else if (i_delayed_write && delayed_lane != OFFSET_W'(STAGED))
      stage_r[delayed_lane] <= i_delayed_data;
  end

  // Take a held commit's group from the delayed copy, which keeps the commit write until the
  // commit is placed or refused, because no write is accepted meanwhile
  assign write_addr = i_delayed_sample[SAMPLE_IDX_W-1:OFFSET_W];
  assign write_channel = i_delayed_channel;
  assign write_data = {i_delayed_data, stage_r};

  // Offer each slot to its own player in a cycle in which its bank is free, the read first
  // when both could go to one player. Placement is taken from the reported bank state, not
  // from the players' ready, to keep a single round trip between the registers and players.
  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      read_offer[d] = read_valid_r && read_channel_r == CHANNEL_IDX_W'(d)
                    && i_env_bank_free[d][read_addr_r[0]];
      write_offer[d] = write_valid_r && write_channel == CHANNEL_IDX_W'(d)
                     && i_env_bank_free[d][write_addr[0]] && !read_offer[d];
    end
  end

  assign offer_valid   = read_offer | write_offer;
  assign read_placed   = |read_offer;
  assign write_placed  = |write_offer;

  // Refuse a slot in its last cycle if it was not placed
  assign read_expired  = read_valid_r && !read_placed && read_age_r == AGE_LAST;
  assign write_expired = write_valid_r && !write_placed && write_age_r == AGE_LAST;

  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      o_env_req[d].valid = offer_valid[d];
      o_env_req[d].write = write_offer[d];
      o_env_req[d].addr  = read_offer[d] ? read_addr_r : write_addr;
      o_env_req[d].wdata = write_data;
    end
  end

  // Hold a commit until it is placed or refused
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      write_age_r   <= '0;
    end else if (commit) begin
      write_valid_r <= 1'b1;
      write_age_r   <= '0;
    end else if (write_placed || write_expired) begin
      write_valid_r <= 1'b0;
    end else if (write_valid_r) begin
      write_age_r <= write_age_r + AGE_W'(1);
    end
  end

  // Hold a read until it is placed or refused, then wait for its word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      read_age_r    <= '0;
      read_answer_r <= 1'b0;
    end else begin
      if (i_read) begin
        read_valid_r <= 1'b1;
        read_age_r   <= '0;
      end else if (read_placed || read_expired) begin
        read_valid_r <= 1'b0;
      end else if (read_valid_r) begin
        read_age_r <= read_age_r + AGE_W'(1);
      end
      if (read_placed) read_answer_r <= 1'b1;
      else if (o_read_done) read_answer_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_addr_r    <= i_read_sample[SAMPLE_IDX_W-1:OFFSET_W];
      read_channel_r <= i_read_channel;
      read_lane_r    <= i_read_sample[OFFSET_W-1:0];
    end
  end

  // Take the answering channel's word
  always_comb begin
    rsp_valid_all = '0;
    rsp_valid_all[N_DRIVE-1:0] = i_env_rsp_valid;
    rsp_rdata_all = '0;
    rsp_rdata_all[N_DRIVE-1:0] = i_env_rsp_rdata;
  end

  assign rdata = rsp_rdata_all[read_channel_r];

  assign o_write_defer = commit;
  assign o_write_done = write_placed || write_expired;
  assign o_write_refused = write_expired;
  assign o_read_done = (read_answer_r && rsp_valid_all[read_channel_r]) || read_expired;
  assign o_read_refused = read_expired;
  assign o_read_data = rdata[read_lane_r*AXI_DATA_W+:AXI_DATA_W];

  // Checks
  logic [                          MAX_DRIVE-1:0]                rsp_other;
  logic [                          MAX_DRIVE-1:0][ENV_BANKS-1:0] free_all;
  logic                                                          read_free;
  logic                                                          write_free;
  logic                                                          shared_player;
  logic [CHANNEL_IDX_W+ENV_ADDR_W+ENV_WORD_W-1:0]                held_group;

  always_comb begin
    rsp_other = rsp_valid_all;
    rsp_other[read_channel_r] = 1'b0;
    free_all = '0;
    free_all[N_DRIVE-1:0] = i_env_bank_free;
  end

  assign read_free = free_all[read_channel_r][read_addr_r[0]];
  assign write_free = free_all[write_channel][write_addr[0]];
  assign shared_player = read_valid_r && read_channel_r == write_channel;
  assign held_group = {write_channel, write_addr, write_data};

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !write_valid_r);
  a_no_write_behind_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_valid_r |-> !i_write);
  a_group_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r |=> !write_valid_r || $stable(
      held_group
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |-> !read_valid_r && !read_answer_r);
  a_one_read_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_offer));
  a_one_commit_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_offer));
  a_one_access_per_player :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_offer & write_offer) == '0);
  a_offer_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_env_req_ready == offer_valid);
  a_read_placed_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r && read_free |-> read_placed);
  a_write_placed_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r && write_free && !(shared_player && read_free) |-> write_placed);
  a_write_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> ##[1:ENV_WAIT] o_write_done);
  a_read_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |-> ##[1:ENV_WAIT+RSP_LATENCY] o_read_done);
  a_answer_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_answer_r |-> !read_valid_r);
  a_no_stray_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_other == '0);

endmodule
