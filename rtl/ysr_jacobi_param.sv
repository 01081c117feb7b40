module ysr_jacobi_param #(
    parameter int unsigned IndexW = 7
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     in_valid,
    input  logic        [IndexW-1:0] in_index,
    input  logic        [      31:0] in_app,
    input  logic        [      31:0] in_aqq,
    input  ysr_pkg::cfp32_t          in_apq,
    input  logic        [      31:0] skip_level,
    output logic                     out_valid,
    output logic        [IndexW-1:0] out_index,
    output logic        [      31:0] out_cosine,
    output ysr_pkg::cfp32_t          out_sine,
    output logic        [      31:0] out_app,
    output logic        [      31:0] out_aqq,
    output logic        [      31:0] out_magnitude,
    output ysr_pkg::cfp32_t          out_offdiag,
    output logic                     out_skip,
    output logic                     out_equal
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned Add = FpAddLatency;
  localparam int unsigned Mul = FpMulLatency;
  localparam int unsigned Rsqrt = FpRsqrtLatency;
  localparam int unsigned Recip = FpRecipLatency;

  // cycle at which each value is ready, counted from the inputs
  localparam int unsigned TDiff = Add;
  localparam int unsigned TNorm = Mul + Add;
  localparam int unsigned TRadicand = TNorm + Add;
  localparam int unsigned TNormRsqrt = TNorm + Rsqrt;
  localparam int unsigned TMagnitude = TNormRsqrt + Mul;
  localparam int unsigned THypot = TRadicand + Rsqrt + Mul;
  localparam int unsigned TDenominator = THypot + Add;
  localparam int unsigned TProduct = TDenominator + Mul;
  localparam int unsigned TProductRsqrt = TProduct + Rsqrt;
  localparam int unsigned TOut = TProductRsqrt + Mul;
  localparam int unsigned TShift = TDenominator + Recip + Mul;
  localparam int unsigned TDiagonal = TShift + Add;

  // input delay lines
  logic [31:0] app_line[TOut];
  logic [31:0] aqq_line[TOut];
  cfp32_t apq_line[TOut];
  logic [IndexW-1:0] index_line[TOut];
  logic [TOut-1:0] valid_line;

  always_ff @(posedge clk) begin
    app_line[0] <= in_app;
    aqq_line[0] <= in_aqq;
    apq_line[0] <= in_apq;
    index_line[0] <= in_index;
    for (int stage = 1; stage < TOut; stage++) begin
      app_line[stage] <= app_line[stage-1];
      aqq_line[stage] <= aqq_line[stage-1];
      apq_line[stage] <= apq_line[stage-1];
      index_line[stage] <= index_line[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else if (flush) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[TOut-2:0], in_valid};
    end
  end

  // d = a_qq - a_pp, |a_pq|^2 and d^2 + 4 |a_pq|^2
  logic [31:0] diff;
  logic [31:0] re_square;
  logic [31:0] im_square;
  logic [31:0] norm;
  logic [31:0] diff_square;
  logic [31:0] radicand;

  ysr_fp_add u_diff (
      .clk(clk),
      .a  (in_aqq),
      .b  (fp_negate(in_app)),
      .y  (diff)
  );

  ysr_fp_mul u_re_square (
      .clk(clk),
      .a  (in_apq.re),
      .b  (in_apq.re),
      .y  (re_square)
  );

  ysr_fp_mul u_im_square (
      .clk(clk),
      .a  (in_apq.im),
      .b  (in_apq.im),
      .y  (im_square)
  );

  ysr_fp_add u_norm (
      .clk(clk),
      .a  (re_square),
      .b  (im_square),
      .y  (norm)
  );

  ysr_fp_mul u_diff_square (
      .clk(clk),
      .a  (diff),
      .b  (diff),
      .y  (diff_square)
  );

  ysr_fp_add u_radicand (
      .clk(clk),
      .a  (diff_square),
      .b  (fp_scale(norm, 2)),
      .y  (radicand)
  );

  // |a_pq| and its phase, for the skip test and equal diagonals
  logic [31:0] norm_rsqrt;
  logic [31:0] norm_line[Rsqrt];
  logic [31:0] magnitude;
  logic [31:0] phase_re;
  logic [31:0] phase_im;
  logic [31:0] half_sqrt2_sine_re;
  logic [31:0] half_sqrt2_sine_im;

  ysr_fp_rsqrt u_norm_rsqrt (
      .clk(clk),
      .a  (norm),
      .y  (norm_rsqrt)
  );

  always_ff @(posedge clk) begin
    norm_line[0] <= norm;
    for (int stage = 1; stage < Rsqrt; stage++) begin
      norm_line[stage] <= norm_line[stage-1];
    end
  end

  ysr_fp_mul u_magnitude (
      .clk(clk),
      .a  (norm_line[Rsqrt-1]),
      .b  (norm_rsqrt),
      .y  (magnitude)
  );

  ysr_fp_mul u_phase_re (
      .clk(clk),
      .a  (apq_line[TNormRsqrt-1].re),
      .b  (norm_rsqrt),
      .y  (phase_re)
  );

  ysr_fp_mul u_phase_im (
      .clk(clk),
      .a  (apq_line[TNormRsqrt-1].im),
      .b  (norm_rsqrt),
      .y  (phase_im)
  );

  ysr_fp_mul u_equal_sine_re (
      .clk(clk),
      .a  (FpHalfSqrt2),
      .b  (phase_re),
      .y  (half_sqrt2_sine_re)
  );

  ysr_fp_mul u_equal_sine_im (
      .clk(clk),
      .a  (FpHalfSqrt2),
      .b  (phase_im),
      .y  (half_sqrt2_sine_im)
  );

  // h = sqrt(d^2 + 4 |a_pq|^2) and den = |d| + h
  logic [31:0] radicand_rsqrt;
  logic [31:0] radicand_line[Rsqrt];
  logic [31:0] diff_line[THypot - TDiff];
  logic [31:0] hypot;
  logic [31:0] hypot_line[Add];
  logic [31:0] denominator;

  ysr_fp_rsqrt u_radicand_rsqrt (
      .clk(clk),
      .a  (radicand),
      .y  (radicand_rsqrt)
  );

  always_ff @(posedge clk) begin
    radicand_line[0] <= radicand;
    for (int stage = 1; stage < Rsqrt; stage++) begin
      radicand_line[stage] <= radicand_line[stage-1];
    end
    diff_line[0] <= diff;
    for (int stage = 1; stage < THypot - TDiff; stage++) begin
      diff_line[stage] <= diff_line[stage-1];
    end
    hypot_line[0] <= hypot;
    for (int stage = 1; stage < Add; stage++) begin
      hypot_line[stage] <= hypot_line[stage-1];
    end
  end

  ysr_fp_mul u_hypot (
      .clk(clk),
      .a  (radicand_line[Rsqrt-1]),
      .b  (radicand_rsqrt),
      .y  (hypot)
  );

  ysr_fp_add u_denominator (
      .clk(clk),
      .a  (fp_abs(diff_line[THypot-TDiff-1])),
      .b  (hypot),
      .y  (denominator)
  );

  // with w = 2 h den: c = den / sqrt(w), sine = sign(d) 2 a_pq / sqrt(w)
  logic [31:0] product;
  logic [31:0] product_rsqrt;
  logic [31:0] denominator_line[Rsqrt + Mul];
  logic [31:0] cosine_raw;
  logic [31:0] sine_raw_re;
  logic [31:0] sine_raw_im;

  ysr_fp_mul u_product (
      .clk(clk),
      .a  (fp_scale(hypot_line[Add-1], 1)),
      .b  (denominator),
      .y  (product)
  );

  ysr_fp_rsqrt u_product_rsqrt (
      .clk(clk),
      .a  (product),
      .y  (product_rsqrt)
  );

  always_ff @(posedge clk) begin
    denominator_line[0] <= denominator;
    for (int stage = 1; stage < Rsqrt + Mul; stage++) begin
      denominator_line[stage] <= denominator_line[stage-1];
    end
  end

  ysr_fp_mul u_cosine (
      .clk(clk),
      .a  (denominator_line[Rsqrt+Mul-1]),
      .b  (product_rsqrt),
      .y  (cosine_raw)
  );

  ysr_fp_mul u_sine_re (
      .clk(clk),
      .a  (fp_scale(apq_line[TProductRsqrt-1].re, 1)),
      .b  (product_rsqrt),
      .y  (sine_raw_re)
  );

  ysr_fp_mul u_sine_im (
      .clk(clk),
      .a  (fp_scale(apq_line[TProductRsqrt-1].im, 1)),
      .b  (product_rsqrt),
      .y  (sine_raw_im)
  );

  // shift of the diagonals t |a_pq| = 2 |a_pq|^2 / den
  logic [31:0] reciprocal;
  logic [31:0] norm_shift_line[TDenominator + Recip - TNorm];
  logic [31:0] shift;
  logic [31:0] shift_used;
  logic [31:0] magnitude_line[TOut - TMagnitude];
  logic [31:0] app_new;
  logic [31:0] aqq_new;

  ysr_fp_recip u_recip (
      .clk(clk),
      .a  (denominator),
      .y  (reciprocal)
  );

  always_ff @(posedge clk) begin
    norm_shift_line[0] <= norm;
    for (int stage = 1; stage < TDenominator + Recip - TNorm; stage++) begin
      norm_shift_line[stage] <= norm_shift_line[stage-1];
    end
    magnitude_line[0] <= magnitude;
    for (int stage = 1; stage < TOut - TMagnitude; stage++) begin
      magnitude_line[stage] <= magnitude_line[stage-1];
    end
  end

  ysr_fp_mul u_shift (
      .clk(clk),
      .a  (fp_scale(norm_shift_line[TDenominator+Recip-TNorm-1], 1)),
      .b  (reciprocal),
      .y  (shift)
  );

  // equal diagonals rotate by exactly 45 degrees and shift by |a_pq|
  logic equal_diagonals;
  logic aqq_below_app;
  logic [31:0] left;
  logic [31:0] right;

  assign left = aqq_line[TShift-1];
  assign right = app_line[TShift-1];
  assign equal_diagonals = (left == right) || ((left[30:0] == '0) && (right[30:0] == '0));

  always_comb begin
    if (left[31] != right[31]) begin
      aqq_below_app = left[31] && ((left[30:0] != '0) || (right[30:0] != '0));
    end else if (left[31]) begin
      aqq_below_app = left[30:0] > right[30:0];
    end else begin
      aqq_below_app = left[30:0] < right[30:0];
    end
    shift_used = equal_diagonals ? magnitude_line[TShift-TMagnitude-1] : shift;
    shift_used[31] = aqq_below_app;
  end

  ysr_fp_add u_app_new (
      .clk(clk),
      .a  (app_line[TShift-1]),
      .b  (fp_negate(shift_used)),
      .y  (app_new)
  );

  ysr_fp_add u_aqq_new (
      .clk(clk),
      .a  (aqq_line[TShift-1]),
      .b  (shift_used),
      .y  (aqq_new)
  );

  logic [31:0] app_new_line[TOut - TDiagonal];
  logic [31:0] aqq_new_line[TOut - TDiagonal];
  logic equal_line[TOut - TShift];
  logic negative_line[TOut - TShift];
  cfp32_t equal_sine_line[TOut - TMagnitude - Mul];

  always_ff @(posedge clk) begin
    app_new_line[0] <= app_new;
    aqq_new_line[0] <= aqq_new;
    for (int stage = 1; stage < TOut - TDiagonal; stage++) begin
      app_new_line[stage] <= app_new_line[stage-1];
      aqq_new_line[stage] <= aqq_new_line[stage-1];
    end
    equal_line[0] <= equal_diagonals;
    negative_line[0] <= aqq_below_app;
    for (int stage = 1; stage < TOut - TShift; stage++) begin
      equal_line[stage] <= equal_line[stage-1];
      negative_line[stage] <= negative_line[stage-1];
    end
    equal_sine_line[0] <= '{re: half_sqrt2_sine_re, im: half_sqrt2_sine_im};
    for (int stage = 1; stage < TOut - TMagnitude - Mul; stage++) begin
      equal_sine_line[stage] <= equal_sine_line[stage-1];
    end
  end

  // skip test and outputs
  logic [31:0] norm_out_line[TOut - TNorm];
  logic skip;
  logic equal_out;
  logic negative_out;

  always_ff @(posedge clk) begin
    norm_out_line[0] <= norm;
    for (int stage = 1; stage < TOut - TNorm; stage++) begin
      norm_out_line[stage] <= norm_out_line[stage-1];
    end
  end

  assign skip = (norm_out_line[TOut-TNorm-1][30:23] == 8'd0)
      || fp_less(magnitude_line[TOut-TMagnitude-1], skip_level);
  assign equal_out = equal_line[TOut-TShift-1];
  assign negative_out = negative_line[TOut-TShift-1];

  always_comb begin
    out_valid = valid_line[TOut-1];
    out_index = index_line[TOut-1];
    out_skip = skip;
    out_equal = !skip && equal_out;
    out_magnitude = (norm_out_line[TOut-TNorm-1][30:23] == 8'd0) ? 32'd0
        : magnitude_line[TOut-TMagnitude-1];
    // a skipped pair keeps its element, exchanged like the rest
    if (skip) begin
      out_offdiag = '{re: apq_line[TOut-1].re, im: fp_negate(apq_line[TOut-1].im)};
      out_cosine = FpOne;
      out_sine = '0;
      out_app = app_line[TOut-1];
      out_aqq = aqq_line[TOut-1];
    end else begin
      out_offdiag = '0;
      out_app = app_new_line[TOut-TDiagonal-1];
      out_aqq = aqq_new_line[TOut-TDiagonal-1];
      if (equal_out) begin
        out_cosine = FpHalfSqrt2;
        out_sine = equal_sine_line[TOut-TMagnitude-Mul-1];
      end else begin
        out_cosine = cosine_raw;
        out_sine = negative_out ? '{re: fp_negate(sine_raw_re), im: fp_negate(sine_raw_im)}
            : '{re: sine_raw_re, im: sine_raw_im};
      end
    end
  end

  if (ParamLatency != TOut) begin : g_latency_mismatch
    $error("ParamLatency does not match the pipeline");
  end

endmodule
