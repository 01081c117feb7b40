module ysr_fp_rsqrt (
    input  logic        clk,
    input  logic [31:0] a,
    output logic [31:0] y
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned StepLatency = 2 * FpMulLatency + FpAddLatency + FpMulLatency;
  localparam int unsigned NewtonLatency = 2 * StepLatency;
  localparam logic [31:0] FpThreeHalves = 32'h3FC00000;

  // seed; an odd exponent scales the mantissa into [2, 4)
  logic odd;
  logic [31:0] s0_half_x;
  logic [31:0] s0_y;
  logic signed [8:0] s0_scale;
  logic [1:0] s0_kind;

  assign odd = ~a[23];

  always_ff @(posedge clk) begin
    s0_half_x <= {1'b0, odd ? 8'd127 : 8'd126, a[22:0]};
    s0_y <= ysr_fp_seed_pkg::rsqrt_seed({odd, a[22:17]});
    s0_scale <= ($signed({1'b0, a[30:23]}) - 9'sd127 - (odd ? 9'sd1 : 9'sd0)) >>> 1;
    if (a[30:23] == 8'hFF && a[22:0] != '0) begin
      s0_kind <= 2'd3;
    end else if (a[30:23] == 8'd0) begin
      s0_kind <= 2'd1;
    end else if (a[31]) begin
      s0_kind <= 2'd3;
    end else if (a[30:23] == 8'hFF) begin
      s0_kind <= 2'd2;
    end else begin
      s0_kind <= 2'd0;
    end
  end

  // two Newton steps y = y * (3/2 - (x/2) * y * y)
  logic [31:0] half_x_stage[3];
  logic [31:0] y_stage[3];

  assign half_x_stage[0] = s0_half_x;
  assign y_stage[0] = s0_y;

  for (genvar step = 0; step < 2; step++) begin : g_step
    logic [31:0] square;
    logic [31:0] scaled;
    logic [31:0] correction;
    logic [31:0] half_x_delayed[StepLatency];
    logic [31:0] half_x_aligned[FpMulLatency];
    logic [31:0] y_line[2 * FpMulLatency + FpAddLatency];

    ysr_fp_mul u_square (
        .clk(clk),
        .a  (y_stage[step]),
        .b  (y_stage[step]),
        .y  (square)
    );

    ysr_fp_mul u_scaled (
        .clk(clk),
        .a  (square),
        .b  (half_x_aligned[FpMulLatency-1]),
        .y  (scaled)
    );

    ysr_fp_add u_correction (
        .clk(clk),
        .a  (FpThreeHalves),
        .b  (fp_negate(scaled)),
        .y  (correction)
    );

    always_ff @(posedge clk) begin
      half_x_aligned[0] <= half_x_stage[step];
      for (int index = 1; index < FpMulLatency; index++) begin
        half_x_aligned[index] <= half_x_aligned[index-1];
      end
      y_line[0] <= y_stage[step];
      for (int index = 1; index < 2 * FpMulLatency + FpAddLatency; index++) begin
        y_line[index] <= y_line[index-1];
      end
      half_x_delayed[0] <= half_x_stage[step];
      for (int index = 1; index < StepLatency; index++) begin
        half_x_delayed[index] <= half_x_delayed[index-1];
      end
    end

    ysr_fp_mul u_update (
        .clk(clk),
        .a  (y_line[2*FpMulLatency+FpAddLatency-1]),
        .b  (correction),
        .y  (y_stage[step+1])
    );

    assign half_x_stage[step+1] = half_x_delayed[StepLatency-1];
  end

  // exponent and special cases
  logic signed [8:0] scale_line[NewtonLatency];
  logic [1:0] kind_line[NewtonLatency];

  always_ff @(posedge clk) begin
    scale_line[0] <= s0_scale;
    kind_line[0] <= s0_kind;
    for (int index = 1; index < NewtonLatency; index++) begin
      scale_line[index] <= scale_line[index-1];
      kind_line[index] <= kind_line[index-1];
    end
  end

  logic [30:0] mantissa_rsqrt;
  logic signed [9:0] out_exp;

  assign mantissa_rsqrt = y_stage[2][30:0];
  assign out_exp = $signed({2'b00, mantissa_rsqrt[30:23]})
      - {scale_line[NewtonLatency-1][8], scale_line[NewtonLatency-1]};

  always_ff @(posedge clk) begin
    unique case (kind_line[NewtonLatency-1])
      2'd1: y <= 32'h7F800000;
      2'd2: y <= 32'd0;
      2'd3: y <= 32'h7FC00000;
      default: begin
        if (out_exp < 10'sd1) begin
          y <= 32'd0;
        end else if (out_exp > 10'sd254) begin
          y <= 32'h7F800000;
        end else begin
          y <= {1'b0, out_exp[7:0], mantissa_rsqrt[22:0]};
        end
      end
    endcase
  end

  if (FpRsqrtLatency != NewtonLatency + 2) begin : g_latency_mismatch
    $error("FpRsqrtLatency does not match the pipeline");
  end

endmodule
