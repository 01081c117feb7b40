module ysr_mac_array
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned TreeLevels = $clog2(Pixels)
) (
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input gram_mode_e mode,
    input logic       in_first,
    input iq16_t      row     [Pixels],
    input iq16_t      held    [     2][Pixels],
    input coef_t      coef    [     2],

    // Gram mode: one conjugated product sum per operand set
    output logic                    sum_valid,
    output logic signed [GramW-1:0] sum_re   [2],
    output logic signed [GramW-1:0] sum_im   [2],

    // projection mode: one accumulator per pixel and operand set
    output proj_acc_t acc[2][Pixels]
);

  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = CoefW - LowW;
  localparam int unsigned LowProductW = PixelCompW + LowW + 1;
  localparam int unsigned HighProductW = PixelCompW + HighW;

  typedef logic signed [CoefW-1:0] operand_t;

  // stage 0: operands per pixel and set
  logic                         s0_valid;
  logic                         s0_first;
  gram_mode_e                   s0_mode;
  logic signed [PixelCompW-1:0] s0_xr    [Pixels];
  logic signed [PixelCompW-1:0] s0_xi    [Pixels];
  operand_t                     s0_ar    [     2] [Pixels];
  operand_t                     s0_ai    [     2] [Pixels];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s0_first <= in_first;
    s0_mode  <= mode;
  end

  // operand registers load only with data, which keeps the multipliers quiet between passes
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int p = 0; p < Pixels; p++) begin
        s0_xr[p] <= row[p].i;
        s0_xi[p] <= row[p].q;
        for (int s = 0; s < 2; s++) begin
          if (mode == ModeGram) begin
            s0_ar[s][p] <= operand_t'(held[s][p].i);
            s0_ai[s][p] <= operand_t'(held[s][p].q);
          end else begin
            s0_ar[s][p] <= coef[s].re;
            s0_ai[s][p] <= coef[s].im;
          end
        end
      end
    end
  end

  // stages 1 and 2: each 16x24 product as two partial products, then their sum
  logic                           s1_valid;
  logic                           s1_first;
  gram_mode_e                     s1_mode;
  logic                           s2_valid;
  logic                           s2_first;
  gram_mode_e                     s2_mode;
  logic signed [ LowProductW-1:0] s1_low    [2][Pixels][4];
  logic signed [HighProductW-1:0] s1_high   [2][Pixels][4];
  logic signed [    ProductW-1:0] s2_product[2][Pixels][4];

  function automatic logic signed [LowProductW-1:0] low_part(logic signed [PixelCompW-1:0] x,
                                                             logic [LowW-1:0] a);
    return LowProductW'(x) * $signed({1'b0, a});
  endfunction

  function automatic logic signed [HighProductW-1:0] high_part(logic signed [PixelCompW-1:0] x,
                                                               logic signed [HighW-1:0] a);
    return HighProductW'(x) * a;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_first <= s0_first;
    s1_mode  <= s0_mode;
    s2_first <= s1_first;
    s2_mode  <= s1_mode;
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          // products: xr*ar, xi*ai, xi*ar, xr*ai
          s1_low[s][p][0]  <= low_part(s0_xr[p], s0_ar[s][p][LowW-1:0]);
          s1_low[s][p][1]  <= low_part(s0_xi[p], s0_ai[s][p][LowW-1:0]);
          s1_low[s][p][2]  <= low_part(s0_xi[p], s0_ar[s][p][LowW-1:0]);
          s1_low[s][p][3]  <= low_part(s0_xr[p], s0_ai[s][p][LowW-1:0]);
          s1_high[s][p][0] <= high_part(s0_xr[p], s0_ar[s][p][CoefW-1:LowW]);
          s1_high[s][p][1] <= high_part(s0_xi[p], s0_ai[s][p][CoefW-1:LowW]);
          s1_high[s][p][2] <= high_part(s0_xi[p], s0_ar[s][p][CoefW-1:LowW]);
          s1_high[s][p][3] <= high_part(s0_xr[p], s0_ai[s][p][CoefW-1:LowW]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          for (int k = 0; k < 4; k++) begin
            s2_product[s][p][k] <= (ProductW'(s1_high[s][p][k]) <<< LowW) + ProductW'(s1_low[s][p][k]);
          end
        end
      end
    end
  end

  // stage 3: conj(held) * x in Gram mode, x * coef in projection mode
  logic                        s3_valid;
  logic                        s3_first;
  gram_mode_e                  s3_mode;
  logic signed [ProjTermW-1:0] s3_re    [2][Pixels];
  logic signed [ProjTermW-1:0] s3_im    [2][Pixels];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_first <= s2_first;
    s3_mode  <= s2_mode;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          if (s2_mode == ModeGram) begin
            s3_re[s][p] <= ProjTermW'(s2_product[s][p][0]) + ProjTermW'(s2_product[s][p][1]);
            s3_im[s][p] <= ProjTermW'(s2_product[s][p][2]) - ProjTermW'(s2_product[s][p][3]);
          end else begin
            s3_re[s][p] <= ProjTermW'(s2_product[s][p][0]) - ProjTermW'(s2_product[s][p][1]);
            s3_im[s][p] <= ProjTermW'(s2_product[s][p][2]) + ProjTermW'(s2_product[s][p][3]);
          end
        end
      end
    end
  end

  // Gram mode: adder tree, one level per stage
  logic                        tree_valid[TreeLevels+1];
  logic signed [GramTreeW-1:0] tree_re   [TreeLevels+1] [2][Pixels];
  logic signed [GramTreeW-1:0] tree_im   [TreeLevels+1] [2][Pixels];

  assign tree_valid[0] = s3_valid && (s3_mode == ModeGram);
  for (genvar s = 0; s < 2; s++) begin : g_tree_leaf
    for (genvar p = 0; p < Pixels; p++) begin : g_pixel
      assign tree_re[0][s][p] = GramTreeW'(s3_re[s][p]);
      assign tree_im[0][s][p] = GramTreeW'(s3_im[s][p]);
    end
  end

  for (genvar level = 0; level < TreeLevels; level++) begin : g_tree
    localparam int unsigned Nodes = Pixels >> (level + 1);
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_valid[level+1] <= 1'b0;
      end else begin
        tree_valid[level+1] <= tree_valid[level];
      end
    end
    for (genvar s = 0; s < 2; s++) begin : g_set
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        always_ff @(posedge clk) begin
          if (tree_valid[level]) begin
            tree_re[level+1][s][node] <= tree_re[level][s][2*node] + tree_re[level][s][2*node+1];
            tree_im[level+1][s][node] <= tree_im[level][s][2*node] + tree_im[level][s][2*node+1];
          end
        end
      end
      for (genvar node = Nodes; node < Pixels; node++) begin : g_idle
        assign tree_re[level+1][s][node] = '0;
        assign tree_im[level+1][s][node] = '0;
      end
    end
  end

  assign sum_valid = tree_valid[TreeLevels];
  for (genvar s = 0; s < 2; s++) begin : g_sum
    assign sum_re[s] = GramW'(tree_re[TreeLevels][s][0]);
    assign sum_im[s] = GramW'(tree_im[TreeLevels][s][0]);
  end

  // projection mode: accumulate over the frames of a pass
  always_ff @(posedge clk) begin
    if (s3_valid && s3_mode == ModeProject) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          acc[s][p].re <= s3_first ? ProjAccW'(s3_re[s][p]) : acc[s][p].re + ProjAccW'(s3_re[s][p]);
          acc[s][p].im <= s3_first ? ProjAccW'(s3_im[s][p]) : acc[s][p].im + ProjAccW'(s3_im[s][p]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  tree_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_valid[0] |-> s3_re[0][0] == ProjTermW'(GramTermW'(s3_re[0][0])));
`endif

endmodule
