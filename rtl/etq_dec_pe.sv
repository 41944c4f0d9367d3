// Decoder processing element

module etq_dec_pe
  import etq_dec_pkg::*;
#(
    parameter int KEY_W = 9
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Constant by position, so that every element shares one module
    input  logic [ KEY_W-1:0]            i_id,
    input  logic [N_DIRS-1:0]            i_owned,
    // Phase, one bit each
    input  logic                         i_clear,
    input  logic                         i_flood,
    input  logic                         i_parity,
    input  logic                         i_grow,
    input  logic                         i_defect,
    // Owned edges present in this decode
    input  logic [N_DIRS-1:0]            i_edge_enable,
    // Fully grown edges, owned ones included
    input  logic [N_DIRS-1:0]            i_full,
    // Far ends, the boundary reading label 0 and distance 0
    input  logic [N_DIRS-1:0][KEY_W-1:0] i_nbr_label,
    input  logic [N_DIRS-1:0][KEY_W-1:0] i_nbr_dist,
    input  logic [N_DIRS-1:0]            i_nbr_odd,
    input  logic [N_DIRS-1:0]            i_nbr_sp,
    input  logic [N_DIRS-1:0]            i_nbr_child,
    output logic [ KEY_W-1:0]            o_label,
    output logic [ KEY_W-1:0]            o_dist,
    output logic [N_DIRS-1:0]            o_full,
    output logic [N_DIRS-1:0]            o_parent,
    output logic                         o_sp,
    output logic                         o_odd,
    output logic                         o_change,
    output logic [N_DIRS-1:0]            o_correction
);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [GROWTH_W-1:0] growth_t;

  // Vertex state
  key_t                             label_r;
  key_t                             label_nxt;
  key_t                             dist_r;
  key_t                             dist_nxt;
  logic    [N_DIRS-1:0]             parent_r;
  logic    [N_DIRS-1:0]             parent_nxt;
  logic                             sp_r;
  logic                             sp_nxt;
  logic                             odd_r;
  logic                             odd_nxt;
  growth_t [N_DIRS-1:0]             growth_r;
  growth_t [N_DIRS-1:0]             growth_nxt;
  logic                             change_r;
  logic                             change_nxt;

  // Flood compare
  logic    [N_DIRS-1:0]             candidate;
  logic    [N_DIRS-1:0][N_DIRS-1:0] not_above;
  logic    [N_DIRS-1:0][N_DIRS-1:0] beats;
  logic    [N_DIRS-1:0]             winner;
  logic    [N_DIRS-1:0]             start_first;
  key_t    [N_DIRS-1:0]             dist_step;
  key_t                             least_label;
  key_t                             least_dist_step;
  logic                             start_wins;

  // Tree and parity
  key_t                             dist_below;
  logic    [N_DIRS-1:0]             key_match;
  logic    [N_DIRS-1:0]             parent_match;
  logic                             key_change;
  logic                             child_parity;
  logic                             parent_odd;

  // Compare every pair of neighbour keys at once, so that the least of six takes one compare
  // delay instead of a tree of three. Ties go to the lower direction.
  always_comb begin
    for (int i = 0; i < N_DIRS; i++) begin
      candidate[i]   = i_full[i];
      dist_step[i]   = i_nbr_dist[i] + key_t'(1);
      start_first[i] = i_id <= i_nbr_label[i];
    end
    for (int i = 0; i < N_DIRS; i++) begin
      for (int j = 0; j < N_DIRS; j++) begin
        not_above[i][j] = 1'b1;
        if (i < j) begin
          not_above[i][j] = (i_nbr_label[i] < i_nbr_label[j]) ||
              ((i_nbr_label[i] == i_nbr_label[j]) && (i_nbr_dist[i] <= i_nbr_dist[j]));
        end
      end
    end
    for (int i = 0; i < N_DIRS; i++) begin
      for (int j = 0; j < N_DIRS; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b1;
        end else if (i < j) begin
          beats[i][j] = !candidate[j] || not_above[i][j];
        end else begin
          beats[i][j] = !candidate[j] || !not_above[j][i];
        end
      end
      winner[i] = candidate[i] && (&beats[i]);
    end
  end

  // Take the least key, or the start value when it is not above it
  always_comb begin
    least_label     = '0;
    least_dist_step = '0;
    for (int i = 0; i < N_DIRS; i++) begin
      least_label     = least_label | (i_nbr_label[i] & {KEY_W{winner[i]}});
      least_dist_step = least_dist_step | (dist_step[i] & {KEY_W{winner[i]}});
    end
    start_wins = !(|candidate) || (|(winner & start_first));
    label_nxt  = label_r;
    dist_nxt   = dist_r;
    if (i_flood) begin
      label_nxt = start_wins ? i_id : least_label;
      dist_nxt  = start_wins ? '0 : least_dist_step;
    end
  end

  // Pick the parent, the first direction to the same label one step nearer the root
  always_comb begin
    dist_below = dist_r - key_t'(1);
    for (int d = 0; d < N_DIRS; d++) begin
      key_match[d] = (dist_r != '0) && (i_nbr_label[d] == label_r) && (i_nbr_dist[d] == dist_below);
      parent_match[d] = i_full[d] && key_match[d];
    end
    parent_nxt = '0;
    for (int d = N_DIRS - 1; d >= 0; d--) begin
      if (parent_match[d]) begin
        parent_nxt = '0;
        parent_nxt[d] = 1'b1;
      end
    end
  end

  // Fold subtree parity up and copy the root's odd bit down
  always_comb begin
    child_parity = ^(i_nbr_child & i_nbr_sp);
    parent_odd   = |(parent_r & i_nbr_odd);
    sp_nxt       = sp_r;
    odd_nxt      = odd_r;
    if (i_parity) begin
      sp_nxt  = i_defect ^ child_parity;
      odd_nxt = (parent_r == '0) ? sp_r : parent_odd;
    end
  end

  // Grow owned edges by the odd bits of both ends
  always_comb begin
    for (int d = 0; d < N_DIRS; d++) begin
      growth_nxt[d] = growth_r[d];
      if (i_owned[d] && i_grow && i_edge_enable[d] && growth_r[d] != GROWTH_FULL) begin
        case ({
          odd_r, i_nbr_odd[d]
        })
          2'b00:   growth_nxt[d] = growth_r[d];
          2'b11:   growth_nxt[d] = GROWTH_FULL;
          default: growth_nxt[d] = growth_r[d] + growth_t'(1);
        endcase
      end
      if (!i_owned[d]) begin
        growth_nxt[d] = '0;
      end
    end
  end

  // Report a change in any register of the running phase
  // The flood's key change is taken from the compares beside the least-key select rather than
  // from its result, which keeps the 18-bit compare off the end of the critical path.
  always_comb begin
    key_change = start_wins ? ((label_r != i_id) || (dist_r != '0)) : !(|(winner & key_match));
    change_nxt = 1'b0;
    if (i_flood) begin
      change_nxt = key_change || (parent_nxt != parent_r);
    end
    if (i_parity) begin
      change_nxt = (sp_nxt != sp_r) || (odd_nxt != odd_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      label_r  <= i_id;
      dist_r   <= '0;
      parent_r <= '0;
      sp_r     <= 1'b0;
      odd_r    <= 1'b0;
      growth_r <= '0;
      change_r <= 1'b0;
    end else begin
      label_r  <= label_nxt;
      dist_r   <= dist_nxt;
      parent_r <= parent_nxt;
      sp_r     <= sp_nxt;
      odd_r    <= odd_nxt;
      growth_r <= growth_nxt;
      change_r <= change_nxt;
    end
  end

  // Outputs
  always_comb begin
    for (int d = 0; d < N_DIRS; d++) begin
      o_full[d] = i_owned[d] && (growth_r[d] == GROWTH_FULL);
    end
  end

  assign o_label      = label_r;
  assign o_dist       = dist_r;
  assign o_parent     = parent_r;
  assign o_sp         = sp_r;
  assign o_odd        = odd_r;
  assign o_change     = change_r;
  assign o_correction = parent_r & {N_DIRS{sp_r}};

  // Growth saturates at full
  for (genvar d = 0; d < N_DIRS; d++) begin : g_growth_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) growth_r[d] <= GROWTH_FULL);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_owned[d] |-> growth_r[d] == '0);
  end

  // At most one parent, over a fully grown edge, and none at a root
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(parent_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parent_r != '0 |-> dist_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_parity |-> (parent_r & ~i_full) == '0);

  // The flood's change flag is exactly a change of its registers
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flood |-> change_nxt == ((label_nxt != label_r) || (dist_nxt != dist_r) ||
      (parent_nxt != parent_r)));

  // Growth changes only in the grow phase, keys only in the flood
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_grow && !i_clear |=> $stable(
      growth_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_flood && !i_clear |=> $stable(
      label_r
  ) && $stable(
      dist_r
  ));

endmodule
