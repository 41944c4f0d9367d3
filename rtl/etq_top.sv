// Etamine-QCS top level

module etq_top
  import etq_pkg::*;
#(
    parameter int N_LINES = 2,
    parameter int TONES_PER_LINE = 8,
    parameter int N_DRIVE = 16,
    localparam int N_TONES = N_LINES * TONES_PER_LINE,
    localparam int N_QUEUES = N_TONES + N_DRIVE,
    localparam int ENV_BANKS = ENV_WORDS / ENV_BANK_WORDS
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // AXI4-Lite slave
    input  logic [           AXI_ADDR_W-1:0]                  i_s_axil_awaddr,
    input  logic [           AXI_PROT_W-1:0]                  i_s_axil_awprot,
    input  logic                                              i_s_axil_awvalid,
    output logic                                              o_s_axil_awready,
    input  logic [           AXI_DATA_W-1:0]                  i_s_axil_wdata,
    input  logic [           AXI_STRB_W-1:0]                  i_s_axil_wstrb,
    input  logic                                              i_s_axil_wvalid,
    output logic                                              o_s_axil_wready,
    output logic [           AXI_RESP_W-1:0]                  o_s_axil_bresp,
    output logic                                              o_s_axil_bvalid,
    input  logic                                              i_s_axil_bready,
    input  logic [           AXI_ADDR_W-1:0]                  i_s_axil_araddr,
    input  logic [           AXI_PROT_W-1:0]                  i_s_axil_arprot,
    input  logic                                              i_s_axil_arvalid,
    output logic                                              o_s_axil_arready,
    output logic [           AXI_DATA_W-1:0]                  o_s_axil_rdata,
    output logic [           AXI_RESP_W-1:0]                  o_s_axil_rresp,
    output logic                                              o_s_axil_rvalid,
    input  logic                                              i_s_axil_rready,
    // ADC lines
    input  logic [              N_LINES-1:0][CONV_WORD_W-1:0] i_adc_tdata,
    input  logic [              N_LINES-1:0]                  i_adc_tvalid,
    output logic [              N_LINES-1:0]                  o_adc_tready,
    // DAC channels
    output logic [              N_DRIVE-1:0][CONV_WORD_W-1:0] o_dac_tdata,
    output logic [              N_DRIVE-1:0]                  o_dac_tvalid,
    input  logic [              N_DRIVE-1:0]                  i_dac_tready,
    // Result stream
    output logic [     N_TONES*RECORD_W-1:0]                  o_res_tdata,
    output logic [N_TONES*RECORD_KEEP_W-1:0]                  o_res_tkeep,
    output logic                                              o_res_tvalid,
    input  logic                                              i_res_tready,
    output logic                                              o_irq
);

  // Port handshakes before the reset gate
  logic                                                      axil_awready;
  logic                                                      axil_wready;
  logic                                                      axil_bvalid;
  logic                                                      axil_arready;
  logic                                                      axil_rvalid;
  logic            [      N_LINES-1:0]                       adc_tready;
  logic            [      N_DRIVE-1:0][     CONV_WORD_W-1:0] dac_tdata;
  logic            [      N_DRIVE-1:0]                       dac_tvalid;
  logic                                                      res_tvalid;
  logic                                                      irq;

  // Timebase
  logic                                                      ctrl_start;
  logic                                                      ctrl_stop;
  logic            [ WORD_COUNT_W-1:0]                       word;
  logic                                                      running;
  logic                                                      run_start;
  logic                                                      run_stop;
  logic                                                      stopping;
  logic                                                      idle;
  logic                                                      start_held;

  // Queues
  logic                                                      push_valid;
  logic            [  QUEUE_IDX_W-1:0]                       push_queue;
  etq_instr_t                                                push_instr;
  logic            [     N_QUEUES-1:0]                       queue_clear;
  logic            [     N_QUEUES-1:0]                       queue_full;
  logic            [     N_QUEUES-1:0][   QUEUE_LEVEL_W-1:0] queue_level;
  logic            [     N_QUEUES-1:0]                       late;
  logic            [     N_QUEUES-1:0]                       illegal;

  // Commands
  etq_cmd_t        [      N_TONES-1:0]                       tone_freq_cmd;
  etq_cmd_t        [      N_TONES-1:0]                       tone_phase_cmd;
  etq_cmd_t        [      N_DRIVE-1:0]                       play_cmd;
  etq_cmd_t        [      N_DRIVE-1:0]                       drive_freq_cmd;
  etq_cmd_t        [      N_DRIVE-1:0]                       drive_phase_cmd;
  etq_wait_cmd_t   [      N_DRIVE-1:0]                       wait_cmd;
  etq_outcome_t    [      N_DRIVE-1:0]                       outcome;
  etq_start_t      [      N_DRIVE-1:0]                       fb_start;

  // Settings
  etq_disc_cfg_t   [      N_TONES-1:0]                       disc_cfg;
  etq_entry_t      [TABLE_ENTRIES-1:0]                       branch_table;
  etq_wave_t       [      N_DRIVE-1:0][           WAVES-1:0] wave_table;

  // Envelope access
  etq_env_req_t    [      N_DRIVE-1:0]                       env_req;
  logic            [      N_DRIVE-1:0]                       env_req_ready;
  logic            [      N_DRIVE-1:0][       ENV_BANKS-1:0] env_bank_free;
  logic            [      N_DRIVE-1:0]                       env_rsp_valid;
  logic            [      N_DRIVE-1:0][      ENV_WORD_W-1:0] env_rsp_rdata;

  // Results and events
  etq_window_cmd_t [      N_TONES-1:0]                       window_starts;
  logic                                                      preroll;
  etq_result_t     [      N_TONES-1:0]                       fixed;
  etq_result_t     [      N_TONES-1:0]                       record;
  logic            [      N_TONES-1:0][SAMPLES_PER_WORD-1:0] overlap;
  logic            [      N_TONES-1:0]                       drop;
  logic            [      N_LINES-1:0]                       adc_gap;
  logic            [      N_DRIVE-1:0]                       timeout;
  logic            [      N_DRIVE-1:0]                       branch_collision;
  logic            [      N_DRIVE-1:0]                       player_collision;
  logic            [      N_DRIVE-1:0]                       dac_stall;

  etq_regs #(
      .N_LINES       (N_LINES),
      .TONES_PER_LINE(TONES_PER_LINE),
      .N_DRIVE       (N_DRIVE)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s_axil_awaddr   (i_s_axil_awaddr),
      .i_s_axil_awprot   (i_s_axil_awprot),
      .i_s_axil_awvalid  (i_s_axil_awvalid),
      .o_s_axil_awready  (axil_awready),
      .i_s_axil_wdata    (i_s_axil_wdata),
      .i_s_axil_wstrb    (i_s_axil_wstrb),
      .i_s_axil_wvalid   (i_s_axil_wvalid),
      .o_s_axil_wready   (axil_wready),
      .o_s_axil_bresp    (o_s_axil_bresp),
      .o_s_axil_bvalid   (axil_bvalid),
      .i_s_axil_bready   (i_s_axil_bready),
      .i_s_axil_araddr   (i_s_axil_araddr),
      .i_s_axil_arprot   (i_s_axil_arprot),
      .i_s_axil_arvalid  (i_s_axil_arvalid),
      .o_s_axil_arready  (axil_arready),
      .o_s_axil_rdata    (o_s_axil_rdata),
      .o_s_axil_rresp    (o_s_axil_rresp),
      .o_s_axil_rvalid   (axil_rvalid),
      .i_s_axil_rready   (i_s_axil_rready),
      .o_start           (ctrl_start),
      .o_stop            (ctrl_stop),
      .i_word            (word),
      .i_running         (running),
      .i_stop            (run_stop),
      .i_stopping        (stopping),
      .i_start_held      (start_held),
      .o_push_valid      (push_valid),
      .o_push_queue      (push_queue),
      .o_push_instr      (push_instr),
      .o_queue_clear     (queue_clear),
      .i_queue_full      (queue_full),
      .i_queue_level     (queue_level),
      .o_disc_cfg        (disc_cfg),
      .o_table           (branch_table),
      .o_wave_table      (wave_table),
      .o_env_req         (env_req),
      .i_env_req_ready   (env_req_ready),
      .i_env_bank_free   (env_bank_free),
      .i_env_rsp_valid   (env_rsp_valid),
      .i_env_rsp_rdata   (env_rsp_rdata),
      .i_late            (late),
      .i_illegal         (illegal),
      .i_timeout         (timeout),
      .i_branch_collision(branch_collision),
      .i_player_collision(player_collision),
      .i_overlap         (overlap),
      .i_drop            (drop),
      .i_adc_gap         (adc_gap),
      .i_dac_stall       (dac_stall),
      .o_irq             (irq)
  );

  etq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (ctrl_start),
      .i_stop      (ctrl_stop),
      .o_word      (word),
      .o_running   (running),
      .o_start     (run_start),
      .o_preroll   (preroll),
      .o_stop      (run_stop),
      .o_stopping  (stopping),
      .o_idle      (idle),
      .o_start_held(start_held)
  );

  etq_sequencer #(
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_sequencer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_word           (word),
      .i_running        (running),
      .i_stop           (run_stop),
      .i_idle           (idle),
      .i_push_valid     (push_valid),
      .i_push_queue     (push_queue),
      .i_push_instr     (push_instr),
      .i_clear          (queue_clear),
      .o_full           (queue_full),
      .o_level          (queue_level),
      .o_window_cmd     (window_starts),
      .o_tone_freq_cmd  (tone_freq_cmd),
      .o_tone_phase_cmd (tone_phase_cmd),
      .o_play_cmd       (play_cmd),
      .o_drive_freq_cmd (drive_freq_cmd),
      .o_drive_phase_cmd(drive_phase_cmd),
      .o_wait_cmd       (wait_cmd),
      .i_outcome        (outcome),
      .o_late           (late),
      .o_illegal        (illegal)
  );


  // Readout lines
  for (genvar line = 0; line < N_LINES; line++) begin : g_line
    localparam int FIRST = line * TONES_PER_LINE;

    etq_readout_line #(
        .TONES(TONES_PER_LINE)
    ) u_line (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_adc_tdata (i_adc_tdata[line]),
        .i_adc_tvalid(i_adc_tvalid[line]),
        .o_adc_tready(adc_tready[line]),
        .i_word      (word),
        .i_running   (running),
        .i_preroll   (preroll),
        .i_start     (run_start),
        .i_stop      (run_stop),
        .i_window_cmd(window_starts[FIRST+:TONES_PER_LINE]),
        .i_freq_cmd  (tone_freq_cmd[FIRST+:TONES_PER_LINE]),
        .i_phase_cmd (tone_phase_cmd[FIRST+:TONES_PER_LINE]),
        .i_disc_cfg  (disc_cfg[FIRST+:TONES_PER_LINE]),
        .o_fixed     (fixed[FIRST+:TONES_PER_LINE]),
        .o_record    (record[FIRST+:TONES_PER_LINE]),
        .o_adc_gap   (adc_gap[line]),
        .o_overlap   (overlap[FIRST+:TONES_PER_LINE])
    );
  end

  etq_branch #(
      .N_TONES(N_TONES),
      .N_DRIVE(N_DRIVE)
  ) u_branch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_word     (word),
      .i_running  (running),
      .i_start    (run_start),
      .i_stop     (run_stop),
      .i_result   (fixed),
      .i_wait_cmd (wait_cmd),
      .i_table    (branch_table),
      .o_outcome  (outcome),
      .o_fb_start (fb_start),
      .o_timeout  (timeout),
      .o_collision(branch_collision)
  );

  // Drive channels
  for (genvar ch = 0; ch < N_DRIVE; ch++) begin : g_drive
    etq_pulse_player u_player (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_word         (word),
        .i_running      (running),
        .i_preroll      (preroll),
        .i_stop         (run_stop),
        .i_fb_start     (fb_start[ch]),
        .i_play_cmd     (play_cmd[ch]),
        .i_freq_cmd     (drive_freq_cmd[ch]),
        .i_phase_cmd    (drive_phase_cmd[ch]),
        .i_wave_table   (wave_table[ch]),
        .i_env_req      (env_req[ch]),
        .o_env_req_ready(env_req_ready[ch]),
        .o_env_bank_free(env_bank_free[ch]),
        .o_env_rsp_valid(env_rsp_valid[ch]),
        .o_env_rsp_rdata(env_rsp_rdata[ch]),
        .o_dac_tdata    (dac_tdata[ch]),
        .o_dac_tvalid   (dac_tvalid[ch]),
        .i_dac_tready   (i_dac_tready[ch]),
        .o_collision    (player_collision[ch]),
        .o_dac_stall    (dac_stall[ch])
    );
  end

  etq_result_stream #(
      .N_TONES(N_TONES)
  ) u_result_stream (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_record(record),
      .o_tdata (o_res_tdata),
      .o_tkeep (o_res_tkeep),
      .o_tvalid(res_tvalid),
      .i_tready(i_res_tready),
      .o_drop  (drop)
  );

  // Hold every port quiet while reset is asserted. The units reset on the clock edge, so
  // their registered outputs would otherwise show their old values in the first reset cycle.
  assign o_s_axil_awready = axil_awready && i_rst_n;
  assign o_s_axil_wready  = axil_wready && i_rst_n;
  assign o_s_axil_bvalid  = axil_bvalid && i_rst_n;
  assign o_s_axil_arready = axil_arready && i_rst_n;
  assign o_s_axil_rvalid  = axil_rvalid && i_rst_n;
  assign o_adc_tready     = i_rst_n ? adc_tready : '0;
  assign o_dac_tdata      = i_rst_n ? dac_tdata : '0;
  assign o_dac_tvalid     = i_rst_n ? dac_tvalid : '0;
  assign o_res_tvalid     = res_tvalid && i_rst_n;
  assign o_irq            = irq && i_rst_n;

  // Converter ports out of reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (&o_adc_tready && &o_dac_tvalid));

  // DAC silent outside a run and in the pre-roll
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preroll |-> (dac_tdata == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running |-> (dac_tdata == '0));

  // Run state exclusive
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot({running, stopping, idle}));

  // Stop only while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_stop |-> running);

endmodule
