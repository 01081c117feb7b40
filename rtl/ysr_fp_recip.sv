module ysr_fp_recip (
    input  logic        clk,
    input  logic [31:0] a,
    output logic [31:0] y
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned StepLatency = FpMulLatency + FpAddLatency + FpMulLatency;
  localparam int unsigned NewtonLatency = 2 * StepLatency;
  localparam logic [31:0] FpTwo = 32'h40000000;

  // seed
  logic [31:0] s0_x;
  logic [31:0] s0_y;
  logic [7:0] s0_exp;
  logic s0_sign;
  logic [1:0] s0_kind;

  always_ff @(posedge clk) begin
    s0_x <= {1'b0, 8'd127, a[22:0]};
    s0_y <= ysr_fp_seed_pkg::recip_seed(a[22:16]);
    s0_exp <= a[30:23];
    s0_sign <= a[31];
    if (a[30:23] == 8'hFF) begin
      s0_kind <= (a[22:0] != '0) ? 2'd3 : 2'd2;
    end else if (a[30:23] == 8'd0) begin
      s0_kind <= 2'd1;
    end else begin
      s0_kind <= 2'd0;
    end
  end

  // two Newton steps y = y * (2 - x * y)
  logic [31:0] x_stage[3];
  logic [31:0] y_stage[3];

  assign x_stage[0] = s0_x;
  assign y_stage[0] = s0_y;

  for (genvar step = 0; step < 2; step++) begin : g_step
    logic [31:0] product;
    logic [31:0] correction;
    logic [31:0] y_delayed;
    logic [31:0] x_delayed[StepLatency];
    logic [31:0] y_line[FpMulLatency + FpAddLatency];

    ysr_fp_mul u_product (
        .clk(clk),
        .a  (x_stage[step]),
        .b  (y_stage[step]),
        .y  (product)
    );

    ysr_fp_add u_correction (
        .clk(clk),
        .a  (FpTwo),
        .b  (fp_negate(product)),
        .y  (correction)
    );

    always_ff @(posedge clk) begin
      y_line[0] <= y_stage[step];
      for (int index = 1; index < FpMulLatency + FpAddLatency; index++) begin
        y_line[index] <= y_line[index-1];
      end
      x_delayed[0] <= x_stage[step];
      for (int index = 1; index < StepLatency; index++) begin
        x_delayed[index] <= x_delayed[index-1];
      end
    end

    assign y_delayed = y_line[FpMulLatency+FpAddLatency-1];

    ysr_fp_mul u_update (
        .clk(clk),
        .a  (y_delayed),
        .b  (correction),
        .y  (y_stage[step+1])
    );

    assign x_stage[step+1] = x_delayed[StepLatency-1];
  end

  // exponent and special cases
  logic [7:0] exp_line[NewtonLatency];
  logic sign_line[NewtonLatency];
  logic [1:0] kind_line[NewtonLatency];

  always_ff @(posedge clk) begin
    exp_line[0] <= s0_exp;
    sign_line[0] <= s0_sign;
    kind_line[0] <= s0_kind;
    for (int index = 1; index < NewtonLatency; index++) begin
      exp_line[index] <= exp_line[index-1];
      sign_line[index] <= sign_line[index-1];
      kind_line[index] <= kind_line[index-1];
    end
  end

  logic [30:0] mantissa_recip;
  logic signed [9:0] out_exp;

  assign mantissa_recip = y_stage[2][30:0];
  assign out_exp = $signed({2'b00, mantissa_recip[30:23]}) + 10'sd127
      - $signed({2'b00, exp_line[NewtonLatency-1]});

  always_ff @(posedge clk) begin
    unique case (kind_line[NewtonLatency-1])
      2'd1: y <= {sign_line[NewtonLatency-1], 8'hFF, 23'd0};
      2'd2: y <= {sign_line[NewtonLatency-1], 31'd0};
      2'd3: y <= 32'h7FC00000;
      default: begin
        if (out_exp < 10'sd1) begin
          y <= {sign_line[NewtonLatency-1], 31'd0};
        end else begin
          y <= {sign_line[NewtonLatency-1], out_exp[7:0], mantissa_recip[22:0]};
        end
      end
    endcase
  end

  if (FpRecipLatency != NewtonLatency + 2) begin : g_latency_mismatch
    $error("FpRecipLatency does not match the pipeline");
  end

endmodule
