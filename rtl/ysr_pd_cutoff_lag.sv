module ysr_pd_cutoff_lag
  import ysr_pkg::*;
#(
    parameter type lag_tag_t = logic,
    parameter type phase_tag_t = logic,
    localparam int unsigned IndexW = FrameW,
    localparam int unsigned Ranks = 2,
    localparam int unsigned PhaseDataW = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // V entries of two ranks, one frame per cycle
    input logic     in_valid,
    input iq16_t    in_sample[Ranks],
    input lag_tag_t in_tag,

    // phase of each rank, the first rank of a pair first
    output logic                        phase_valid,
    output logic       [PhaseDataW-1:0] phase,
    output phase_tag_t                  phase_tag
);

  localparam int unsigned CorrW = 40;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = CorrW - LowW;
  localparam int unsigned LagProductW = 2 * SampleDataW;
  localparam int unsigned TermHighW = LagProductW - LowW + 1;
  localparam int unsigned CarryW = 2;

  typedef logic signed [LagProductW-1:0] lag_product_t;

  // one component of a product term, split at bit 16
  typedef struct packed {
    logic signed [TermHighW-1:0] high;
    logic [LowW:0] low;
  } term_t;

  // one component of r: value = (high + carry) * 2^16 + low
  typedef struct packed {
    logic signed [HighW-1:0] high;
    logic [CarryW-1:0] carry;
    logic [LowW-1:0] low;
  } part_t;

  typedef struct packed {
    part_t re;
    part_t im;
  } corr_t;

  function automatic part_t accumulate(part_t acc, term_t term);
    part_t sum;
    {sum.carry, sum.low} = (CarryW + LowW)'(acc.low) + (CarryW + LowW)'(term.low);
    sum.high = acc.high + HighW'(term.high) + HighW'(acc.carry);
    return sum;
  endfunction

  function automatic logic signed [CorrW-1:0] resolve(part_t part);
    return {part.high + HighW'(part.carry), part.low};
  endfunction

  function automatic logic signed [TermHighW-1:0] high_slice(logic [LagProductW-LowW-1:0] bits);
    return TermHighW'($signed(bits));
  endfunction

  // stage 1: current and previous frame of both ranks
  logic     s1_valid;
  lag_tag_t s1_tag;
  iq16_t    s1_now    [Ranks];
  iq16_t    s1_before [Ranks];
  iq16_t    previous_q[Ranks];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_tag <= in_tag;
      for (int r = 0; r < Ranks; r++) begin
        s1_now[r] <= in_sample[r];
        s1_before[r] <= previous_q[r];
        previous_q[r] <= in_sample[r];
      end
    end
  end

  // stage 2: v[t+1] * conj(v[t]) as four real products
  logic         s2_valid;
  lag_tag_t     s2_tag;
  lag_product_t s2_ac    [Ranks];
  lag_product_t s2_bd    [Ranks];
  lag_product_t s2_bc    [Ranks];
  lag_product_t s2_ad    [Ranks];

  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    for (int r = 0; r < Ranks; r++) begin
      s2_ac[r] <= s1_now[r].i * s1_before[r].i;
      s2_bd[r] <= s1_now[r].q * s1_before[r].q;
      s2_bc[r] <= s1_now[r].q * s1_before[r].i;
      s2_ad[r] <= s1_now[r].i * s1_before[r].q;
    end
  end

  // stage 3: real and imaginary sums in a low and a high slice
  logic     s3_valid;
  lag_tag_t s3_tag;
  term_t    s3_re    [Ranks];
  term_t    s3_im    [Ranks];

  always_ff @(posedge clk) begin
    s3_tag <= s2_tag;
    for (int r = 0; r < Ranks; r++) begin
      s3_re[r].low  <= {1'b0, s2_ac[r][LowW-1:0]} + {1'b0, s2_bd[r][LowW-1:0]};
      s3_re[r].high <= high_slice(s2_ac[r][LagProductW-1:LowW]) + high_slice(s2_bd[r][LagProductW-1:LowW]);
      // bc - ad as bc + ~ad + 1, with the one in the low slice
      s3_im[r].low  <= {1'b0, s2_bc[r][LowW-1:0]} + {1'b0, ~s2_ad[r][LowW-1:0]} + (LowW + 1)'(1);
      s3_im[r].high <= high_slice(s2_bc[r][LagProductW-1:LowW]) + high_slice(~s2_ad[r][LagProductW-1:LowW]);
    end
  end

  // stage 4: accumulate; frame 0 clears, so N = 1 gives r = 0
  logic               s4_valid;
  logic               s4_last;
  logic               s4_last_pair;
  logic               s4_keep_second;
  logic  [IndexW-1:0] s4_rank;
  corr_t              acc_q          [Ranks];

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_last <= s3_tag.last;
      s4_last_pair <= s3_tag.last_pair;
      s4_keep_second <= s3_tag.keep_second;
      s4_rank <= s3_tag.rank;
      for (int r = 0; r < Ranks; r++) begin
        if (s3_tag.first) begin
          acc_q[r] <= '0;
        end else begin
          acc_q[r].re <= accumulate(acc_q[r].re, s3_re[r]);
          acc_q[r].im <= accumulate(acc_q[r].im, s3_im[r]);
        end
      end
    end
  end

  // fold the sums of a pair, then feed the CORDIC one rank per cycle
  logic                    fold;
  logic                    feed_valid_q;
  logic                    spare_valid_q;
  logic signed [CorrW-1:0] feed_re_q;
  logic signed [CorrW-1:0] feed_im_q;
  phase_tag_t              feed_tag_q;
  logic signed [CorrW-1:0] spare_re_q;
  logic signed [CorrW-1:0] spare_im_q;
  phase_tag_t              spare_tag_q;

  assign fold = s4_valid && s4_last;

  always_ff @(posedge clk) begin
    if (fold) begin
      feed_re_q <= resolve(acc_q[0].re);
      feed_im_q <= resolve(acc_q[0].im);
      feed_tag_q.keep <= 1'b1;
      feed_tag_q.last_pair <= 1'b0;
      feed_tag_q.rank <= s4_rank;
      spare_re_q <= resolve(acc_q[1].re);
      spare_im_q <= resolve(acc_q[1].im);
      spare_tag_q.keep <= s4_keep_second;
      spare_tag_q.last_pair <= s4_last_pair;
      spare_tag_q.rank <= s4_rank + 1'b1;
    end else if (spare_valid_q) begin
      feed_re_q  <= spare_re_q;
      feed_im_q  <= spare_im_q;
      feed_tag_q <= spare_tag_q;
    end
  end

  ysr_cordic #(
      .Width(CorrW),
      .tag_t(phase_tag_t)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .cancel   (cancel),
      .in_valid (feed_valid_q),
      .in_re    (feed_re_q),
      .in_im    (feed_im_q),
      .in_tag   (feed_tag_q),
      .out_valid(phase_valid),
      .out_phase(phase),
      .out_tag  (phase_tag)
  );

  // valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      feed_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (cancel) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      feed_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      feed_valid_q <= fold || spare_valid_q;
      spare_valid_q <= fold;
    end
  end

`ifndef SYNTHESIS
  // a pair's last frame is at least three cycles after the previous pair's
  folds_apart :
  assert property (@(posedge clk) disable iff (!rst_n) fold |-> !spare_valid_q);
`endif

endmodule
