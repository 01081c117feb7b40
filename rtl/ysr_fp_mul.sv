module ysr_fp_mul (
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] y
);

  localparam logic [31:0] QuietNan = 32'h7FC00000;

  // stage 1: unpack and partial products of at most 16x16 bits
  logic a_zero;
  logic b_zero;
  logic a_special;
  logic b_special;
  logic a_nan;
  logic b_nan;
  logic [23:0] a_man;
  logic [23:0] b_man;

  assign a_zero = (a[30:23] == 8'd0);
  assign b_zero = (b[30:23] == 8'd0);
  assign a_special = (a[30:23] == 8'hFF);
  assign b_special = (b[30:23] == 8'hFF);
  assign a_nan = a_special && (a[22:0] != '0);
  assign b_nan = b_special && (b[22:0] != '0);
  assign a_man = a_zero ? 24'd0 : {1'b1, a[22:0]};
  assign b_man = b_zero ? 24'd0 : {1'b1, b[22:0]};

  logic s1_sign;
  logic signed [9:0] s1_exp;
  logic [31:0] s1_low_low;
  logic [23:0] s1_low_high;
  logic [23:0] s1_high_low;
  logic [15:0] s1_high_high;
  logic s1_zero;
  logic s1_special;
  logic [31:0] s1_special_value;

  always_ff @(posedge clk) begin
    s1_sign <= a[31] ^ b[31];
    s1_exp <= $signed({2'b00, a[30:23]}) + $signed({2'b00, b[30:23]}) - 10'sd127;
    s1_low_low <= a_man[15:0] * b_man[15:0];
    s1_low_high <= a_man[15:0] * b_man[23:16];
    s1_high_low <= a_man[23:16] * b_man[15:0];
    s1_high_high <= a_man[23:16] * b_man[23:16];
    s1_zero <= a_zero || b_zero;
    s1_special <= a_special || b_special;
    if (a_nan || b_nan || (a_special && b_zero) || (b_special && a_zero)) begin
      s1_special_value <= QuietNan;
    end else begin
      s1_special_value <= {a[31] ^ b[31], 8'hFF, 23'd0};
    end
  end

  // stage 2: sum of the partial products
  // the outer products do not overlap, so they form one operand and the add takes three instead of four
  logic s2_sign;
  logic signed [9:0] s2_exp;
  logic [47:0] s2_product;
  logic s2_zero;
  logic s2_special;
  logic [31:0] s2_special_value;

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_exp <= s1_exp;
    s2_product <= {s1_high_high, s1_low_low} + {8'd0, s1_low_high, 16'd0} + {8'd0, s1_high_low, 16'd0};
    s2_zero <= s1_zero;
    s2_special <= s1_special;
    s2_special_value <= s1_special_value;
  end

  // stage 3: normalize by one place, round, pack
  logic [23:0] kept;
  logic guard;
  logic sticky;
  logic round_up;
  logic [24:0] rounded;
  logic signed [9:0] norm_exp;
  logic signed [9:0] final_exp;

  always_comb begin
    if (s2_product[47]) begin
      kept = s2_product[47:24];
      guard = s2_product[23];
      sticky = |s2_product[22:0];
      norm_exp = s2_exp + 10'sd1;
    end else begin
      kept = s2_product[46:23];
      guard = s2_product[22];
      sticky = |s2_product[21:0];
      norm_exp = s2_exp;
    end
    round_up  = guard && (sticky || kept[0]);
    rounded   = {1'b0, kept} + {24'd0, round_up};
    final_exp = rounded[24] ? norm_exp + 10'sd1 : norm_exp;
  end

  always_ff @(posedge clk) begin
    if (s2_special) begin
      y <= s2_special_value;
    end else if (s2_zero || (norm_exp < 10'sd1)) begin
      y <= {s2_sign, 31'd0};
    end else if (final_exp >= 10'sd255) begin
      y <= {s2_sign, 8'hFF, 23'd0};
    end else begin
      y <= {s2_sign, final_exp[7:0], rounded[24] ? rounded[23:1] : rounded[22:0]};
    end
  end

endmodule
