module ysr_fp_from_fixed #(
    parameter int unsigned Width = 48
) (
    input  logic             clk,
    input  logic [Width-1:0] a,
    output logic [   31:0] y
);

  localparam int unsigned CountW = $clog2(Width + 1);

  // stage 1: magnitude
  logic s1_sign;
  logic [Width-1:0] s1_magnitude;

  always_ff @(posedge clk) begin
    s1_sign <= a[Width-1];
    s1_magnitude <= a[Width-1] ? (~a + 1'b1) : a;
  end

  // stage 2: normalize
  logic [CountW-1:0] lead_zeros;

  always_comb begin
    lead_zeros = CountW'(Width);
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      if (s1_magnitude[bit_index]) begin
        lead_zeros = CountW'(Width - 1 - bit_index);
      end
    end
  end

  logic s2_sign;
  logic s2_zero;
  logic [Width-1:0] s2_normalized;
  logic [7:0] s2_exp;

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_zero <= (s1_magnitude == '0);
    s2_normalized <= s1_magnitude << lead_zeros;
    s2_exp <= 8'(127 + Width - 1) - 8'(lead_zeros);
  end

  // stage 3: round and pack
  logic [23:0] kept;
  logic guard;
  logic sticky;
  logic [24:0] rounded;

  always_comb begin
    kept = s2_normalized[Width-1-:24];
    guard = s2_normalized[Width-25];
    sticky = |s2_normalized[Width-26:0];
    rounded = {1'b0, kept} + {24'd0, guard && (sticky || kept[0])};
  end

  always_ff @(posedge clk) begin
    if (s2_zero) begin
      y <= 32'd0;
    end else begin
      y <= {s2_sign, rounded[24] ? s2_exp + 8'd1 : s2_exp, rounded[24] ? rounded[23:1] : rounded[22:0]};
    end
  end

endmodule
