module ysr_recip #(
    parameter  int unsigned DepthW  = 17,
    parameter  int unsigned GainW   = 25,
    parameter  int unsigned Copies  = 1,
    localparam int unsigned Latency = ysr_delay_pkg::RecipLatency
) (
    input  logic                         clk,
    input  logic                         enable,
    input  logic [DepthW-1:0]            depth,
    input  logic [       7:0]            fnum,
    output logic [Copies-1:0][GainW-1:0] gain
);

  localparam int unsigned SeedW = 11;
  localparam int unsigned ShiftW = 5;

  typedef logic [SeedW-1:0] seed_table_t[256];

  // seed: 2^26 over the midpoint of each normalized interval, rounded
  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < 256; index++) begin
      longint unsigned middle;
      middle = 64'(65536 + index * 256 + 128);
      table_value[index] = SeedW'(((64'd1 << 26) + middle / 2) / middle);
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = seed_table();

  // operands travel with the estimate
  logic [DepthW-1:0] depth_q[Latency];
  logic [7:0] fnum_q[Latency];
  logic [ShiftW-1:0] shift_q[Latency];
  logic [DepthW-1:0] norm_q[Latency];

  logic [ShiftW-1:0] lead;

  always_comb begin
    lead = ShiftW'(DepthW - 1);
    for (int bit_index = 0; bit_index < DepthW; bit_index++) begin
      if (depth[bit_index]) begin
        lead = ShiftW'(DepthW - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      depth_q[0] <= depth;
      fnum_q[0]  <= fnum;
      shift_q[0] <= lead;
      norm_q[0]  <= depth << lead;
      for (int stage = 1; stage < Latency; stage++) begin
        depth_q[stage] <= depth_q[stage-1];
        fnum_q[stage]  <= fnum_q[stage-1];
        shift_q[stage] <= shift_q[stage-1];
        norm_q[stage]  <= norm_q[stage-1];
      end
    end
  end

  // first newton step
  logic [SeedW-1:0] seed_q[6];
  logic [27:0] product0;
  logic signed [19:0] delta0;
  logic signed [30:0] scaled0;
  logic [21:0] estimate1[10];

  always_ff @(posedge clk) begin
    if (enable) begin
      seed_q[1] <= SeedTable[norm_q[0][15:8]];
      seed_q[2] <= seed_q[1];
      seed_q[3] <= seed_q[2];
      seed_q[4] <= seed_q[3];
      product0 <= 28'(norm_q[1]) * 28'(seed_q[1]);
      delta0 <= 20'(29'sd67108864 - $signed({1'b0, product0}));
      scaled0 <= 31'($signed({1'b0, seed_q[3]})) * 31'(delta0);
      estimate1[5] <= 22'({seed_q[4], 11'b0}) + 22'(scaled0 >>> 15);
      for (int stage = 6; stage < 10; stage++) begin
        estimate1[stage] <= estimate1[stage-1];
      end
    end
  end

  // second newton step, products split in halves
  logic [27:0] product1_low;
  logic [28:0] product1_high;
  logic [20:0] delta1;
  logic [32:0] scaled1_low;
  logic [32:0] scaled1_high;
  logic [43:0] scaled1;
  logic [30:0] estimate2;

  always_ff @(posedge clk) begin
    if (enable) begin
      product1_low <= 28'(norm_q[5]) * 28'(estimate1[5][10:0]);
      product1_high <= 29'(norm_q[5]) * 29'(estimate1[5][21:11]);
      delta1 <= 21'(40'h20_0000_0000 - (40'(product1_low) + (40'(product1_high) << 11)));
      scaled1_low <= 33'(estimate1[7]) * 33'(delta1[10:0]);
      scaled1_high <= 33'(estimate1[7]) * 33'(delta1[20:11]);
      scaled1 <= 44'(scaled1_low) + (44'(scaled1_high) << 11);
      estimate2 <= 31'({estimate1[9], 10'b0}) + 31'(scaled1 >> 27);
    end
  end

  // quotient estimate
  logic [23:0] quotient_low;
  logic [22:0] quotient_high;
  logic [38:0] quotient_wide;
  logic [GainW-1:0] quotient[3];

  always_ff @(posedge clk) begin
    if (enable) begin
      quotient_low  <= 24'(fnum_q[10]) * 24'(estimate2[15:0]);
      quotient_high <= 23'(fnum_q[10]) * 23'(estimate2[30:16]);
      quotient_wide <= 39'(quotient_low) + (39'(quotient_high) << 16);
      quotient[0]   <= GainW'(quotient_wide >> (ShiftW'(27) - shift_q[12]));
      quotient[1]   <= quotient[0];
      quotient[2]   <= quotient[1];
    end
  end

  // correction: the estimate is low by at most one
  logic [29:0] back_low;
  logic [29:0] back_high;
  logic signed [31:0] remainder;

  always_ff @(posedge clk) begin
    if (enable) begin
      back_low <= 30'(quotient[0][12:0]) * 30'(depth_q[13]);
      back_high <= 30'(quotient[0][GainW-1:13]) * 30'(depth_q[13]);
      remainder <= $signed(
          {4'b0, fnum_q[14], 20'b0}
      ) - $signed(
          32'(back_low) + (32'(back_high) << 13)
      );
    end
  end

  // one copy of the gain per group of lanes, kept apart in synthesis, because a single register in front of
  // every lane's window index product misses the clock in the full design
  (* keep *) logic [Copies-1:0][GainW-1:0] gain_copy;
  logic [GainW-1:0] gain_next;

  assign gain_next = quotient[2] + GainW'(remainder >= $signed(32'(depth_q[15])));

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int copy = 0; copy < Copies; copy++) begin
        gain_copy[copy] <= gain_next;
      end
    end
  end

  assign gain = gain_copy;

endmodule
