// Decoder event count

module etq_dec_count #(
    parameter int N_IN  = 8,
    parameter int IN_W  = 1,
    parameter int OUT_W = 10
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [ N_IN-1:0][IN_W-1:0] i_values,
    output logic [OUT_W-1:0]           o_sum
);

  localparam int GROUP = 8;
  localparam int N_GROUPS = (N_IN + GROUP - 1) / GROUP;

  // Add up a group as a balanced tree
  function automatic logic [OUT_W-1:0] group_sum(input logic [GROUP-1:0][OUT_W-1:0] values);
    for (int step = 1; step < GROUP; step = step * 2) begin
      for (int i = 0; i + step < GROUP; i = i + 2 * step) values[i] = values[i] + values[i+step];
    end
    return values[0];
  endfunction

  function automatic logic [OUT_W-1:0] total_sum(input logic [N_GROUPS-1:0][OUT_W-1:0] values);
    for (int step = 1; step < N_GROUPS; step = step * 2) begin
      for (int i = 0; i + step < N_GROUPS; i = i + 2 * step) values[i] = values[i] + values[i+step];
    end
    return values[0];
  endfunction

  logic [N_GROUPS-1:0][OUT_W-1:0] group_r;

  // Sum each group of inputs
  for (genvar g = 0; g < N_GROUPS; g++) begin : g_group
    logic [GROUP-1:0][OUT_W-1:0] values;

    for (genvar i = 0; i < GROUP; i++) begin : g_value
      if (g * GROUP + i < N_IN) begin : g_used
        assign values[i] = OUT_W'(i_values[g*GROUP+i]);
      end else begin : g_pad
        assign values[i] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) group_r[g] <= '0;
      else group_r[g] <= group_sum(values);
    end
  end

  // Sum the groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_sum <= '0;
    else o_sum <= total_sum(group_r);
  end

  // Sum width holds every input at its largest
  localparam longint MAX_SUM = longint'(N_IN) * ((longint'(1) << IN_W) - 1);

  if (MAX_SUM >= (longint'(1) << OUT_W)) begin : g_width_check
    $error("event count is too narrow for its inputs");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) longint'(o_sum) <= MAX_SUM);

endmodule
