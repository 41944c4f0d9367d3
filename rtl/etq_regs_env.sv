// Envelope window access

module etq_regs_env
  import etq_pkg::*;
#(
    parameter int N_DRIVE = 16,
    localparam int CHANNEL_IDX_W = $clog2(MAX_DRIVE),
    localparam int SAMPLE_IDX_W = $clog2(ENV_SAMPLES)
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // Accepted envelope accesses
    input  logic                                             i_write,
    input  logic         [CHANNEL_IDX_W-1:0]                 i_write_channel,
    input  logic         [ SAMPLE_IDX_W-1:0]                 i_write_sample,
    input  logic         [   AXI_DATA_W-1:0]                 i_write_data,
    output logic                                             o_write_defer,
    output logic                                             o_write_done,
    input  logic                                             i_read,
    input  logic         [CHANNEL_IDX_W-1:0]                 i_read_channel,
    input  logic         [ SAMPLE_IDX_W-1:0]                 i_read_sample,
    output logic                                             o_read_done,
    output logic         [   AXI_DATA_W-1:0]                 o_read_data,
    output logic                                             o_busy,
    // Player ports
    output etq_env_req_t [      N_DRIVE-1:0]                 o_env_req,
    input  logic         [      N_DRIVE-1:0]                 i_env_req_ready,
    input  logic         [      N_DRIVE-1:0]                 i_env_rsp_valid,
    input  logic         [      N_DRIVE-1:0][ENV_WORD_W-1:0] i_env_rsp_rdata
);

  localparam int STAGED = SAMPLES_PER_WORD - 1;

  typedef enum logic [1:0] {
    ENV_IDLE,
    ENV_WRITE,
    ENV_READ,
    ENV_WAIT
  } env_state_e;

  env_state_e                                     state_r;
  env_state_e                                     state_nxt;
  logic       [      N_DRIVE-1:0]                 valid_r;
  logic       [      N_DRIVE-1:0]                 valid_nxt;
  logic                                           write_r;
  logic       [   ENV_ADDR_W-1:0]                 addr_r;
  logic       [   ENV_WORD_W-1:0]                 wdata_r;
  logic       [CHANNEL_IDX_W-1:0]                 channel_r;
  logic       [     OFFSET_W-1:0]                 lane_r;
  logic       [       STAGED-1:0][AXI_DATA_W-1:0] stage_r;
  logic       [     OFFSET_W-1:0]                 write_lane;
  logic                                           commit;
  logic                                           accepted;
  logic                                           answered;
  logic       [   ENV_WORD_W-1:0]                 rdata;
  logic       [    MAX_DRIVE-1:0]                 rsp_valid_all;
  logic       [    MAX_DRIVE-1:0][ENV_WORD_W-1:0] rsp_rdata_all;

  assign write_lane = i_write_sample[OFFSET_W-1:0];
  assign commit = i_write && write_lane == OFFSET_W'(STAGED);

  // Stage the first seven samples of a group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_r <= '0;
    else if (i_write && !commit) stage_r[write_lane] <= i_write_data;
  end

  // Select the answering channel
  assign accepted = |(valid_r & i_env_req_ready);

  always_comb begin
    rsp_valid_all = '0;
    rsp_valid_all[N_DRIVE-1:0] = i_env_rsp_valid;
    rsp_rdata_all = '0;
    rsp_rdata_all[N_DRIVE-1:0] = i_env_rsp_rdata;
  end

  assign answered = rsp_valid_all[channel_r];
  assign rdata = rsp_rdata_all[channel_r];

  // Run one request at a time
  always_comb begin
    state_nxt = state_r;
    valid_nxt = valid_r;
    o_write_done = 1'b0;
    o_read_done = 1'b0;
    case (state_r)
      ENV_IDLE: begin
        if (commit) begin
          state_nxt = ENV_WRITE;
          valid_nxt = N_DRIVE'(1) << i_write_channel;
        end else if (i_read) begin
          state_nxt = ENV_READ;
          valid_nxt = N_DRIVE'(1) << i_read_channel;
        end
      end
      ENV_WRITE: begin
        if (accepted) begin
          state_nxt = ENV_IDLE;
          valid_nxt = '0;
          o_write_done = 1'b1;
        end
      end
      ENV_READ: begin
        if (accepted) begin
          state_nxt = ENV_WAIT;
          valid_nxt = '0;
        end
      end
      ENV_WAIT: begin
        if (answered) begin
          state_nxt   = ENV_IDLE;
          o_read_done = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENV_IDLE;
      valid_r <= '0;
      write_r <= 1'b0;
      addr_r <= '0;
      wdata_r <= '0;
      channel_r <= '0;
      lane_r <= '0;
    end else begin
      state_r <= state_nxt;
      valid_r <= valid_nxt;
      if (state_r == ENV_IDLE && commit) begin
        write_r <= 1'b1;
        addr_r <= i_write_sample[SAMPLE_IDX_W-1:OFFSET_W];
        wdata_r <= {i_write_data, stage_r};
        channel_r <= i_write_channel;
      end else if (state_r == ENV_IDLE && i_read) begin
        write_r <= 1'b0;
        addr_r <= i_read_sample[SAMPLE_IDX_W-1:OFFSET_W];
        channel_r <= i_read_channel;
        lane_r <= i_read_sample[OFFSET_W-1:0];
      end
    end
  end

  always_comb begin
    for (int d = 0; d < N_DRIVE; d++) begin
      o_env_req[d].valid = valid_r[d];
      o_env_req[d].write = write_r;
      o_env_req[d].addr  = addr_r;
      o_env_req[d].wdata = wdata_r;
    end
  end

  assign o_write_defer = commit;
  assign o_read_data = rdata[lane_r*AXI_DATA_W+:AXI_DATA_W];
  assign o_busy = state_r != ENV_IDLE;

  // Requests hold until the player takes them
  logic waiting;

  assign waiting = valid_r != '0 && !accepted;

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> $stable(o_env_req));
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(valid_r));
  a_request_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r != '0) == (state_r inside {ENV_WRITE, ENV_READ}));
  a_no_access_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !i_write && !i_read);

endmodule
