// Discriminator cut for the proofs

// Passes every field through in the discriminator's own latency and answers with state and
// leakage bits taken from the settings, which the harness leaves free in every cycle. A close
// enters the two paths in different cycles, so the decisions of each path are free and
// independent of the other path's.
module etq_discriminator
  import etq_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  etq_result_t   i_result,
    input  etq_disc_cfg_t i_cfg,
    output etq_result_t   o_result
);

  localparam int STAGES = RESULT_LATENCY - BOXCAR_LATENCY;

  etq_result_t [STAGES-1:0] stage_r;
  etq_result_t              taken;

  always_comb begin
    taken       = i_result;
    taken.state = i_cfg.thr0[0];
    taken.leak  = i_cfg.thr1[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r[0] <= taken;
      for (int s = 1; s < STAGES; s++) stage_r[s] <= stage_r[s-1];
    end
  end

  assign o_result = stage_r[STAGES-1];

endmodule
