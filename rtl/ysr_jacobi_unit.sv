module ysr_jacobi_unit (
    input  logic                   clk,
    input  logic                   direct,
    input  logic            [31:0] col_cosine,
    input  ysr_pkg::cfp32_t        col_sine,
    input  logic            [31:0] row_cosine,
    input  ysr_pkg::cfp32_t        row_sine,
    input  ysr_pkg::cfp32_t        data      [8],
    output ysr_pkg::cfp32_t        result    [8]
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  // a block goes through both ranks, rows then columns; V and edge items give each rank two rows of their own
  cfp32_t first_x[2];
  cfp32_t first_y[2];
  cfp32_t second_x_in[2];
  cfp32_t second_y_in[2];
  cfp32_t second_x[2];
  cfp32_t second_y[2];
  logic [31:0] second_cos;
  cfp32_t second_sin;
  logic [31:0] row_cos_line[LaneLatency];
  cfp32_t row_sin_line[LaneLatency];
  logic [31:0] col_cos_line[LaneLatency];
  cfp32_t col_sin_line[LaneLatency];
  logic direct_line[ApplyLatency];
  cfp32_t upper_line[4][LaneLatency];
  cfp32_t first_line[4][LaneLatency+RankHandoff];

  // first rank
  for (genvar row = 0; row < 2; row++) begin : g_first
    ysr_jacobi_lane u_lane (
        .clk   (clk),
        .cosine(col_cosine),
        .beta  (col_sine),
        .x     (data[2*row]),
        .y     (data[2*row+1]),
        .x_out (first_x[row]),
        .y_out (first_y[row])
    );
  end

  always_ff @(posedge clk) begin
    row_cos_line[0] <= row_cosine;
    row_sin_line[0] <= row_sine;
    col_cos_line[0] <= col_cosine;
    col_sin_line[0] <= col_sine;
    direct_line[0]  <= direct;
    for (int slot = 0; slot < 4; slot++) begin
      upper_line[slot][0] <= data[4+slot];
    end
    first_line[0][0] <= first_x[0];
    first_line[1][0] <= first_y[0];
    first_line[2][0] <= first_x[1];
    first_line[3][0] <= first_y[1];
    for (int stage = 1; stage < LaneLatency; stage++) begin
      row_cos_line[stage] <= row_cos_line[stage-1];
      row_sin_line[stage] <= row_sin_line[stage-1];
      col_cos_line[stage] <= col_cos_line[stage-1];
      col_sin_line[stage] <= col_sin_line[stage-1];
      for (int slot = 0; slot < 4; slot++) begin
        upper_line[slot][stage] <= upper_line[slot][stage-1];
      end
    end
    for (int stage = 1; stage < LaneLatency + RankHandoff; stage++) begin
      for (int slot = 0; slot < 4; slot++) begin
        first_line[slot][stage] <= first_line[slot][stage-1];
      end
    end
    for (int stage = 1; stage < ApplyLatency; stage++) begin
      direct_line[stage] <= direct_line[stage-1];
    end
  end

  // second rank, with its operands registered because the select would otherwise sit in front of the multipliers
  always_ff @(posedge clk) begin
    if (direct_line[LaneLatency-1]) begin
      second_cos <= col_cos_line[LaneLatency-1];
      second_sin <= col_sin_line[LaneLatency-1];
      second_x_in[0] <= upper_line[0][LaneLatency-1];
      second_y_in[0] <= upper_line[1][LaneLatency-1];
      second_x_in[1] <= upper_line[2][LaneLatency-1];
      second_y_in[1] <= upper_line[3][LaneLatency-1];
    end else begin
      second_cos <= row_cos_line[LaneLatency-1];
      second_sin <= row_sin_line[LaneLatency-1];
      second_x_in[0] <= first_x[0];
      second_y_in[0] <= first_x[1];
      second_x_in[1] <= first_y[0];
      second_y_in[1] <= first_y[1];
    end
  end

  for (genvar col = 0; col < 2; col++) begin : g_second
    ysr_jacobi_lane u_lane (
        .clk   (clk),
        .cosine(second_cos),
        .beta  (second_sin),
        .x     (second_x_in[col]),
        .y     (second_y_in[col]),
        .x_out (second_x[col]),
        .y_out (second_y[col])
    );
  end

  // results in block order, before the exchange
  always_comb begin
    if (direct_line[ApplyLatency-1]) begin
      for (int slot = 0; slot < 4; slot++) begin
        result[slot] = first_line[slot][LaneLatency+RankHandoff-1];
      end
      result[4] = second_x[0];
      result[5] = second_y[0];
      result[6] = second_x[1];
      result[7] = second_y[1];
    end else begin
      result[0] = second_x[0];
      result[1] = second_x[1];
      result[2] = second_y[0];
      result[3] = second_y[1];
      for (int slot = 4; slot < 8; slot++) begin
        result[slot] = '0;
      end
    end
  end

endmodule
