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
  localparam int unsigned LowerSumW = WeightPartW + 2;
  localparam int unsigned UpperSumW = WeightedW - 2 * MagnitudePartW;
  localparam int unsigned InterpSplitW = 15;
  localparam int unsigned InterpTopW = InterpW - InterpSplitW;
  localparam int unsigned TopProductW = LaneSumW;
  localparam int unsigned HighProductW = InterpSplitW + HighW + 1;
  localparam int unsigned LowProductW = InterpSplitW + SplitW + 2;
  localparam int unsigned JoinW = HighProductW + 1;
  localparam int unsigned JoinShift = InterpSplitW - SplitW;
  localparam int unsigned QuarterTurn = 256;
  localparam int unsigned Pairs = 4;
  localparam int unsigned PairIc = 0;
  localparam int unsigned PairQs = 1;
  localparam int unsigned PairIs = 2;
  localparam int unsigned PairQc = 3;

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
  // decrement rides on the low partial product here and the complement is a row of XOR gates in stage 6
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

  // stage 5: phasor sum of the two lower parts, interpolation step f (s[n+1] - s[n])
  // the lowest 5 bits of the low part sit alone below the middle part, so only its upper bits are added
  logic signed [LowerSumW-1:0] cos_lower_s5;
  logic signed [LowerSumW-1:0] sin_lower_s5;
  logic [WeightPartW-1:0] cos_top_s5;
  logic [WeightPartW-1:0] sin_top_s5;
  logic cos_negate_s5;
  logic sin_negate_s5;
  logic signed [SampleDataW-1:0] base_i_s5;
  logic signed [SampleDataW-1:0] base_q_s5;
  logic signed [InterpW-1:0] step_i_s5;
  logic signed [InterpW-1:0] step_q_s5;
  logic valid_s5;

  function automatic logic signed [LowerSumW-1:0] lower_sum(logic [WeightPartW-1:0] middle,
                                                            logic signed [WeightPartW:0] low);
    return LowerSumW'(middle) + LowerSumW'(low >>> MagnitudePartW);
  endfunction

  function automatic logic signed [InterpW-1:0] interp_step(logic signed [DiffW-1:0] diff,
                                                            logic [DelayFracW-1:0] frac);
    return InterpW'(diff) * $signed({1'b0, frac});
  endfunction

  always_ff @(posedge clk) begin
    cos_lower_s5 <= lower_sum(cos_middle_s4, cos_low_s4);
    sin_lower_s5 <= lower_sum(sin_middle_s4, sin_low_s4);
    cos_top_s5 <= cos_top_s4;
    sin_top_s5 <= sin_top_s4;
    cos_negate_s5 <= cos_negate_s4;
    sin_negate_s5 <= sin_negate_s4;
    base_i_s5 <= base_i_s4;
    base_q_s5 <= base_q_s4;
    step_i_s5 <= interp_step(diff_i_s4, frac_s4);
    step_q_s5 <= interp_step(diff_q_s4, frac_s4);
    valid_s5 <= valid_s4;
  end

  // stage 6: weighted phasor with the sign, interpolation v = 16 s[n] + f (s[n+1] - s[n])
  // the phasor is bits 31 to 16 of the 32-bit sum, which wraps like the unsplit product so that a zero
  // product with the sign set stays zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UpperSumW-1:0] weighted_cos;
  logic [UpperSumW-1:0] weighted_sin;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [InterpW-1:0] interp_i;
  logic signed [InterpW-1:0] interp_q;
  logic signed [PhasorW-1:0] phasor_cos;
  logic signed [PhasorW-1:0] phasor_sin;
  logic valid_s6;

  assign weighted_cos = UpperSumW'(cos_top_s5) + UpperSumW'(cos_lower_s5 >>> MagnitudePartW);
  assign weighted_sin = UpperSumW'(sin_top_s5) + UpperSumW'(sin_lower_s5 >>> MagnitudePartW);
  assign phasor_cos   = weighted_cos[UpperSumW-1-:PhasorW] ^ {PhasorW{cos_negate_s5}};
  assign phasor_sin   = weighted_sin[UpperSumW-1-:PhasorW] ^ {PhasorW{sin_negate_s5}};

  function automatic logic signed [InterpW-1:0] interpolate(logic signed [SampleDataW-1:0] base,
                                                            logic signed [InterpW-1:0] step);
    return (InterpW'(base) <<< DelayFracW) + step;
  endfunction

  assign interp_i = interpolate(base_i_s5, step_i_s5);
  assign interp_q = interpolate(base_q_s5, step_q_s5);

  // v and the phasor are registered once per rotation product pair and kept apart in synthesis, because a
  // shared register drives the digit encoders of every product and its load set the latest path
  (* keep *)logic signed [InterpW-1:0] value_s6[Pairs];
  (* keep *)logic signed [PhasorW-1:0] coef_s6 [Pairs];

  always_ff @(posedge clk) begin
    value_s6[PairIc] <= interp_i;
    value_s6[PairQs] <= interp_q;
    value_s6[PairIs] <= interp_i;
    value_s6[PairQc] <= interp_q;
    coef_s6[PairIc] <= phasor_cos;
    coef_s6[PairQs] <= phasor_sin;
    coef_s6[PairIs] <= phasor_sin;
    coef_s6[PairQc] <= phasor_cos;
    valid_s6 <= valid_s5;
  end

  // stage 7: rotation partial products
  // v splits at bit 15 into a signed top and an unsigned low part, and only the low part is split again
  // at the phasor's byte, so no product is wider than 16 by 16 bits
  logic signed [TopProductW-1:0] top_s7[Pairs];
  logic signed [HighProductW-1:0] high_s7[Pairs];
  logic signed [LowProductW-1:0] low_s7[Pairs];
  logic valid_s7;

  function automatic logic signed [TopProductW-1:0] top_product(logic signed [InterpTopW-1:0] value,
                                                                logic signed [PhasorW-1:0] coef);
    return TopProductW'(value) * TopProductW'(coef);
  endfunction

  function automatic logic signed [HighProductW-1:0] high_product(logic [InterpSplitW-1:0] value,
                                                                  logic signed [HighW-1:0] coef);
    return HighProductW'($signed({1'b0, value})) * HighProductW'(coef);
  endfunction

  function automatic logic signed [LowProductW-1:0] low_product(logic [InterpSplitW-1:0] value,
                                                                logic [SplitW-1:0] coef);
    return LowProductW'($signed({1'b0, value})) * $signed({1'b0, coef});
  endfunction

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < Pairs; pair++) begin
      top_s7[pair] <= top_product(value_s6[pair][InterpW-1-:InterpTopW], coef_s6[pair]);
      high_s7[pair] <= high_product(
          value_s6[pair][InterpSplitW-1:0], coef_s6[pair][PhasorW-1-:HighW]
      );
      low_s7[pair] <= low_product(value_s6[pair][InterpSplitW-1:0], coef_s6[pair][SplitW-1:0]);
    end
    valid_s7 <= valid_s6;
  end

  // stage 8: top, high and low parts of re and im
  // the top part only feeds the lane sum of the same width, so it wraps there
  logic signed [TopProductW-1:0] top_re_s8;
  logic signed [TopProductW-1:0] top_im_s8;
  logic signed [HighProductW:0] high_re_s8;
  logic signed [HighProductW:0] high_im_s8;
  logic signed [LowProductW:0] low_re_s8;
  logic signed [LowProductW:0] low_im_s8;
  logic valid_s8;

  always_ff @(posedge clk) begin
    top_re_s8  <= top_s7[PairIc] - top_s7[PairQs];
    top_im_s8  <= top_s7[PairIs] + top_s7[PairQc];
    high_re_s8 <= (HighProductW + 1)'(high_s7[PairIc]) - (HighProductW + 1)'(high_s7[PairQs]);
    high_im_s8 <= (HighProductW + 1)'(high_s7[PairIs]) + (HighProductW + 1)'(high_s7[PairQc]);
    low_re_s8  <= (LowProductW + 1)'(low_s7[PairIc]) - (LowProductW + 1)'(low_s7[PairQs]);
    low_im_s8  <= (LowProductW + 1)'(low_s7[PairIs]) + (LowProductW + 1)'(low_s7[PairQc]);
    valid_s8   <= valid_s7;
  end

  // stage 9: high and low parts joined at the phasor's byte
  // the low byte of the low part sits alone below the high part, so it cannot carry
  logic signed [JoinW-1:0] join_re_s9;
  logic signed [JoinW-1:0] join_im_s9;
  logic signed [TopProductW-1:0] top_re_s9;
  logic signed [TopProductW-1:0] top_im_s9;
  logic valid_s9;

  always_ff @(posedge clk) begin
    join_re_s9 <= JoinW'(high_re_s8) + JoinW'(low_re_s8 >>> SplitW);
    join_im_s9 <= JoinW'(high_im_s8) + JoinW'(low_im_s8 >>> SplitW);
    top_re_s9  <= top_re_s8;
    top_im_s9  <= top_im_s8;
    valid_s9   <= valid_s8;
  end

  // stage 10: top part added at bit 15, invalid lanes dropped
  // the join's low 7 bits and the low byte lie below bit 15 without overlap, so they are discarded
  always_ff @(posedge clk) begin
    out_i <= valid_s9 ? LaneSumW'(top_re_s9) + LaneSumW'(join_re_s9 >>> JoinShift) : '0;
    out_q <= valid_s9 ? LaneSumW'(top_im_s9) + LaneSumW'(join_im_s9 >>> JoinShift) : '0;
  end

endmodule
