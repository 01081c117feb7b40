module ysr_bf_lane
  import ysr_pkg::*;
(
    input  logic                       clk,
    input  lane_ctl_t                  ctl,
    input  iq16_t                      sample_even,
    input  iq16_t                      sample_odd,
    output logic signed [LaneSumW-1:0] out_i,
    output logic signed [LaneSumW-1:0] out_q
);

  localparam int unsigned PhasorW = 16;
  localparam int unsigned MagnitudeW = PhasorW - 1;
  localparam int unsigned WeightedW = 2 * PhasorW;
  localparam int unsigned MagnitudePartW = 5;
  localparam int unsigned WeightPartW = ApodW + MagnitudePartW;
  localparam int unsigned DiffW = SampleDataW + 1;
  localparam int unsigned SplitW = 8;
  localparam int unsigned HighW = PhasorW - SplitW;
  localparam int unsigned HighProductW = InterpW + HighW;
  localparam int unsigned InterpSplitW = 15;
  localparam int unsigned InterpHighW = InterpW - InterpSplitW;
  localparam int unsigned MiddleProductW = InterpHighW + SplitW + 1;
  localparam int unsigned LowProductW = InterpSplitW + SplitW + 2;
  localparam int unsigned ProductW = InterpW + PhasorW;
  localparam int unsigned RotateShift = 15;
  localparam int unsigned QuarterTurn = 256;

  typedef struct packed {
    logic valid;
    logic odd_sample;
    logic [DelayFracW-1:0] frac;
  } lane_state_t;

  // stage 1: control registered
  lane_ctl_t ctl_s1;

  always_ff @(posedge clk) begin
    ctl_s1 <= ctl;
  end

  // stage 2: quarter-wave fold
  logic [PhaseW-1:0] cos_phase;
  logic [8:0] sin_index_s2;
  logic [8:0] cos_index_s2;
  logic sin_negate_s2;
  logic cos_negate_s2;
  logic [ApodW-1:0] weight_s2;
  lane_state_t state_s2;

  function automatic logic [8:0] fold_index(logic [8:0] phase);
    return phase[8] ? 9'(QuarterTurn) - {1'b0, phase[7:0]} : {1'b0, phase[7:0]};
  endfunction

  assign cos_phase = ctl_s1.phase + PhaseW'(QuarterTurn);

  always_ff @(posedge clk) begin
    sin_index_s2 <= fold_index(ctl_s1.phase[8:0]);
    cos_index_s2 <= fold_index(cos_phase[8:0]);
    sin_negate_s2 <= ctl_s1.phase[9];
    cos_negate_s2 <= cos_phase[9];
    weight_s2 <= ctl_s1.weight;
    state_s2 <= '{valid: ctl_s1.valid, odd_sample: ctl_s1.sample[0], frac: ctl_s1.frac};
  end

  // stage 3: table lookup, samples registered as the pair s[n], s[n+1]
  // the table holds magnitudes, so its sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PhasorW-1:0] sin_rom;
  logic signed [PhasorW-1:0] cos_rom;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MagnitudeW-1:0] sin_s3;
  logic [MagnitudeW-1:0] cos_s3;
  logic sin_negate_s3;
  logic cos_negate_s3;
  logic [ApodW-1:0] weight_s3;
  iq16_t near_s3;
  iq16_t far_s3;
  logic [DelayFracW-1:0] frac_s3;
  logic valid_s3;

  ysr_sine_rom u_sin_rom (
      .index(sin_index_s2),
      .value(sin_rom)
  );

  ysr_sine_rom u_cos_rom (
      .index(cos_index_s2),
      .value(cos_rom)
  );

  always_ff @(posedge clk) begin
    sin_s3 <= sin_rom[MagnitudeW-1:0];
    cos_s3 <= cos_rom[MagnitudeW-1:0];
    sin_negate_s3 <= sin_negate_s2;
    cos_negate_s3 <= cos_negate_s2;
    weight_s3 <= weight_s2;
    near_s3 <= state_s2.odd_sample ? sample_odd : sample_even;
    far_s3 <= state_s2.odd_sample ? sample_even : sample_odd;
    frac_s3 <= state_s2.frac;
    valid_s3 <= state_s2.valid;
  end

  // stage 4: weighted phasor partial products, s[n+1] - s[n]
  // the table sign is applied after the product: floor(-P / 2^16) equals ~((P - 1) >>> 16), so the
  // decrement rides on the low partial product here and the complement is a row of XOR gates in stage 5
  logic [WeightPartW-1:0] cos_top_s4;
  logic [WeightPartW-1:0] sin_top_s4;
  logic [WeightPartW-1:0] cos_middle_s4;
  logic [WeightPartW-1:0] sin_middle_s4;
  logic signed [WeightPartW:0] cos_low_s4;
  logic signed [WeightPartW:0] sin_low_s4;
  logic cos_negate_s4;
  logic sin_negate_s4;
  logic signed [SampleDataW-1:0] base_i_s4;
  logic signed [SampleDataW-1:0] base_q_s4;
  logic signed [DiffW-1:0] diff_i_s4;
  logic signed [DiffW-1:0] diff_q_s4;
  logic [DelayFracW-1:0] frac_s4;
  logic valid_s4;

  function automatic logic [WeightPartW-1:0] weight_part(logic [ApodW-1:0] weight,
                                                         logic [MagnitudePartW-1:0] magnitude);
    return WeightPartW'(weight) * WeightPartW'(magnitude);
  endfunction

  function automatic logic signed [WeightPartW:0] weight_low(
      logic [ApodW-1:0] weight, logic [MagnitudePartW-1:0] magnitude, logic negate);
    return (WeightPartW + 1)'(weight) * (WeightPartW + 1)'(magnitude) - (WeightPartW + 1)'(negate);
  endfunction

  always_ff @(posedge clk) begin
    cos_top_s4 <= weight_part(weight_s3, cos_s3[MagnitudeW-1-:MagnitudePartW]);
    sin_top_s4 <= weight_part(weight_s3, sin_s3[MagnitudeW-1-:MagnitudePartW]);
    cos_middle_s4 <= weight_part(weight_s3, cos_s3[2*MagnitudePartW-1-:MagnitudePartW]);
    sin_middle_s4 <= weight_part(weight_s3, sin_s3[2*MagnitudePartW-1-:MagnitudePartW]);
    cos_low_s4 <= weight_low(weight_s3, cos_s3[MagnitudePartW-1:0], cos_negate_s3);
    sin_low_s4 <= weight_low(weight_s3, sin_s3[MagnitudePartW-1:0], sin_negate_s3);
    cos_negate_s4 <= cos_negate_s3;
    sin_negate_s4 <= sin_negate_s3;
    base_i_s4 <= near_s3.i;
    base_q_s4 <= near_s3.q;
    diff_i_s4 <= DiffW'(far_s3.i) - DiffW'(near_s3.i);
    diff_q_s4 <= DiffW'(far_s3.q) - DiffW'(near_s3.q);
    frac_s4 <= frac_s3;
    valid_s4 <= valid_s3;
  end

  // stage 5: weighted phasor sum and sign, interpolation v = 16 s[n] + f (s[n+1] - s[n])
  // the sum wraps modulo 2^32 like the unsplit product, which keeps a zero product with the sign at zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WeightedW-1:0] weighted_cos;
  logic [WeightedW-1:0] weighted_sin;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [InterpW-1:0] interp_i_s5;
  logic signed [InterpW-1:0] interp_q_s5;
  logic signed [PhasorW-1:0] wc_s5;
  logic signed [PhasorW-1:0] ws_s5;
  logic valid_s5;

  assign weighted_cos = (WeightedW'(cos_top_s4) << (2 * MagnitudePartW)) +
      (WeightedW'(cos_middle_s4) << MagnitudePartW) + WeightedW'(cos_low_s4);
  assign weighted_sin = (WeightedW'(sin_top_s4) << (2 * MagnitudePartW)) +
      (WeightedW'(sin_middle_s4) << MagnitudePartW) + WeightedW'(sin_low_s4);

  function automatic logic signed [InterpW-1:0] interpolate(logic signed [SampleDataW-1:0] base,
                                                            logic signed [DiffW-1:0] diff,
                                                            logic [DelayFracW-1:0] frac);
    logic signed [InterpW-1:0] scaled_base;
    logic signed [InterpW-1:0] step;
    scaled_base = InterpW'(base) <<< DelayFracW;
    step = InterpW'(diff) * $signed({1'b0, frac});
    return scaled_base + step;
  endfunction

  always_ff @(posedge clk) begin
    interp_i_s5 <= interpolate(base_i_s4, diff_i_s4, frac_s4);
    interp_q_s5 <= interpolate(base_q_s4, diff_q_s4, frac_s4);
    wc_s5 <= weighted_cos[WeightedW-1-:PhasorW] ^ {PhasorW{cos_negate_s4}};
    ws_s5 <= weighted_sin[WeightedW-1-:PhasorW] ^ {PhasorW{sin_negate_s4}};
    valid_s5 <= valid_s4;
  end

  // stage 6: rotation partial products, the phasor split into a signed high and an unsigned low byte
  // the product of the low byte is split again, at bit 15 of v, so it is no wider than 16 by 16 bits
  logic signed [HighProductW-1:0] high_ic_s6;
  logic signed [HighProductW-1:0] high_qs_s6;
  logic signed [HighProductW-1:0] high_is_s6;
  logic signed [HighProductW-1:0] high_qc_s6;
  logic signed [MiddleProductW-1:0] middle_ic_s6;
  logic signed [MiddleProductW-1:0] middle_qs_s6;
  logic signed [MiddleProductW-1:0] middle_is_s6;
  logic signed [MiddleProductW-1:0] middle_qc_s6;
  logic signed [LowProductW-1:0] low_ic_s6;
  logic signed [LowProductW-1:0] low_qs_s6;
  logic signed [LowProductW-1:0] low_is_s6;
  logic signed [LowProductW-1:0] low_qc_s6;
  logic valid_s6;

  function automatic logic signed [HighProductW-1:0] high_product(logic signed [InterpW-1:0] value,
                                                                  logic signed [HighW-1:0] coef);
    return HighProductW'(value) * HighProductW'(coef);
  endfunction

  function automatic logic signed [MiddleProductW-1:0] middle_product(
      logic signed [InterpHighW-1:0] value, logic [SplitW-1:0] coef);
    return MiddleProductW'(value) * $signed({1'b0, coef});
  endfunction

  function automatic logic signed [LowProductW-1:0] low_product(logic [InterpSplitW-1:0] value,
                                                                logic [SplitW-1:0] coef);
    return LowProductW'($signed({1'b0, value})) * $signed({1'b0, coef});
  endfunction

  always_ff @(posedge clk) begin
    high_ic_s6 <= high_product(interp_i_s5, wc_s5[PhasorW-1-:HighW]);
    high_qs_s6 <= high_product(interp_q_s5, ws_s5[PhasorW-1-:HighW]);
    high_is_s6 <= high_product(interp_i_s5, ws_s5[PhasorW-1-:HighW]);
    high_qc_s6 <= high_product(interp_q_s5, wc_s5[PhasorW-1-:HighW]);
    middle_ic_s6 <= middle_product(interp_i_s5[InterpW-1-:InterpHighW], wc_s5[SplitW-1:0]);
    middle_qs_s6 <= middle_product(interp_q_s5[InterpW-1-:InterpHighW], ws_s5[SplitW-1:0]);
    middle_is_s6 <= middle_product(interp_i_s5[InterpW-1-:InterpHighW], ws_s5[SplitW-1:0]);
    middle_qc_s6 <= middle_product(interp_q_s5[InterpW-1-:InterpHighW], wc_s5[SplitW-1:0]);
    low_ic_s6 <= low_product(interp_i_s5[InterpSplitW-1:0], wc_s5[SplitW-1:0]);
    low_qs_s6 <= low_product(interp_q_s5[InterpSplitW-1:0], ws_s5[SplitW-1:0]);
    low_is_s6 <= low_product(interp_i_s5[InterpSplitW-1:0], ws_s5[SplitW-1:0]);
    low_qc_s6 <= low_product(interp_q_s5[InterpSplitW-1:0], wc_s5[SplitW-1:0]);
    valid_s6 <= valid_s5;
  end

  // stage 7: high, middle and low parts of re and im
  logic signed [HighProductW:0] high_re_s7;
  logic signed [HighProductW:0] high_im_s7;
  logic signed [MiddleProductW:0] middle_re_s7;
  logic signed [MiddleProductW:0] middle_im_s7;
  logic signed [LowProductW:0] low_re_s7;
  logic signed [LowProductW:0] low_im_s7;
  logic valid_s7;

  always_ff @(posedge clk) begin
    high_re_s7 <= (HighProductW + 1)'(high_ic_s6) - (HighProductW + 1)'(high_qs_s6);
    high_im_s7 <= (HighProductW + 1)'(high_is_s6) + (HighProductW + 1)'(high_qc_s6);
    middle_re_s7 <= (MiddleProductW + 1)'(middle_ic_s6) - (MiddleProductW + 1)'(middle_qs_s6);
    middle_im_s7 <= (MiddleProductW + 1)'(middle_is_s6) + (MiddleProductW + 1)'(middle_qc_s6);
    low_re_s7 <= (LowProductW + 1)'(low_ic_s6) - (LowProductW + 1)'(low_qs_s6);
    low_im_s7 <= (LowProductW + 1)'(low_is_s6) + (LowProductW + 1)'(low_qc_s6);
    valid_s7 <= valid_s6;
  end

  // stage 8: recombine, scale, drop invalid lanes
  // bits below the scale shift are discarded
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductW:0] full_re;
  logic signed [ProductW:0] full_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign full_re = ((ProductW + 1)'(high_re_s7) <<< SplitW) + ((ProductW + 1)'(middle_re_s7) <<< InterpSplitW) +
      (ProductW + 1)'(low_re_s7);
  assign full_im = ((ProductW + 1)'(high_im_s7) <<< SplitW) + ((ProductW + 1)'(middle_im_s7) <<< InterpSplitW) +
      (ProductW + 1)'(low_im_s7);

  always_ff @(posedge clk) begin
    out_i <= valid_s7 ? full_re[RotateShift+:LaneSumW] : '0;
    out_q <= valid_s7 ? full_im[RotateShift+:LaneSumW] : '0;
  end

endmodule
