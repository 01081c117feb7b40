module ysr_fp_add (
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] y
);

  localparam logic [31:0] QuietNan = 32'h7FC00000;

  // stage 1: unpack, order by magnitude
  logic a_zero;
  logic b_zero;
  logic a_special;
  logic b_special;
  logic a_nan;
  logic b_nan;
  logic a_bigger;
  logic [31:0] greater;
  logic [30:0] lesser;

  assign a_zero = (a[30:23] == 8'd0);
  assign b_zero = (b[30:23] == 8'd0);
  assign a_special = (a[30:23] == 8'hFF);
  assign b_special = (b[30:23] == 8'hFF);
  assign a_nan = a_special && (a[22:0] != '0);
  assign b_nan = b_special && (b[22:0] != '0);
  assign a_bigger = (a[30:0] >= b[30:0]);
  assign greater = a_bigger ? a : b;
  assign lesser = a_bigger ? b[30:0] : a[30:0];

  logic s1_sign;
  logic s1_subtract;
  logic [7:0] s1_exp;
  logic [7:0] s1_shift;
  logic [23:0] s1_greater_man;
  logic [23:0] s1_lesser_man;
  logic s1_special;
  logic [31:0] s1_special_value;
  logic s1_both_zero;
  logic s1_zero_sign;

  always_ff @(posedge clk) begin
    s1_sign <= greater[31];
    s1_subtract <= a[31] ^ b[31];
    s1_exp <= greater[30:23];
    s1_shift <= greater[30:23] - ((lesser[30:23] == 8'd0) ? greater[30:23] : lesser[30:23]);
    s1_greater_man <= (greater[30:23] == 8'd0) ? 24'd0 : {1'b1, greater[22:0]};
    s1_lesser_man <= (lesser[30:23] == 8'd0) ? 24'd0 : {1'b1, lesser[22:0]};
    s1_special <= a_special || b_special;
    if (a_nan || b_nan || (a_special && b_special && (a[31] != b[31]))) begin
      s1_special_value <= QuietNan;
    end else if (a_special) begin
      s1_special_value <= {a[31], 8'hFF, 23'd0};
    end else begin
      s1_special_value <= {b[31], 8'hFF, 23'd0};
    end
    s1_both_zero <= a_zero && b_zero;
    s1_zero_sign <= a[31] && b[31];
  end

  // stage 2: align and add, three guard bits with sticky
  logic [26:0] lesser_aligned;
  logic [26:0] lesser_extended;
  logic [26:0] shift_lost_mask;
  logic shift_sticky;

  assign lesser_extended = {s1_lesser_man, 3'b000};
  assign shift_lost_mask = (s1_shift >= 8'd27) ? '1 : ((27'd1 << s1_shift) - 27'd1);
  assign shift_sticky = |(lesser_extended & shift_lost_mask);
  assign lesser_aligned = ((s1_shift >= 8'd27) ? 27'd0 : (lesser_extended >> s1_shift)) | {26'd0, shift_sticky};

  logic s2_sign;
  logic [7:0] s2_exp;
  logic [27:0] s2_sum;
  logic s2_special;
  logic [31:0] s2_special_value;
  logic s2_both_zero;
  logic s2_zero_sign;

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_exp <= s1_exp;
    if (s1_subtract) begin
      s2_sum <= {1'b0, s1_greater_man, 3'b000} - {1'b0, lesser_aligned};
    end else begin
      s2_sum <= {1'b0, s1_greater_man, 3'b000} + {1'b0, lesser_aligned};
    end
    s2_special <= s1_special;
    s2_special_value <= s1_special_value;
    s2_both_zero <= s1_both_zero;
    s2_zero_sign <= s1_zero_sign;
  end

  // stage 3: normalize, round, pack
  logic [4:0] lead_zeros;
  logic [26:0] normalized;
  logic signed [9:0] norm_exp;
  logic [23:0] kept;
  logic guard;
  logic sticky;
  logic round_up;
  logic [24:0] rounded;
  logic signed [9:0] final_exp;

  always_comb begin
    lead_zeros = 5'd27;
    for (int bit_index = 0; bit_index <= 27; bit_index++) begin
      if (s2_sum[bit_index]) begin
        lead_zeros = 5'(27 - bit_index);
      end
    end
  end

  always_comb begin
    if (s2_sum[27]) begin
      normalized = {s2_sum[27:2], s2_sum[1] | s2_sum[0]};
      norm_exp = $signed({2'b00, s2_exp}) + 10'sd1;
    end else begin
      normalized = 27'(s2_sum << (lead_zeros - 5'd1));
      norm_exp = $signed({2'b00, s2_exp}) - $signed({5'd0, lead_zeros}) + 10'sd1;
    end
    kept = normalized[26:3];
    guard = normalized[2];
    sticky = normalized[1] | normalized[0];
    round_up = guard && (sticky || kept[0]);
    rounded = {1'b0, kept} + {24'd0, round_up};
    final_exp = rounded[24] ? norm_exp + 10'sd1 : norm_exp;
  end

  always_ff @(posedge clk) begin
    if (s2_special) begin
      y <= s2_special_value;
    end else if (s2_both_zero) begin
      y <= {s2_zero_sign, 31'd0};
    end else if (s2_sum == '0) begin
      y <= 32'd0;
    end else if (norm_exp < 10'sd1) begin
      y <= {s2_sign, 31'd0};
    end else if (final_exp >= 10'sd255) begin
      y <= {s2_sign, 8'hFF, 23'd0};
    end else begin
      y <= {s2_sign, final_exp[7:0], rounded[24] ? rounded[23:1] : rounded[22:0]};
    end
  end

endmodule
