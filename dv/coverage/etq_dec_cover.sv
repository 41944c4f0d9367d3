// Decoder cover points

module etq_dec_cover
  import etq_dec_pkg::*;
#(
    parameter  int D      = 7,
    localparam int N_STAB = (D * D - 1) / 2,
    localparam int N_ANC  = 2 * N_STAB,
    localparam int WR     = 2 * D
) (
    input logic i_clk,
    input logic i_rst_n,
    // Session
    input logic i_ctrl_stop,
    input logic i_running,
    // Events
    input logic i_backlog,
    input logic i_overrun,
    input logic i_drop
);

  localparam int N_PHASES = 6;
  localparam engine_phase_e PHASE_LIST[N_PHASES] = '{
      PHASE_IDLE,
      PHASE_PARITY,
      PHASE_FLOOD,
      PHASE_GROW,
      PHASE_PEEL,
      PHASE_FLIP
  };

  // Collect the ancilla events of each cycle
  logic aborted_ancilla;
  logic lost_ancilla;

  always_comb begin
    aborted_ancilla = 1'b0;
    lost_ancilla    = 1'b0;
    for (int a = 0; a < N_ANC; a++) begin
      aborted_ancilla = aborted_ancilla || (u_rounds.place[a] && u_rounds.aborted_r[a]);
      lost_ancilla = lost_ancilla ||
          (int'(u_rounds.missing[a]) > int'(u_rounds.place[a] && u_rounds.aborted_r[a]));
    end
  end

  // Collect the engine events of both types
  logic [N_TYPES-1:0]               limit_hit;
  logic [N_TYPES-1:0][N_PHASES-1:0] phase_entered;
  logic [N_TYPES-1:0][N_PHASES-1:0] phase_left;
  logic [N_TYPES-1:0]               space_boundary;
  logic [N_TYPES-1:0]               first_row_boundary;
  logic [N_TYPES-1:0]               last_row_boundary;
  logic [N_TYPES-1:0]               odd_merge;

  for (genvar t = 0; t < N_TYPES; t++) begin : g_type
    logic [WR-1:0][N_STAB-1:0] space_reach;
    logic [WR-1:0][N_STAB-1:0] first_reach;
    logic [WR-1:0][N_STAB-1:0] last_reach;
    logic [WR-1:0][N_STAB-1:0] merge;

    always_comb begin
      limit_hit[t] = g_engine[t].u_engine.u_ctrl.limit_hit;
      for (int p = 0; p < N_PHASES; p++) begin
        phase_entered[t][p] = g_engine[t].u_engine.u_ctrl.phase_r != PHASE_LIST[p] &&
            g_engine[t].u_engine.u_ctrl.phase_nxt == PHASE_LIST[p];
        phase_left[t][p] = g_engine[t].u_engine.u_ctrl.phase_r == PHASE_LIST[p] &&
            g_engine[t].u_engine.u_ctrl.phase_nxt != PHASE_LIST[p];
      end
    end

    // Watch each element's growing edges. An edge to the boundary reaches it as its growth
    // becomes full, and an edge whose two ends are odd and carry different labels merges two
    // odd clusters in one step.
    for (genvar r = 0; r < WR; r++) begin : g_row
      for (genvar k = 0; k < N_STAB; k++) begin : g_stab
        logic [N_DIRS-1:0] filling;
        logic [N_DIRS-1:0] to_boundary;
        logic [N_DIRS-1:0] other_odd;

        for (genvar d = 0; d < N_DIRS; d++) begin : g_dir
          assign filling[d] = g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_grow &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.growth_r[d] != GROWTH_FULL &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.growth_nxt[d] == GROWTH_FULL;
          assign other_odd[d] = g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_grow &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_owned[d] &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_edge_enable[d] &&
              !g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.o_full[d] &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.odd_r &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_nbr_odd[d] &&
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.i_nbr_label[d] !=
              g_engine[t].u_engine.g_row[r].g_stab[k].u_pe.label_r;
          if (d < N_SPACE_DIRS) begin : g_space
            assign to_boundary[d] = stab_nbr(D, t, k, d) == NBR_BOUNDARY;
          end else begin : g_time
            assign to_boundary[d] = 1'b0;
          end
        end

        assign space_reach[r][k] = |(filling & to_boundary);
        if (r == 0) begin : g_first
          assign first_reach[r][k] = filling[DIR_UP];
        end else begin : g_above
          assign first_reach[r][k] = 1'b0;
        end
        assign last_reach[r][k] = filling[DIR_DOWN] && g_engine[t].u_engine.down_boundary_r[r];
        assign merge[r][k] = |other_odd;
      end
    end

    assign space_boundary[t]     = |space_reach;
    assign first_row_boundary[t] = |first_reach;
    assign last_row_boundary[t]  = |last_reach;
    assign odd_merge[t]          = |merge;
  end

  // Error cases of the error table
  c_stale_ancilla :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_rounds.stale_r);
  c_stale_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_rounds.data_stale);
  c_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_rounds.early_r);
  c_duplicate_ancilla :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_rounds.duplicate_r);
  c_duplicate_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |u_rounds.data_duplicate);
  c_aborted_ancilla :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aborted_ancilla);
  c_aborted_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(u_rounds.u_data.place & u_rounds.u_data.aborted_r));
  c_missing_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost_ancilla);
  c_timeout_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_rounds.round_fill_r);
  c_timeout_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_rounds.data_timeout);
  c_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_backlog && i_running);
  c_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overrun);
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop);
  c_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_frame.stop_take && i_ctrl_stop);
  c_stopped_decoding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_frame.stop_take && i_ctrl_stop && (|u_frame.i_engine_busy));

  // Session ends
  c_end_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_frame.normal_end);
  c_end_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_frame.stopped_end);

  // Clusters and decodes
  c_boundary_space :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |space_boundary);
  c_boundary_first_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |first_row_boundary);
  c_boundary_last_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |last_row_boundary);
  c_odd_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |odd_merge);
  c_decode_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |limit_hit);

  // Full queues
  c_row_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_rounds.fifo_free[TYPE_X] == '0 || u_rounds.fifo_free[TYPE_Z] == '0);
  c_out_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_out.full);

  // Every engine phase entered and left, in each type
  for (genvar t = 0; t < N_TYPES; t++) begin : g_engine_type
    for (genvar p = 0; p < N_PHASES; p++) begin : g_phase
      c_phase_entered :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) phase_entered[t][p]);
      c_phase_left :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) phase_left[t][p]);
    end
  end

endmodule

bind etq_dec_top etq_dec_cover #(
    .D(D)
) u_dec_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ctrl_stop(ctrl_stop),
    .i_running  (running),
    .i_backlog  (backlog),
    .i_overrun  (overrun_event),
    .i_drop     (drop)
);
