// Decoder window engine

module etq_dec_engine
  import etq_dec_pkg::*;
#(
    parameter  int D         = 7,
    parameter  int STAB_TYPE = TYPE_X,
    localparam int N_DATA    = D * D,
    localparam int N_STAB    = (D * D - 1) / 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_session_start,
    input  logic               i_time_boundary,
    input  logic               i_stop,
    input  logic [LIMIT_W-1:0] i_decode_limit,
    // Detector rows
    input  logic               i_row_valid,
    output logic               o_row_ready,
    input  logic [ N_STAB-1:0] i_row_defects,
    input  logic               i_row_last,
    // Commits
    output logic               o_commit_valid,
    input  logic               i_commit_ready,
    output logic [ N_DATA-1:0] o_commit_flips,
    output logic [ ROWS_W-1:0] o_commit_rows,
    output logic               o_commit_last,
    output logic               o_commit_overrun,
    output logic               o_busy,
    output logic               o_done
);

  localparam int WR = window_rows(D);
  localparam int KEY_W = key_width(D);
  localparam logic [ROWS_W-1:0] ROWS_FULL = ROWS_W'(WR);
  localparam logic [ROWS_W-1:0] ROWS_SLIDE = ROWS_W'(D);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [N_STAB-1:0] row_bits_t;
  typedef logic [N_DIRS-1:0] dirs_t;
  // Window rows
  row_bits_t     [    WR-1:0]                               det_r;
  row_bits_t     [    WR-1:0]                               det_nxt;
  logic          [ROWS_W-1:0]                               rows_r;
  logic          [ROWS_W-1:0]                               rows_nxt;
  logic                                                     last_loaded_r;
  logic                                                     last_loaded_nxt;
  logic                                                     first_decode_r;
  logic                                                     first_decode_nxt;
  logic                                                     row_take;
  logic                                                     window_full_r;

  // Edges present in the decode, by row
  logic          [    WR-1:0]                               row_active_r;
  logic          [    WR-1:0]                               down_row_r;
  logic          [    WR-1:0]                               down_boundary_r;
  logic                                                     up_boundary_r;
  logic          [    WR-1:0]                               commit_mask_r;
  logic          [ROWS_W-1:0]                               commit_rows;

  // Processing elements
  engine_phase_e                                            phase;
  engine_phase_e                                            phase_next;
  (* keep *)logic          [    WR-1:0]                               row_clear_r;
  (* keep *)logic          [    WR-1:0]                               row_flood_r;
  (* keep *)logic          [    WR-1:0]                               row_parity_r;
  (* keep *)logic          [    WR-1:0]                               row_grow_r;
  row_bits_t     [    WR-1:0]                               defect;
  key_t          [    WR-1:0][      N_STAB-1:0]             label;
  key_t          [    WR-1:0][      N_STAB-1:0]             distance;
  row_bits_t     [    WR-1:0]                               sp;
  row_bits_t     [    WR-1:0]                               odd;
  row_bits_t     [    WR-1:0]                               change;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             edge_enable;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             full;
  key_t          [    WR-1:0][      N_STAB-1:0][N_DIRS-1:0] nbr_label;
  key_t          [    WR-1:0][      N_STAB-1:0][N_DIRS-1:0] nbr_dist;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             nbr_odd;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             nbr_sp;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             nbr_child;
  // Only the owned directions of an element carry growth, the boundary takes no parent
  // pointer, and only the rows beside the commit line use their time-like corrections.
  // verilator lint_off UNUSEDSIGNAL
  dirs_t         [    WR-1:0][      N_STAB-1:0]             owned_full;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             parent;
  dirs_t         [    WR-1:0][      N_STAB-1:0]             correction;
  // verilator lint_on UNUSEDSIGNAL

  // Reductions
  logic          [    WR-1:0]                               row_change_r;
  logic          [    WR-1:0]                               row_odd_r;
  logic                                                     any_change_r;
  logic                                                     any_odd_r;

  // Commit
  logic                                                     decode_start;
  logic                                                     slide;
  logic                                                     overrun;
  logic                                                     commit_valid;
  logic          [N_STAB-1:0][N_SPACE_DIRS-1:0][N_DATA-1:0] edge_qubit;
  logic          [    WR-1:0][      N_DATA-1:0]             row_flip_nxt;
  logic          [    WR-1:0][      N_DATA-1:0]             row_flip_r;
  logic          [N_DATA-1:0]                               flips;
  row_bits_t                                                toggle_nxt;
  row_bits_t                                                toggle_r;
  logic          [N_DATA-1:0]                               commit_flips_r;
  logic          [ROWS_W-1:0]                               commit_rows_r;
  logic                                                     commit_last_r;
  logic                                                     commit_overrun_r;

  // Phase controller
  etq_dec_engine_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_session_start(i_session_start),
      .i_stop         (i_stop),
      .i_decode_limit (i_decode_limit),
      .i_window_full  (window_full_r),
      .i_last_decode  (commit_last_r),
      .i_any_change   (any_change_r),
      .i_any_odd      (any_odd_r),
      .o_phase        (phase),
      .o_phase_next   (phase_next),
      .o_decode_start (decode_start),
      .o_slide        (slide),
      .o_overrun      (overrun),
      .o_commit_valid (commit_valid),
      .i_commit_ready (i_commit_ready),
      .o_busy         (o_busy),
      .o_done         (o_done)
  );

  // Load rows while idle, slide after each commit
  assign o_row_ready = (phase == PHASE_IDLE) && (rows_r != ROWS_FULL) && !last_loaded_r;
  assign row_take    = i_row_valid && o_row_ready;

  always_comb begin
    det_nxt          = det_r;
    rows_nxt         = rows_r;
    last_loaded_nxt  = last_loaded_r;
    first_decode_nxt = first_decode_r;
    if (row_take) begin
      det_nxt[rows_r[$clog2(WR)-1:0]] = i_row_defects;
      rows_nxt = rows_r + ROWS_W'(1);
      last_loaded_nxt = i_row_last;
    end
    if (slide) begin
      first_decode_nxt = 1'b0;
      if (last_loaded_r) begin
        det_nxt  = '0;
        rows_nxt = '0;
      end else begin
        for (int r = 0; r < WR; r++) begin
          det_nxt[r] = (r + D < WR) ? det_r[(r+D)%WR] : '0;
        end
        if (!overrun) begin
          det_nxt[0] = det_nxt[0] ^ toggle_r;
        end
        rows_nxt = rows_r - ROWS_SLIDE;
      end
    end
    if (i_session_start) begin
      det_nxt          = '0;
      rows_nxt         = '0;
      last_loaded_nxt  = 1'b0;
      first_decode_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_r          <= '0;
      rows_r         <= '0;
      last_loaded_r  <= 1'b0;
      first_decode_r <= 1'b1;
    end else begin
      det_r          <= det_nxt;
      rows_r         <= rows_nxt;
      last_loaded_r  <= last_loaded_nxt;
      first_decode_r <= first_decode_nxt;
    end
  end

  // Start a decode a cycle after the window fills
  // The elements take their start keys from the registered row state, so the start waits
  // until that state has seen the last row.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_full_r <= 1'b0;
    end else begin
      window_full_r <= !i_session_start && !slide &&
          ((rows_r == ROWS_FULL) || (last_loaded_r && rows_r != '0));
    end
  end

  // Register the edges of the window as loaded
  // The window does not change from the decode start to the slide, so these are settled from
  // the first decode cycle on.
  assign commit_rows = last_loaded_r ? rows_r : ROWS_SLIDE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r    <= '0;
      down_row_r      <= '0;
      down_boundary_r <= '0;
      up_boundary_r   <= 1'b0;
      commit_mask_r   <= '0;
    end else begin
      for (int r = 0; r < WR; r++) begin
        row_active_r[r]    <= ROWS_W'(r) < rows_r;
        down_row_r[r]      <= ROWS_W'(r + 1) < rows_r;
        down_boundary_r[r] <= (ROWS_W'(r + 1) == rows_r) && last_loaded_r && i_time_boundary;
        commit_mask_r[r]   <= ROWS_W'(r) < commit_rows;
      end
      up_boundary_r <= first_decode_r && i_time_boundary;
    end
  end

  // Copy the phase to each row
  // Each row has its own phase registers, loaded from the controller's next phase, so that no
  // net fans out to the whole array and the rows run in step with the controller. They are
  // kept, because synthesis would otherwise merge the equal copies.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_clear_r  <= '1;
      row_flood_r  <= '0;
      row_parity_r <= '0;
      row_grow_r   <= '0;
    end else begin
      row_clear_r  <= {WR{phase_next == PHASE_IDLE}};
      row_flood_r  <= {WR{phase_next == PHASE_FLOOD}};
      row_parity_r <= {WR{phase_next == PHASE_PARITY}};
      row_grow_r   <= {WR{phase_next == PHASE_GROW}};
    end
  end

  // Wire the array from the code geometry
  for (genvar r = 0; r < WR; r++) begin : g_row
    for (genvar k = 0; k < N_STAB; k++) begin : g_stab
      localparam logic [N_DIRS-1:0] OWNED = {1'b1, r == 0, stab_owned_dirs(D, STAB_TYPE, k)};

      // Space directions
      for (genvar d = 0; d < N_SPACE_DIRS; d++) begin : g_space
        localparam int NBR = stab_nbr(D, STAB_TYPE, k, d);
        localparam int FAR = opposite_dir(d);
        if (NBR >= 0) begin : g_stab_nbr
          assign nbr_label[r][k][d]   = label[r][NBR];
          assign nbr_dist[r][k][d]    = distance[r][NBR];
          assign nbr_odd[r][k][d]     = odd[r][NBR];
          assign nbr_sp[r][k][d]      = sp[r][NBR];
          assign nbr_child[r][k][d]   = parent[r][NBR][FAR];
          assign full[r][k][d]        = OWNED[d] ? owned_full[r][k][d] : owned_full[r][NBR][FAR];
          assign edge_enable[r][k][d] = OWNED[d] && row_active_r[r];
        end else begin : g_no_stab_nbr
          assign nbr_label[r][k][d]   = '0;
          assign nbr_dist[r][k][d]    = '0;
          assign nbr_odd[r][k][d]     = 1'b0;
          assign nbr_sp[r][k][d]      = 1'b0;
          assign nbr_child[r][k][d]   = 1'b0;
          assign full[r][k][d]        = (NBR == NBR_BOUNDARY) && owned_full[r][k][d];
          assign edge_enable[r][k][d] = (NBR == NBR_BOUNDARY) && row_active_r[r];
        end
      end

      // Up, to the row below or to the boundary from row 0
      if (r == 0) begin : g_up_boundary
        assign nbr_label[r][k][DIR_UP]   = '0;
        assign nbr_dist[r][k][DIR_UP]    = '0;
        assign nbr_odd[r][k][DIR_UP]     = 1'b0;
        assign nbr_sp[r][k][DIR_UP]      = 1'b0;
        assign nbr_child[r][k][DIR_UP]   = 1'b0;
        assign full[r][k][DIR_UP]        = owned_full[r][k][DIR_UP];
        assign edge_enable[r][k][DIR_UP] = up_boundary_r;
      end else begin : g_up_row
        assign nbr_label[r][k][DIR_UP]   = label[r-1][k];
        assign nbr_dist[r][k][DIR_UP]    = distance[r-1][k];
        assign nbr_odd[r][k][DIR_UP]     = odd[r-1][k];
        assign nbr_sp[r][k][DIR_UP]      = sp[r-1][k];
        assign nbr_child[r][k][DIR_UP]   = parent[r-1][k][DIR_DOWN] && row_active_r[r];
        assign full[r][k][DIR_UP]        = owned_full[r-1][k][DIR_DOWN] && row_active_r[r];
        assign edge_enable[r][k][DIR_UP] = 1'b0;
      end

      // Down, to the row above or to the boundary from the session's last row
      // An unloaded row starts at the boundary's key and never changes, so the last loaded row
      // reads the boundary from it without a select in the flood path.
      if (r == WR - 1) begin : g_down_boundary
        assign nbr_label[r][k][DIR_DOWN] = '0;
        assign nbr_dist[r][k][DIR_DOWN]  = '0;
        assign nbr_odd[r][k][DIR_DOWN]   = 1'b0;
        assign nbr_sp[r][k][DIR_DOWN]    = 1'b0;
        assign nbr_child[r][k][DIR_DOWN] = 1'b0;
      end else begin : g_down_row
        assign nbr_label[r][k][DIR_DOWN] = label[r+1][k];
        assign nbr_dist[r][k][DIR_DOWN]  = distance[r+1][k];
        assign nbr_odd[r][k][DIR_DOWN]   = odd[r+1][k];
        assign nbr_sp[r][k][DIR_DOWN]    = sp[r+1][k];
        assign nbr_child[r][k][DIR_DOWN] = parent[r+1][k][DIR_UP];
      end
      assign full[r][k][DIR_DOWN]        = owned_full[r][k][DIR_DOWN];
      assign edge_enable[r][k][DIR_DOWN] = down_row_r[r] || down_boundary_r[r];

      assign defect[r][k]                = det_r[r][k];

      etq_dec_pe #(
          .KEY_W(KEY_W)
      ) u_pe (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_id         (row_active_r[r] ? KEY_W'(1 + r * N_STAB + k) : '0),
          .i_owned      (OWNED),
          .i_clear      (row_clear_r[r]),
          .i_flood      (row_flood_r[r]),
          .i_parity     (row_parity_r[r]),
          .i_grow       (row_grow_r[r]),
          .i_defect     (defect[r][k]),
          .i_edge_enable(edge_enable[r][k]),
          .i_full       (full[r][k]),
          .i_nbr_label  (nbr_label[r][k]),
          .i_nbr_dist   (nbr_dist[r][k]),
          .i_nbr_odd    (nbr_odd[r][k]),
          .i_nbr_sp     (nbr_sp[r][k]),
          .i_nbr_child  (nbr_child[r][k]),
          .o_label      (label[r][k]),
          .o_dist       (distance[r][k]),
          .o_full       (owned_full[r][k]),
          .o_parent     (parent[r][k]),
          .o_sp         (sp[r][k]),
          .o_odd        (odd[r][k]),
          .o_change     (change[r][k]),
          .o_correction (correction[r][k])
      );
    end
  end

  // Reduce changes and odd clusters, a row per stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_change_r <= '0;
      row_odd_r    <= '0;
      any_change_r <= 1'b0;
      any_odd_r    <= 1'b0;
    end else begin
      for (int r = 0; r < WR; r++) begin
        row_change_r[r] <= |change[r];
        row_odd_r[r]    <= |odd[r];
      end
      any_change_r <= |row_change_r;
      any_odd_r    <= |row_odd_r;
    end
  end

  // Data qubit of each space edge
  for (genvar k = 0; k < N_STAB; k++) begin : g_edge_qubit
    for (genvar d = 0; d < N_SPACE_DIRS; d++) begin : g_dir
      localparam int QUBIT = stab_data(D, STAB_TYPE, k, d);
      for (genvar q = 0; q < N_DATA; q++) begin : g_qubit
        assign edge_qubit[k][d][q] = (q == QUBIT);
      end
    end
  end

  // Collect the flips of each committed row and the toggles across the commit line
  always_comb begin
    for (int r = 0; r < WR; r++) begin
      row_flip_nxt[r] = '0;
      for (int k = 0; k < N_STAB; k++) begin
        for (int d = 0; d < N_SPACE_DIRS; d++) begin
          row_flip_nxt[r] = row_flip_nxt[r] ^ (edge_qubit[k][d] & {N_DATA{correction[r][k][d]}});
        end
      end
      if (!commit_mask_r[r]) begin
        row_flip_nxt[r] = '0;
      end
    end
    for (int k = 0; k < N_STAB; k++) begin
      toggle_nxt[k] = correction[D][k][DIR_UP] ^ correction[D-1][k][DIR_DOWN];
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase == PHASE_PEEL) begin
      row_flip_r <= row_flip_nxt;
      toggle_r   <= toggle_nxt;
    end
  end

  always_comb begin
    flips = '0;
    for (int r = 0; r < WR; r++) begin
      flips = flips ^ row_flip_r[r];
    end
    if (overrun) begin
      flips = '0;
    end
  end

  // Capture the commit as the window slides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_flips_r   <= '0;
      commit_rows_r    <= '0;
      commit_last_r    <= 1'b0;
      commit_overrun_r <= 1'b0;
    end else if (slide) begin
      commit_flips_r   <= flips;
      commit_rows_r    <= commit_rows;
      commit_last_r    <= last_loaded_r;
      commit_overrun_r <= overrun;
    end
  end

  assign o_commit_valid   = commit_valid;
  assign o_commit_flips   = commit_flips_r;
  assign o_commit_rows    = commit_rows_r;
  assign o_commit_last    = commit_last_r;
  assign o_commit_overrun = commit_overrun_r;

  // The row copies follow the controller's phase
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_clear_r == {WR{phase == PHASE_IDLE}} && row_flood_r == {WR{phase == PHASE_FLOOD}} &&
      row_parity_r == {WR{phase == PHASE_PARITY}} && row_grow_r == {WR{phase == PHASE_GROW}});

  // Rows are offered until taken, except at START, which clears the FIFO and the window
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    i_rst_n && i_row_valid && !o_row_ready && !i_session_start |=> i_row_valid && $stable(
      i_row_defects
  ) && $stable(
      i_row_last
  ));

  // The window never holds more than its rows, and rows load only while idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_r <= ROWS_FULL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_take |-> phase == PHASE_IDLE);

  // Rows above the loaded ones hold no defects
  for (genvar r = 0; r < WR; r++) begin : g_row_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ROWS_W'(r) >= rows_r |-> det_r[r] == '0);
  end

  // A sliding decode holds the full window
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decode_start |-> last_loaded_r || rows_r == ROWS_FULL);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slide && !last_loaded_r |-> rows_r == ROWS_FULL);

  // Commit fields held with the valid
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_session_start)
    i_rst_n && o_commit_valid && !i_commit_ready |=> $stable(
      o_commit_flips
  ) && $stable(
      o_commit_rows
  ) && $stable(
      o_commit_last
  ) && $stable(
      o_commit_overrun
  ));

endmodule
