module ysr_bf_datapath
  import ysr_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg,
    localparam int unsigned Lanes = Cfg.num_channels
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tag_valid,
    input  pixel_tag_t             tag,
    input  lane_ctl_t  [Lanes-1:0] lane_ctl,
    input  iq16_t      [Lanes-1:0] rd_even,
    input  iq16_t      [Lanes-1:0] rd_odd,
    output logic                   out_valid,
    output pixel_tag_t             out_tag,
    output iq_tree_t               out_sum
);

  localparam int unsigned LaneLatency = 10;
  localparam int unsigned TreeLevels = $clog2(Lanes);
  localparam int unsigned TreeOutW = LaneSumW + TreeLevels;
  localparam int unsigned Latency = LaneLatency + TreeLevels + 1;

  // lanes
  logic signed [LaneSumW-1:0] lane_i[Lanes];
  logic signed [LaneSumW-1:0] lane_q[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ysr_bf_lane u_lane (
        .clk(clk),
        .ctl(lane_ctl[lane]),
        .sample_even(rd_even[lane]),
        .sample_odd(rd_odd[lane]),
        .out_i(lane_i[lane]),
        .out_q(lane_q[lane])
    );
  end

  // adder trees
  logic signed [TreeOutW-1:0] tree_i;
  logic signed [TreeOutW-1:0] tree_q;

  ysr_adder_tree #(
      .Inputs(Lanes),
      .InW(LaneSumW)
  ) u_tree_i (
      .clk(clk),
      .operand(lane_i),
      .sum(tree_i)
  );

  ysr_adder_tree #(
      .Inputs(Lanes),
      .InW(LaneSumW)
  ) u_tree_q (
      .clk(clk),
      .operand(lane_q),
      .sum(tree_q)
  );

  // tag delay line
  logic [Latency-2:0] valid_line;
  pixel_tag_t tag_line[Latency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[Latency-3:0], tag_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_line[0] <= tag;
    for (int stage = 1; stage < Latency - 1; stage++) begin
      tag_line[stage] <= tag_line[stage-1];
    end
  end

  // output, zero on idle tags
  logic pixel_s;

  assign pixel_s = valid_line[Latency-2] && !tag_line[Latency-2].idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_line[Latency-2];
    end
  end

  always_ff @(posedge clk) begin
    out_tag   <= tag_line[Latency-2];
    out_sum.i <= pixel_s ? TreeSumW'(tree_i) : '0;
    out_sum.q <= pixel_s ? TreeSumW'(tree_q) : '0;
  end

`ifndef SYNTHESIS
  initial begin
    latency_within_budget :
    assert (Latency <= BfPipeMax)
    else $fatal(1, "ysr_bf_datapath: latency %0d above %0d", Latency, BfPipeMax);
    tree_fits :
    assert (TreeOutW <= TreeSumW)
    else $fatal(1, "ysr_bf_datapath: %0d lanes overflow the tree sum", Lanes);
  end

  idle_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_tag.idle |-> out_sum == '0)
  else $error("ysr_bf_datapath: idle tag with nonzero data");
`endif

endmodule
