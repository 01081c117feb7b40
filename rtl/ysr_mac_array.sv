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
    input coef_t      coef_row[Pixels],
    input iq16_t      vector  [     2],

    // Gram mode: one conjugated product sum per operand set
    output logic                    sum_valid,
    output logic signed [GramW-1:0] sum_re   [2],
    output logic signed [GramW-1:0] sum_im   [2],

    // projection and reconstruction modes: one accumulator per pixel and operand set
    output proj_acc_t acc[2][Pixels]
);

  localparam int unsigned LowW = 15;
  localparam int unsigned HighW = CoefW - LowW;
  localparam int unsigned LowProductW = PixelCompW + LowW + 1;
  localparam int unsigned HighProductW = PixelCompW + HighW;
  localparam int unsigned MiddleW = LowProductW - LowW + 1;
  localparam int unsigned TermHighW = ProjTermW - LowW;

  typedef logic signed [CoefW-1:0] operand_t;
  typedef logic signed [PixelCompW-1:0] pixel_comp_t;

  localparam pixel_comp_t MostNegative = {1'b1, {(PixelCompW - 1) {1'b0}}};

  // stage 0: operands per pixel and set
  // the 16-bit operand has one register per set, kept apart in synthesis, because one register in front of
  // the products of both sets misses the clock in the full design
  logic        s0_valid;
  logic        s0_first;
  gram_mode_e  s0_mode;
  (* keep *)pixel_comp_t s0_xr    [2][Pixels];
  (* keep *)pixel_comp_t s0_xi    [2][Pixels];
  operand_t    s0_ar    [2][Pixels];
  operand_t    s0_ai    [2][Pixels];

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
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          unique case (mode)
            ModeGram: begin
              s0_xr[s][p] <= row[p].i;
              s0_xi[s][p] <= row[p].q;
              s0_ar[s][p] <= operand_t'(held[s][p].i);
              s0_ai[s][p] <= -operand_t'(held[s][p].q);
            end
            ModeReconstruct: begin
              s0_xr[s][p] <= vector[s].i;
              s0_xi[s][p] <= -vector[s].q;
              s0_ar[s][p] <= coef_row[p].re;
              s0_ai[s][p] <= coef_row[p].im;
            end
            default: begin
              s0_xr[s][p] <= row[p].i;
              s0_xi[s][p] <= row[p].q;
              s0_ar[s][p] <= coef[s].re;
              s0_ai[s][p] <= coef[s].im;
            end
          endcase
        end
      end
    end
  end

  // stage 1: each 16x24 product as a 16x16 product of the unsigned low operand bits and a 16x9 product of
  // the signed high bits
  // stage 2: the complex sums of the partial products in three slices, the low slice with its carry
  logic                           s1_valid;
  logic                           s1_first;
  gram_mode_e                     s1_mode;
  logic                           s2_valid;
  logic                           s2_first;
  gram_mode_e                     s2_mode;
  logic signed [ LowProductW-1:0] s1_low      [2][Pixels] [4];
  logic signed [HighProductW-1:0] s1_high     [2][Pixels] [4];
  logic        [        LowW-1:0] s2_low_re   [2][Pixels];
  logic        [        LowW-1:0] s2_low_im   [2][Pixels];
  logic                           s2_carry_re [2][Pixels];
  logic                           s2_carry_im [2][Pixels];
  logic signed [     MiddleW-1:0] s2_middle_re[2][Pixels];
  logic signed [     MiddleW-1:0] s2_middle_im[2][Pixels];
  logic signed [  HighProductW:0] s2_high_re  [2][Pixels];
  logic signed [  HighProductW:0] s2_high_im  [2][Pixels];

  function automatic logic signed [LowProductW-1:0] low_part(pixel_comp_t x, logic [LowW-1:0] a);
    return LowProductW'(x) * $signed({1'b0, a});
  endfunction

  function automatic logic signed [HighProductW-1:0] high_part(pixel_comp_t x,
                                                               logic signed [HighW-1:0] a);
    return HighProductW'(x) * a;
  endfunction

  // bits above LowW of a low partial product, sign extended by one
  function automatic logic signed [MiddleW-1:0] middle(logic signed [LowProductW-1:0] product);
    return $signed({product[LowProductW-1], product[LowProductW-1:LowW]});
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
          s1_low[s][p][0]  <= low_part(s0_xr[s][p], s0_ar[s][p][LowW-1:0]);
          s1_low[s][p][1]  <= low_part(s0_xi[s][p], s0_ai[s][p][LowW-1:0]);
          s1_low[s][p][2]  <= low_part(s0_xi[s][p], s0_ar[s][p][LowW-1:0]);
          s1_low[s][p][3]  <= low_part(s0_xr[s][p], s0_ai[s][p][LowW-1:0]);
          s1_high[s][p][0] <= high_part(s0_xr[s][p], s0_ar[s][p][CoefW-1:LowW]);
          s1_high[s][p][1] <= high_part(s0_xi[s][p], s0_ai[s][p][CoefW-1:LowW]);
          s1_high[s][p][2] <= high_part(s0_xi[s][p], s0_ar[s][p][CoefW-1:LowW]);
          s1_high[s][p][3] <= high_part(s0_xr[s][p], s0_ai[s][p][CoefW-1:LowW]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          // re subtracts as x + ~y + 1, with the carry into the low slice
          {s2_carry_re[s][p], s2_low_re[s][p]} <= {1'b0, s1_low[s][p][0][LowW-1:0]} +
              {1'b0, ~s1_low[s][p][1][LowW-1:0]} + (LowW + 1)'(1);
          s2_middle_re[s][p] <= middle(s1_low[s][p][0]) + ~middle(s1_low[s][p][1]);
          s2_high_re[s][p] <= (HighProductW + 1)'(s1_high[s][p][0]) - (HighProductW + 1)'(s1_high[s][p][1]);

          {s2_carry_im[s][p], s2_low_im[s][p]} <= {1'b0, s1_low[s][p][2][LowW-1:0]} +
              {1'b0, s1_low[s][p][3][LowW-1:0]};
          s2_middle_im[s][p] <= middle(s1_low[s][p][2]) + middle(s1_low[s][p][3]);
          s2_high_im[s][p] <= (HighProductW + 1)'(s1_high[s][p][2]) + (HighProductW + 1)'(s1_high[s][p][3]);
        end
      end
    end
  end

  // stage 3: x * conj(held) in Gram mode, x * coef in projection mode, conj(vector) * coef_row in
  // reconstruction mode
  // the conjugated operand enters stage 0 already negated, so every mode shares stages 2 and 3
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

  // the join selects between two sums of its upper half by the carry of its lower half, because the
  // 26-bit add with the low slice carry misses the clock as one carry chain
  localparam int unsigned JoinLowW = TermHighW / 2;
  localparam int unsigned JoinHighW = TermHighW - JoinLowW;

  function automatic logic [TermHighW-1:0] join_high(
      logic signed [HighProductW:0] high, logic signed [MiddleW-1:0] middle_sum, logic carry);
    logic [TermHighW-1:0] high_ext;
    logic [TermHighW-1:0] middle_ext;
    logic [JoinLowW:0] lower;
    logic [JoinHighW-1:0] upper;
    high_ext = TermHighW'(high);
    middle_ext = TermHighW'(middle_sum);
    lower = (JoinLowW + 1)'(high_ext[JoinLowW-1:0]) + (JoinLowW + 1)'(middle_ext[JoinLowW-1:0]) +
        (JoinLowW + 1)'(carry);
    upper = lower[JoinLowW] ?
        high_ext[TermHighW-1:JoinLowW] + middle_ext[TermHighW-1:JoinLowW] + JoinHighW'(1) :
        high_ext[TermHighW-1:JoinLowW] + middle_ext[TermHighW-1:JoinLowW];
    return {upper, lower[JoinLowW-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          s3_re[s][p] <= {
            join_high(s2_high_re[s][p], s2_middle_re[s][p], s2_carry_re[s][p]), s2_low_re[s][p]
          };
          s3_im[s][p] <= {
            join_high(s2_high_im[s][p], s2_middle_im[s][p], s2_carry_im[s][p]), s2_low_im[s][p]
          };
        end
      end
    end
  end

  // Gram mode: adder tree, one level per stage
  // every add is split at the middle bit, and the high half follows one stage later with the registered
  // carry, because a full-width add per stage misses the clock in the layout build
  localparam int unsigned TreeLowW = GramTreeW / 2;
  localparam int unsigned TreeHighW = GramTreeW - TreeLowW;
  localparam int unsigned RootLowW = TreeHighW / 2;
  localparam int unsigned RootHighW = TreeHighW - RootLowW;

  logic                 tree_valid   [TreeLevels+3];
  logic [ TreeLowW-1:0] tree_low_re  [TreeLevels+1] [2][Pixels];
  logic [ TreeLowW-1:0] tree_low_im  [TreeLevels+1] [2][Pixels];
  logic                 tree_carry_re[TreeLevels+1] [2][Pixels];
  logic                 tree_carry_im[TreeLevels+1] [2][Pixels];
  logic [TreeHighW-1:0] tree_high_re [  TreeLevels] [2][Pixels];
  logic [TreeHighW-1:0] tree_high_im [  TreeLevels] [2][Pixels];

  assign tree_valid[0] = s3_valid && (s3_mode == ModeGram);

  for (genvar level = TreeLevels; level < TreeLevels + 2; level++) begin : g_root_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_valid[level+1] <= 1'b0;
      end else begin
        tree_valid[level+1] <= tree_valid[level];
      end
    end
  end

  // leaves: the high half waits one stage for the carries of level 0
  for (genvar s = 0; s < 2; s++) begin : g_tree_leaf
    for (genvar p = 0; p < Pixels; p++) begin : g_pixel
      logic [GramTreeW-1:0] leaf_re;
      logic [GramTreeW-1:0] leaf_im;

      assign leaf_re = GramTreeW'(s3_re[s][p]);
      assign leaf_im = GramTreeW'(s3_im[s][p]);
      assign tree_low_re[0][s][p] = leaf_re[TreeLowW-1:0];
      assign tree_low_im[0][s][p] = leaf_im[TreeLowW-1:0];
      assign tree_carry_re[0][s][p] = 1'b0;
      assign tree_carry_im[0][s][p] = 1'b0;

      always_ff @(posedge clk) begin
        if (tree_valid[0]) begin
          tree_high_re[0][s][p] <= leaf_re[GramTreeW-1:TreeLowW];
          tree_high_im[0][s][p] <= leaf_im[GramTreeW-1:TreeLowW];
        end
      end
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
            {tree_carry_re[level+1][s][node], tree_low_re[level+1][s][node]} <=
                (TreeLowW + 1)'(tree_low_re[level][s][2*node]) + (TreeLowW + 1)'(tree_low_re[level][s][2*node+1]);
            {tree_carry_im[level+1][s][node], tree_low_im[level+1][s][node]} <=
                (TreeLowW + 1)'(tree_low_im[level][s][2*node]) + (TreeLowW + 1)'(tree_low_im[level][s][2*node+1]);
          end
        end
      end
      for (genvar node = Nodes; node < Pixels; node++) begin : g_idle
        assign tree_low_re[level+1][s][node]   = '0;
        assign tree_low_im[level+1][s][node]   = '0;
        assign tree_carry_re[level+1][s][node] = 1'b0;
        assign tree_carry_im[level+1][s][node] = 1'b0;
      end
    end
  end

  // high halves of every level but the root
  for (genvar level = 0; level < TreeLevels - 1; level++) begin : g_tree_high
    localparam int unsigned Nodes = Pixels >> (level + 1);
    for (genvar s = 0; s < 2; s++) begin : g_set
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        always_ff @(posedge clk) begin
          if (tree_valid[level+1]) begin
            tree_high_re[level+1][s][node] <= tree_high_re[level][s][2*node] +
                tree_high_re[level][s][2*node+1] + TreeHighW'(tree_carry_re[level+1][s][node]);
            tree_high_im[level+1][s][node] <= tree_high_im[level][s][2*node] +
                tree_high_im[level][s][2*node+1] + TreeHighW'(tree_carry_im[level+1][s][node]);
          end
        end
      end
      for (genvar node = Nodes; node < Pixels; node++) begin : g_idle
        assign tree_high_re[level+1][s][node] = '0;
        assign tree_high_im[level+1][s][node] = '0;
      end
    end
  end

  // root: the high half is split once more and its upper part follows one stage later, because a 20-bit
  // add of the root was built as a carry chain that missed the clock in the layout build
  logic [ TreeLowW-1:0] root_low_re   [2];
  logic [ TreeLowW-1:0] root_low_im   [2];
  logic [ RootLowW-1:0] root_middle_re[2];
  logic [ RootLowW-1:0] root_middle_im[2];
  logic                 root_carry_re [2];
  logic                 root_carry_im [2];
  logic [RootHighW-1:0] root_upper_re [2] [2];
  logic [RootHighW-1:0] root_upper_im [2] [2];
  logic [ TreeLowW-1:0] sum_low_re    [2];
  logic [ TreeLowW-1:0] sum_low_im    [2];
  logic [ RootLowW-1:0] sum_middle_re [2];
  logic [ RootLowW-1:0] sum_middle_im [2];
  logic [RootHighW-1:0] sum_high_re   [2];
  logic [RootHighW-1:0] sum_high_im   [2];

  for (genvar s = 0; s < 2; s++) begin : g_root
    logic [TreeHighW-1:0] left_re;
    logic [TreeHighW-1:0] left_im;
    logic [TreeHighW-1:0] right_re;
    logic [TreeHighW-1:0] right_im;

    assign left_re  = tree_high_re[TreeLevels-1][s][0];
    assign left_im  = tree_high_im[TreeLevels-1][s][0];
    assign right_re = tree_high_re[TreeLevels-1][s][1];
    assign right_im = tree_high_im[TreeLevels-1][s][1];

    always_ff @(posedge clk) begin
      if (tree_valid[TreeLevels]) begin
        root_low_re[s] <= tree_low_re[TreeLevels][s][0];
        root_low_im[s] <= tree_low_im[TreeLevels][s][0];
        {root_carry_re[s], root_middle_re[s]} <= (RootLowW + 1)'(left_re[RootLowW-1:0]) +
            (RootLowW + 1)'(right_re[RootLowW-1:0]) + (RootLowW + 1)'(tree_carry_re[TreeLevels][s][0]);
        {root_carry_im[s], root_middle_im[s]} <= (RootLowW + 1)'(left_im[RootLowW-1:0]) +
            (RootLowW + 1)'(right_im[RootLowW-1:0]) + (RootLowW + 1)'(tree_carry_im[TreeLevels][s][0]);
        root_upper_re[s][0] <= left_re[TreeHighW-1:RootLowW];
        root_upper_re[s][1] <= right_re[TreeHighW-1:RootLowW];
        root_upper_im[s][0] <= left_im[TreeHighW-1:RootLowW];
        root_upper_im[s][1] <= right_im[TreeHighW-1:RootLowW];
      end
    end

    always_ff @(posedge clk) begin
      if (tree_valid[TreeLevels+1]) begin
        sum_low_re[s] <= root_low_re[s];
        sum_low_im[s] <= root_low_im[s];
        sum_middle_re[s] <= root_middle_re[s];
        sum_middle_im[s] <= root_middle_im[s];
        sum_high_re[s] <= root_upper_re[s][0] + root_upper_re[s][1] + RootHighW'(root_carry_re[s]);
        sum_high_im[s] <= root_upper_im[s][0] + root_upper_im[s][1] + RootHighW'(root_carry_im[s]);
      end
    end

    assign sum_re[s] = GramW'($signed({sum_high_re[s], sum_middle_re[s], sum_low_re[s]}));
    assign sum_im[s] = GramW'($signed({sum_high_im[s], sum_middle_im[s], sum_low_im[s]}));
  end

  assign sum_valid = tree_valid[TreeLevels+2];

  // projection and reconstruction modes: accumulate over the frames of a pass
  // every accumulator is split at the middle bit, and the carry out of the low half is added into the high
  // half with the next frame, because a full-width add misses the clock in the layout build. The pending carry
  // of the last frame is added on the way out, and a first frame drops the carry of the pass before.
  localparam int unsigned AccLowW = ProjAccW / 2;
  localparam int unsigned AccHighW = ProjAccW - AccLowW;

  // stage 4: the accumulators take the products from registers of their own, one stage behind stage 3,
  // because the product registers also feed the adder tree and the accumulate straight from them missed the
  // clock in the synthesis of the reduced top
  logic                        s3_accumulate;
  logic                        s4_valid;
  logic                        s4_first;
  logic signed [ProjTermW-1:0] s4_re    [2][Pixels];
  logic signed [ProjTermW-1:0] s4_im    [2][Pixels];

  assign s3_accumulate = s3_valid && (s3_mode == ModeProject || s3_mode == ModeReconstruct);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_accumulate;
    end
  end

  always_ff @(posedge clk) begin
    s4_first <= s3_first;
    if (s3_accumulate) begin
      s4_re <= s3_re;
      s4_im <= s3_im;
    end
  end

  logic [ProjAccW-1:0] term_re     [2][Pixels];
  logic [ProjAccW-1:0] term_im     [2][Pixels];
  logic [ AccLowW-1:0] acc_low_re  [2][Pixels];
  logic [ AccLowW-1:0] acc_low_im  [2][Pixels];
  logic [AccHighW-1:0] acc_high_re [2][Pixels];
  logic [AccHighW-1:0] acc_high_im [2][Pixels];
  logic                acc_carry_re[2][Pixels];
  logic                acc_carry_im[2][Pixels];

  for (genvar s = 0; s < 2; s++) begin : g_acc
    for (genvar p = 0; p < Pixels; p++) begin : g_pixel
      assign term_re[s][p] = ProjAccW'(s4_re[s][p]);
      assign term_im[s][p] = ProjAccW'(s4_im[s][p]);

      always_ff @(posedge clk) begin
        if (s4_valid) begin
          if (s4_first) begin
            {acc_carry_re[s][p], acc_low_re[s][p]} <= (AccLowW + 1)'(term_re[s][p][AccLowW-1:0]);
            {acc_carry_im[s][p], acc_low_im[s][p]} <= (AccLowW + 1)'(term_im[s][p][AccLowW-1:0]);
            acc_high_re[s][p] <= term_re[s][p][ProjAccW-1:AccLowW];
            acc_high_im[s][p] <= term_im[s][p][ProjAccW-1:AccLowW];
          end else begin
            {acc_carry_re[s][p], acc_low_re[s][p]} <=
                (AccLowW + 1)'(acc_low_re[s][p]) + (AccLowW + 1)'(term_re[s][p][AccLowW-1:0]);
            {acc_carry_im[s][p], acc_low_im[s][p]} <=
                (AccLowW + 1)'(acc_low_im[s][p]) + (AccLowW + 1)'(term_im[s][p][AccLowW-1:0]);
            acc_high_re[s][p] <= acc_high_re[s][p] + term_re[s][p][ProjAccW-1:AccLowW] +
                AccHighW'(acc_carry_re[s][p]);
            acc_high_im[s][p] <= acc_high_im[s][p] + term_im[s][p][ProjAccW-1:AccLowW] +
                AccHighW'(acc_carry_im[s][p]);
          end
        end
      end

      assign acc[s][p].re = {acc_high_re[s][p] + AccHighW'(acc_carry_re[s][p]), acc_low_re[s][p]};
      assign acc[s][p].im = {acc_high_im[s][p] + AccHighW'(acc_carry_im[s][p]), acc_low_im[s][p]};
    end
  end

`ifndef SYNTHESIS
  tree_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_valid[0] |-> s3_re[0][0] == ProjTermW'(GramTermW'(s3_re[0][0])));

  mode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> mode inside {ModeGram, ModeProject, ModeReconstruct});

  // the vector enters conjugated as a 16-bit operand, which has no room for +32768
  vector_negatable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && mode == ModeReconstruct) |->
      vector[0].i != MostNegative && vector[0].q != MostNegative &&
      vector[1].i != MostNegative && vector[1].q != MostNegative);
`endif

endmodule
