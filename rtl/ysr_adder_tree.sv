module ysr_adder_tree #(
    parameter int unsigned Inputs = 128,
    parameter int unsigned InW = 21,
    localparam int unsigned Levels = $clog2(Inputs),
    localparam int unsigned OutW = InW + Levels
) (
    input  logic                   clk,
    input  logic signed [ InW-1:0] operand[Inputs],
    output logic signed [OutW-1:0] sum
);

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Nodes = Inputs >> (level + 1);
    localparam int unsigned NodeW = InW + level + 1;

    logic signed [NodeW-1:0] node[Nodes];

    for (genvar k = 0; k < Nodes; k++) begin : g_node
      if (level == 0) begin : g_leaf
        always_ff @(posedge clk) begin
          node[k] <= NodeW'(operand[2*k]) + NodeW'(operand[2*k+1]);
        end
      end else begin : g_inner
        always_ff @(posedge clk) begin
          node[k] <= NodeW'(g_level[level-1].node[2*k]) + NodeW'(g_level[level-1].node[2*k+1]);
        end
      end
    end
  end

  assign sum = g_level[Levels-1].node[0];

`ifndef SYNTHESIS
  initial begin
    inputs_power_of_two :
    assert (Inputs >= 2 && (1 << Levels) == Inputs)
    else $fatal(1, "ysr_adder_tree: %0d inputs is not a power of two", Inputs);
  end
`endif

endmodule
