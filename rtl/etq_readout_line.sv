// Readout line

module etq_readout_line
  import etq_pkg::*;
#(
    parameter int TONES = 8
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic            [ CONV_WORD_W-1:0]                       i_adc_tdata,
    input  logic                                                     i_adc_tvalid,
    output logic                                                     o_adc_tready,
    input  logic            [WORD_COUNT_W-1:0]                       i_word,
    input  logic                                                     i_running,
    input  logic                                                     i_preroll,
    input  logic                                                     i_start,
    input  logic                                                     i_stop,
    input  etq_window_cmd_t [       TONES-1:0]                       i_window_cmd,
    input  etq_cmd_t        [       TONES-1:0]                       i_freq_cmd,
    input  etq_cmd_t        [       TONES-1:0]                       i_phase_cmd,
    input  etq_disc_cfg_t   [       TONES-1:0]                       i_disc_cfg,
    output etq_result_t     [       TONES-1:0]                       o_fixed,
    output etq_result_t     [       TONES-1:0]                       o_record,
    output logic                                                     o_adc_gap,
    output logic            [       TONES-1:0][SAMPLES_PER_WORD-1:0] o_overlap
);

  logic adc_ready_r;
  logic adc_gap_r;
  logic adc_take;

  // Raise ready after the first edge out of reset, and flag running cycles without a word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adc_ready_r <= 1'b0;
      adc_gap_r   <= 1'b0;
    end else begin
      adc_ready_r <= 1'b1;
      adc_gap_r   <= i_running && !i_preroll && !i_adc_tvalid;
    end
  end

  // Ignore words offered in the pre-roll
  assign adc_take = i_adc_tvalid && adc_ready_r && !i_preroll;
  assign o_adc_tready = adc_ready_r;
  assign o_adc_gap = adc_gap_r;

  for (genvar tone = 0; tone < TONES; tone++) begin : g_tone
    logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] cosine;
    logic signed [SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] sine;
    logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] product_i;
    logic signed [SAMPLES_PER_WORD-1:0][PRODUCT_W-1:0] product_q;
    etq_result_t [SAMPLES_PER_WORD-1:0] close;

    etq_nco #(
        .ADVANCE(READOUT_NCO_ADVANCE)
    ) u_nco (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_word     (i_word),
        .i_stop     (i_stop),
        .i_freq_cmd (i_freq_cmd[tone]),
        .i_phase_cmd(i_phase_cmd[tone]),
        .o_cos      (cosine),
        .o_sin      (sine)
    );

    etq_mixer u_mixer (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_take    (adc_take),
        .i_adc_word(i_adc_tdata),
        .i_cos     (cosine),
        .i_sin     (sine),
        .o_i       (product_i),
        .o_q       (product_q)
    );

    etq_boxcar u_boxcar (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_word      (i_word),
        .i_running   (i_running),
        .i_start     (i_start),
        .i_stop      (i_stop),
        .i_window_cmd(i_window_cmd[tone]),
        .i_prod_i    (product_i),
        .i_prod_q    (product_q),
        .o_close     (close),
        .o_overlap   (o_overlap[tone])
    );

    etq_tone_results u_results (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_word  (i_word),
        .i_start (i_start),
        .i_close (close),
        .i_cfg   (i_disc_cfg[tone]),
        .o_fixed (o_fixed[tone]),
        .o_record(o_record[tone])
    );
  end

  // Ready is high in every cycle after the first edge out of reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_adc_tready);

  // A gap is counted for every running cycle outside the pre-roll without a word
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_adc_gap == $past(
      i_running && !i_preroll && !i_adc_tvalid
  )));

  // The pre-roll lies inside the run
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_preroll |-> i_running);

endmodule
