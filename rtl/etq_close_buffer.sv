// Close buffer, one tone

module etq_close_buffer
  import etq_pkg::*;
#(
    parameter int DEPTH = 12
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  etq_result_t [SAMPLES_PER_WORD-1:0] i_close,
    output etq_result_t                        o_close,
    output logic                               o_last
);

  // A tone closes at most k + 9 windows in k words, so with one close taken per cycle no
  // more than ten wait in the cells at once.
  localparam int BURST_EXCESS = 9;
  localparam int BACKLOG_MAX = BURST_EXCESS + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + SAMPLES_PER_WORD + 1);
  localparam int RANK_W = $clog2(SAMPLES_PER_WORD + 1);

  if (DEPTH < BACKLOG_MAX) begin : g_depth_check
    $error("close buffer is shallower than the longest backlog");
  end

  typedef struct packed {
    logic                    last;
    logic [TAG_W-1:0]        word;
    logic [OFFSET_W-1:0]     offset;
    logic [SEQ_W-1:0]        seq;
    logic                    truncated;
    logic                    aborted;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } entry_t;

  // Step a pointer around the cells
  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer,
                                               input logic [RANK_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(pointer) + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(DEPTH)) sum = sum - (PTR_W + 1)'(DEPTH);
    return sum[PTR_W-1:0];
  endfunction

  // Turn a one-hot mark on by one cell
  function automatic logic [DEPTH-1:0] step_mark(input logic [DEPTH-1:0] mark);
    return {mark[DEPTH-2:0], mark[DEPTH-1]};
  endfunction

  entry_t [           DEPTH-1:0]            cell_r;
  entry_t [        2**PTR_W-1:0]            cell_all;
  entry_t [SAMPLES_PER_WORD-1:0]            incoming;
  logic   [SAMPLES_PER_WORD-1:0]            close_valid;
  logic   [SAMPLES_PER_WORD-1:0]            close_last;

  // Landing stage
  entry_t [SAMPLES_PER_WORD-1:0]            landing_r;
  logic   [SAMPLES_PER_WORD-1:0]            landing_valid_r;
  logic   [SAMPLES_PER_WORD-1:0][DEPTH-1:0] place;
  logic   [SAMPLES_PER_WORD-1:0][DEPTH-1:0] place_r;
  logic   [           DEPTH-1:0]            mark;
  logic   [          RANK_W-1:0]            arrivals;

  // Cells
  logic   [           PTR_W-1:0]            head_r;
  logic   [           PTR_W-1:0]            tail_r;
  logic   [           DEPTH-1:0]            tail_mark_r;
  logic   [           DEPTH-1:0]            tail_mark_nxt;
  logic   [         COUNT_W-1:0]            count_r;
  logic   [         COUNT_W-1:0]            count_nxt;
  logic                                     pop;
  entry_t                                   out_r;
  logic                                     out_valid_r;

  // Mark the word's last close
  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      close_valid[k] = i_close[k].valid;
    end
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      close_last[k] = close_valid[k] && ((close_valid >> (k + 1)) == '0);
    end
  end

  always_comb begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      incoming[k].last = close_last[k];
      incoming[k].word = i_close[k].word;
      incoming[k].offset = i_close[k].offset;
      incoming[k].seq = i_close[k].seq;
      incoming[k].truncated = i_close[k].truncated;
      incoming[k].aborted = i_close[k].aborted;
      incoming[k].i = i_close[k].i;
      incoming[k].q = i_close[k].q;
    end
  end

  // Find the tail after the landed word, then the cell of each arriving close after it. The
  // places are one-hot marks stepped on by each valid close below, and are registered with the
  // word, so that the cells are written from registers alone. Placing and writing in one cycle
  // missed the clock.
  always_comb begin
    mark = tail_mark_r;
    arrivals = '0;
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      if (landing_valid_r[k]) mark = step_mark(mark);
      arrivals = arrivals + RANK_W'(landing_valid_r[k]);
    end
    tail_mark_nxt = mark;
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      place[k] = mark;
      if (close_valid[k]) mark = step_mark(mark);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) landing_valid_r <= '0;
    else landing_valid_r <= close_valid;
  end

  always_ff @(posedge i_clk) begin
    landing_r <= incoming;
    place_r   <= place;
  end

  // Write each landed close into its cell
  for (genvar c = 0; c < DEPTH; c++) begin : g_cell
    logic   [SAMPLES_PER_WORD-1:0] select;
    entry_t                        chosen;

    always_comb begin
      chosen = '0;
      for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
        select[k] = landing_valid_r[k] && place_r[k][c];
        chosen = chosen | ({$bits(entry_t) {select[k]}} & landing_r[k]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (|select) cell_r[c] <= chosen;
    end
  end

  // Take the oldest close each cycle
  assign pop = count_r != '0;
  assign count_nxt = count_r - COUNT_W'(pop) + COUNT_W'(arrivals);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      tail_mark_r <= DEPTH'(1);
      count_r     <= '0;
      out_valid_r <= 1'b0;
    end else begin
      head_r      <= advance(head_r, RANK_W'(pop));
      tail_r      <= advance(tail_r, arrivals);
      tail_mark_r <= tail_mark_nxt;
      count_r     <= count_nxt;
      out_valid_r <= pop;
    end
  end

  always_comb begin
    cell_all = '0;
    cell_all[DEPTH-1:0] = cell_r;
  end

  always_ff @(posedge i_clk) begin
    if (pop) out_r <= cell_all[head_r];
  end

  always_comb begin
    o_close           = '0;
    o_close.valid     = out_valid_r;
    o_close.word      = out_r.word;
    o_close.offset    = out_r.offset;
    o_close.seq       = out_r.seq;
    o_close.truncated = out_r.truncated;
    o_close.aborted   = out_r.aborted;
    o_close.i         = out_r.i;
    o_close.q         = out_r.q;
  end

  assign o_last = out_valid_r && out_r.last;

  // Never overflows
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= COUNT_W'(DEPTH));

  // Empty when a run starts
  a_empty_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> count_r == '0 && landing_valid_r == '0);

  // The mark follows the tail
  a_tail_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_mark_r == DEPTH'(1) << tail_r);

  // Pointers agree with the count
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(head_r) + int'(count_r) - int'(tail_r)) inside {0, DEPTH});

  // Closes of one word arrive in ascending offset
  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_close_check
    a_close_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_close[k].valid |-> i_close[k].offset == OFFSET_W'(k));
  end

endmodule
