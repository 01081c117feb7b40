module ysr_fp_harness (
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    input  logic [47:0] fixed,
    output logic [31:0] sum,
    output logic [31:0] product,
    output logic [31:0] recip,
    output logic [31:0] rsqrt,
    output logic [31:0] converted
);

  ysr_fp_add u_add (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (sum)
  );

  ysr_fp_mul u_mul (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (product)
  );

  ysr_fp_recip u_recip (
      .clk(clk),
      .a  (a),
      .y  (recip)
  );

  ysr_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (a),
      .y  (rsqrt)
  );

  ysr_fp_from_fixed #(
      .Width(48)
  ) u_from_fixed (
      .clk(clk),
      .a  (fixed),
      .y  (converted)
  );

endmodule
