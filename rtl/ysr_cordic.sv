module ysr_cordic #(
    parameter int unsigned Width = 40,
    parameter type tag_t = logic,
    localparam int unsigned OutW = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,

    input logic                    in_valid,
    input logic signed [Width-1:0] in_re,
    input logic signed [Width-1:0] in_im,
    input tag_t                    in_tag,

    output logic                   out_valid,
    output logic signed [OutW-1:0] out_phase,
    output tag_t                   out_tag
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned KeepW = 21;
  localparam int unsigned GuardW = 2;
  localparam int unsigned PathW = KeepW + GuardW + 2;
  localparam int unsigned AngleFracW = 6;
  localparam int unsigned AngleW = OutW + AngleFracW;
  localparam int unsigned CountW = $clog2(Width);

  typedef logic signed [PathW-1:0] path_t;
  typedef logic [AngleW-1:0] angle_t;

  // atan(2^-i) in units of pi / 2^21, rounded
  localparam angle_t ArcTable[Iterations] = '{
      22'd524288,
      22'd309505,
      22'd163534,
      22'd83012,
      22'd41667,
      22'd20854,
      22'd10430,
      22'd5215,
      22'd2608,
      22'd1304,
      22'd652,
      22'd326,
      22'd163,
      22'd81,
      22'd41,
      22'd20
  };

  localparam angle_t HalfTurn = angle_t'(1) << (AngleW - 1);

  // stage 1: common count of redundant sign bits
  logic [ Width-1:0] magnitude_bits;
  logic [CountW-1:0] lead_count;

  assign magnitude_bits = (in_re ^ {Width{in_re[Width-1]}}) | (in_im ^ {Width{in_im[Width-1]}});

  always_comb begin
    lead_count = CountW'(Width - 1);
    for (int b = 0; b < Width - 1; b++) begin
      if (magnitude_bits[b]) begin
        lead_count = CountW'(Width - 2 - b);
      end
    end
  end

  logic                     s1_valid;
  logic                     s1_zero;
  logic signed [ Width-1:0] s1_re;
  logic signed [ Width-1:0] s1_im;
  logic        [CountW-1:0] s1_count;
  tag_t                     s1_tag;

  always_ff @(posedge clk) begin
    s1_zero  <= (in_re == '0) && (in_im == '0);
    s1_re    <= in_re;
    s1_im    <= in_im;
    s1_count <= lead_count;
    s1_tag   <= in_tag;
  end

  // stage 2: normalize and keep the top bits
  logic  [Width-1:0] shifted_re;
  logic  [Width-1:0] shifted_im;
  logic              s2_valid;
  logic              s2_zero;
  path_t             s2_x;
  path_t             s2_y;
  tag_t              s2_tag;

  assign shifted_re = s1_re << s1_count;
  assign shifted_im = s1_im << s1_count;

  always_ff @(posedge clk) begin
    s2_zero <= s1_zero;
    s2_x    <= path_t'($signed({shifted_re[Width-1-:KeepW], GuardW'(0)}));
    s2_y    <= path_t'($signed({shifted_im[Width-1-:KeepW], GuardW'(0)}));
    s2_tag  <= s1_tag;
  end

  // stage 3: fold the left half plane onto the right one
  logic   fold_valid;
  logic   fold_zero;
  path_t  fold_x;
  path_t  fold_y;
  angle_t fold_z;
  tag_t   fold_tag;

  always_ff @(posedge clk) begin
    fold_zero <= s2_zero;
    fold_tag  <= s2_tag;
    if (s2_x < 0) begin
      fold_x <= -s2_x;
      fold_y <= -s2_y;
      fold_z <= HalfTurn;
    end else begin
      fold_x <= s2_x;
      fold_y <= s2_y;
      fold_z <= '0;
    end
  end

  // vectoring iterations
  logic   step_valid[Iterations+1];
  logic   step_zero [Iterations+1];
  path_t  step_x    [Iterations+1];
  path_t  step_y    [Iterations+1];
  angle_t step_z    [Iterations+1];
  tag_t   step_tag  [Iterations+1];

  assign step_valid[0] = fold_valid;
  assign step_zero[0]  = fold_zero;
  assign step_x[0]     = fold_x;
  assign step_y[0]     = fold_y;
  assign step_z[0]     = fold_z;
  assign step_tag[0]   = fold_tag;

  for (genvar i = 0; i < Iterations; i++) begin : g_step
    always_ff @(posedge clk) begin
      step_zero[i+1] <= step_zero[i];
      step_tag[i+1]  <= step_tag[i];
      if (!step_y[i][PathW-1]) begin
        step_x[i+1] <= step_x[i] + (step_y[i] >>> i);
        step_y[i+1] <= step_y[i] - (step_x[i] >>> i);
        step_z[i+1] <= step_z[i] + ArcTable[i];
      end else begin
        step_x[i+1] <= step_x[i] - (step_y[i] >>> i);
        step_y[i+1] <= step_y[i] + (step_x[i] >>> i);
        step_z[i+1] <= step_z[i] - ArcTable[i];
      end
    end
  end

  // round to the output step
  logic [OutW-1:0] rounded;

  assign rounded = step_z[Iterations][AngleW-1-:OutW] + OutW'(step_z[Iterations][AngleFracW-1]);

  always_ff @(posedge clk) begin
    out_tag   <= step_tag[Iterations];
    out_phase <= step_zero[Iterations] ? '0 : rounded;
  end

  // valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      s2_valid   <= 1'b0;
      fold_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else if (cancel) begin
      s1_valid   <= 1'b0;
      s2_valid   <= 1'b0;
      fold_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      s1_valid   <= in_valid;
      s2_valid   <= s1_valid;
      fold_valid <= s2_valid;
      out_valid  <= step_valid[Iterations];
    end
  end

  for (genvar i = 0; i < Iterations; i++) begin : g_step_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_valid[i+1] <= 1'b0;
      end else if (cancel) begin
        step_valid[i+1] <= 1'b0;
      end else begin
        step_valid[i+1] <= step_valid[i];
      end
    end
  end

`ifndef SYNTHESIS
  // the shift drops only copies of the sign bit
  normalized_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid |-> shifted_re[Width-1] == s1_re[Width-1] && shifted_im[Width-1] == s1_im[Width-1]);

  folded_right_half :
  assert property (@(posedge clk) disable iff (!rst_n) fold_valid |-> !fold_x[PathW-1]);

  no_growth_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid[Iterations] |-> !step_x[Iterations][PathW-1]);
`endif

endmodule
