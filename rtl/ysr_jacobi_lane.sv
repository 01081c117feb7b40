module ysr_jacobi_lane (
    input  logic                  clk,
    input  logic [          31:0] cosine,
    input  ysr_pkg::cfp32_t       beta,
    input  ysr_pkg::cfp32_t       x,
    input  ysr_pkg::cfp32_t       y,
    output ysr_pkg::cfp32_t       x_out,
    output ysr_pkg::cfp32_t       y_out
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  // x' = c x - conj(beta) y, y' = beta x + c y
  logic [31:0] operand_a[12];
  logic [31:0] operand_b[12];
  logic [31:0] product[12];

  always_comb begin
    operand_a[0] = cosine;
    operand_b[0] = x.re;
    operand_a[1] = beta.re;
    operand_b[1] = y.re;
    operand_a[2] = beta.im;
    operand_b[2] = y.im;
    operand_a[3] = cosine;
    operand_b[3] = x.im;
    operand_a[4] = beta.re;
    operand_b[4] = y.im;
    operand_a[5] = beta.im;
    operand_b[5] = y.re;
    operand_a[6] = beta.re;
    operand_b[6] = x.re;
    operand_a[7] = beta.im;
    operand_b[7] = x.im;
    operand_a[8] = cosine;
    operand_b[8] = y.re;
    operand_a[9] = beta.re;
    operand_b[9] = x.im;
    operand_a[10] = beta.im;
    operand_b[10] = x.re;
    operand_a[11] = cosine;
    operand_b[11] = y.im;
  end

  for (genvar index = 0; index < 12; index++) begin : g_mul
    ysr_fp_mul u_mul (
        .clk(clk),
        .a  (operand_a[index]),
        .b  (operand_b[index]),
        .y  (product[index])
    );
  end

  // first sums
  logic [31:0] first_a[4];
  logic [31:0] first_b[4];
  logic [31:0] first_sum[4];
  logic [31:0] carried[4];
  logic [31:0] carried_line[4][FpAddLatency];

  always_comb begin
    first_a[0] = product[0];
    first_b[0] = fp_negate(product[1]);
    carried[0] = fp_negate(product[2]);
    first_a[1] = product[3];
    first_b[1] = fp_negate(product[4]);
    carried[1] = product[5];
    first_a[2] = product[6];
    first_b[2] = fp_negate(product[7]);
    carried[2] = product[8];
    first_a[3] = product[9];
    first_b[3] = product[10];
    carried[3] = product[11];
  end

  for (genvar index = 0; index < 4; index++) begin : g_first
    ysr_fp_add u_add (
        .clk(clk),
        .a  (first_a[index]),
        .b  (first_b[index]),
        .y  (first_sum[index])
    );

    always_ff @(posedge clk) begin
      carried_line[index][0] <= carried[index];
      for (int stage = 1; stage < FpAddLatency; stage++) begin
        carried_line[index][stage] <= carried_line[index][stage-1];
      end
    end
  end

  // second sums
  logic [31:0] result[4];

  for (genvar index = 0; index < 4; index++) begin : g_second
    ysr_fp_add u_add (
        .clk(clk),
        .a  (first_sum[index]),
        .b  (carried_line[index][FpAddLatency-1]),
        .y  (result[index])
    );
  end

  assign x_out = '{re: result[0], im: result[1]};
  assign y_out = '{re: result[2], im: result[3]};

endmodule
