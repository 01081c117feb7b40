module ysr_isqrt #(
    parameter int unsigned InW = 36,
    parameter int unsigned TagW = 6,
    localparam int unsigned RootW = InW / 2,
    localparam int unsigned ResidueW = RootW + 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [     InW-1:0] in_value,
    input  logic        [    TagW-1:0] in_tag,
    output logic                       out_valid,
    output logic        [   RootW-1:0] out_root,
    output logic signed [ResidueW-1:0] out_residue,
    output logic        [    TagW-1:0] out_tag
);

  localparam int unsigned RemW = RootW + 2;

  logic             valid  [RootW+1];
  logic [  InW-1:0] operand[RootW+1];
  logic [RootW-1:0] root   [RootW+1];
  logic [ RemW-1:0] rem    [RootW+1];
  logic [ TagW-1:0] tag    [RootW+1];

  assign valid[0] = in_valid;
  assign operand[0] = in_value;
  assign root[0] = '0;
  assign rem[0] = '0;
  assign tag[0] = in_tag;

  // one result bit per stage
  for (genvar stage = 0; stage < RootW; stage++) begin : g_stage
    logic [RemW+1:0] widened;
    logic [RemW+1:0] trial;
    logic            fits;

    assign widened = {rem[stage], operand[stage][InW-1-:2]};
    assign trial = (RemW + 2)'({root[stage], 2'b01});
    assign fits = widened >= trial;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid[stage+1] <= 1'b0;
      end else begin
        valid[stage+1] <= valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      operand[stage+1] <= operand[stage] << 2;
      tag[stage+1] <= tag[stage];
      root[stage+1] <= {root[stage][RootW-2:0], fits};
      rem[stage+1] <= fits ? RemW'(widened - trial) : RemW'(widened);
    end
  end

  // round half up and the residue against the rounded root
  logic round_up;

  assign round_up = rem[RootW] > RemW'(root[RootW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid[RootW];
    end
  end

  always_ff @(posedge clk) begin
    out_tag <= tag[RootW];
    out_root <= root[RootW] + RootW'(round_up);
    out_residue <= round_up ? ResidueW'(rem[RootW]) - ResidueW'({root[RootW], 1'b1}) :
        ResidueW'(rem[RootW]);
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_residue <= $signed(
      ResidueW'(out_root)
  ))
  else $error("root below the rounded root");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_residue > -$signed(
      ResidueW'(out_root)
  ))
  else $error("root above the rounded root");

endmodule
