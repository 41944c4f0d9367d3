// Saturating count step

module etq_sat_count #(
    parameter int COUNT_W = 32,
    parameter int STEP_W  = 8
) (
    input  logic [COUNT_W-1:0] i_count,
    input  logic [ STEP_W-1:0] i_step,
    input  logic               i_clear,
    output logic [COUNT_W-1:0] o_count
);

  localparam int HIGH_W = COUNT_W - STEP_W;

  logic [   STEP_W:0] low_sum;
  logic [ HIGH_W-1:0] high;
  logic [ HIGH_W-1:0] high_next;
  logic               overflow;
  logic [COUNT_W-1:0] sum;

  // Add the step as a short low sum and a high part incremented ahead of its carry. Only
  // all-ones high bits can overflow, so saturation waits for no full-width carry. A clear wins
  // over the step of the same cycle.
  assign low_sum = {1'b0, i_count[STEP_W-1:0]} + {1'b0, i_step};
  assign high = i_count[COUNT_W-1:STEP_W];
  assign high_next = high + HIGH_W'(1);
  assign overflow = &high && low_sum[STEP_W];
  assign sum = {low_sum[STEP_W] ? high_next : high, low_sum[STEP_W-1:0]};
  assign o_count = (sum | {COUNT_W{overflow}}) & ~{COUNT_W{i_clear}};

  // Low part narrower than the count
  if (STEP_W >= COUNT_W) begin : g_width_check
    $error("count step is not narrower than the count");
  end

endmodule
