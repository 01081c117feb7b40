module ysr_min_tree #(
    parameter  int unsigned Count  = 8,
    parameter  int unsigned Width  = 48,
    localparam int unsigned Levels = (Count > 1) ? $clog2(Count) : 1,
    localparam int unsigned Leaves = 2 ** Levels,
    localparam int unsigned IndexW = Levels
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ Count-1:0] in_valid,
    input  logic [ Width-1:0] in_value [Count],
    output logic              out_valid,
    output logic [ Width-1:0] out_value,
    output logic [IndexW-1:0] out_index
);

  logic              node_valid[Levels+1][Leaves];
  logic [ Width-1:0] node_value[Levels+1][Leaves];
  logic [IndexW-1:0] node_index[Levels+1][Leaves];

  // leaves
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < Count) begin : g_used
      assign node_valid[0][leaf] = in_valid[leaf];
      assign node_value[0][leaf] = in_value[leaf];
    end else begin : g_pad
      assign node_valid[0][leaf] = 1'b0;
      assign node_value[0][leaf] = '0;
    end
    assign node_index[0][leaf] = IndexW'(leaf);
  end

  // one comparison level per stage, the lower index wins a tie
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> (level + 1);
    for (genvar node = 0; node < Nodes; node++) begin : g_node
      logic take_right;
      assign take_right = node_valid[level][2*node+1] &&
          (!node_valid[level][2*node] || node_value[level][2*node+1] < node_value[level][2*node]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          node_valid[level+1][node] <= 1'b0;
        end else begin
          node_valid[level+1][node] <= node_valid[level][2*node] || node_valid[level][2*node+1];
        end
      end

      always_ff @(posedge clk) begin
        node_value[level+1][node] <= take_right ? node_value[level][2*node+1] : node_value[level][2*node];
        node_index[level+1][node] <= take_right ? node_index[level][2*node+1] : node_index[level][2*node];
      end
    end
    for (genvar node = Nodes; node < Leaves; node++) begin : g_unused
      assign node_valid[level+1][node] = 1'b0;
      assign node_value[level+1][node] = '0;
      assign node_index[level+1][node] = '0;
    end
  end

  assign out_valid = node_valid[Levels][0];
  assign out_value = node_value[Levels][0];
  assign out_index = node_index[Levels][0];

endmodule
