module ysr_coef_convert
  import ysr_pkg::*;
#(
    parameter int unsigned Width = CoefW,
    parameter int unsigned FractionBits = 22,
    parameter bit Symmetric = 1'b0
) (
    input  logic                    clk,
    input  logic        [Fp32W-1:0] a,
    output logic signed [Width-1:0] y
);

  localparam int unsigned ManW = 24;
  localparam logic [Width-1:0] Largest = {1'b0, {(Width - 1) {1'b1}}};
  localparam logic [Width-1:0] Smallest = Symmetric ? -Largest : ~Largest;

  // the value is man * 2^(exp - SaturateExp - ManW + Width) units of 2^-FractionBits: at or above
  // SaturateExp it cannot fit, and a right shift past the mantissa leaves less than half a unit
  localparam int unsigned SaturateExp = 127 + Width - 1 - FractionBits;
  localparam int unsigned ZeroExp = SaturateExp - Width - 1;

  logic              sign;
  logic [       7:0] exponent;
  logic [  ManW-1:0] mantissa;
  logic              zero;
  logic              saturate;
  logic [       4:0] shift;
  logic [2*ManW-1:0] aligned;

  assign sign = a[31];
  assign exponent = a[30:23];
  assign mantissa = {1'b1, a[22:0]};
  assign zero = (exponent <= 8'(ZeroExp)) || (exponent == 8'hFF && a[22:0] != '0);
  assign saturate = (exponent >= 8'(SaturateExp)) && !zero;
  assign shift = 5'(8'(SaturateExp + ManW - Width) - exponent);
  assign aligned = {mantissa, {ManW{1'b0}}} >> shift;

  // stage 1: align, keep guard and sticky
  logic            s1_sign;
  logic            s1_zero;
  logic            s1_saturate;
  logic [ManW-1:0] s1_magnitude;
  logic            s1_guard;
  logic            s1_sticky;

  always_ff @(posedge clk) begin
    s1_sign <= sign;
    s1_zero <= zero;
    s1_saturate <= saturate;
    s1_magnitude <= aligned[2*ManW-1:ManW];
    s1_guard <= aligned[ManW-1];
    s1_sticky <= (aligned[ManW-2:0] != '0);
  end

  // stage 2: round to nearest even, saturate, apply the sign
  logic          round_up;
  logic [ManW:0] rounded;

  assign round_up = s1_guard && (s1_sticky || s1_magnitude[0]);
  assign rounded  = (ManW + 1)'(s1_magnitude) + (ManW + 1)'(round_up);

  always_ff @(posedge clk) begin
    if (s1_zero) begin
      y <= '0;
    end else if (s1_saturate || rounded > (ManW + 1)'(Largest)) begin
      y <= s1_sign ? Smallest : Largest;
    end else begin
      y <= s1_sign ? -Width'(rounded) : Width'(rounded);
    end
  end

endmodule
