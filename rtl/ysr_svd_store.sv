module ysr_svd_store #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type bank_req_t = ysr_jacobi_pkg::bank_req_t,
    parameter type bank_rsp_t = ysr_jacobi_pkg::bank_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // gram port
    input  logic                                    g_rd_valid,
    input  logic                   [ysr_pkg::FrameW-1:0] g_rd_row,
    input  logic                   [ysr_pkg::FrameW-1:0] g_rd_col,
    output ysr_pkg::gram_entry_t                    g_rd_data [2],
    input  logic                                    g_wr_valid,
    input  logic                   [ysr_pkg::FrameW-1:0] g_wr_row,
    input  logic                   [ysr_pkg::FrameW-1:0] g_wr_col,
    input  logic                   [               1:0] g_wr_mask,
    input  ysr_pkg::gram_entry_t                    g_wr_data [2],
    // projection port
    input  logic                                    p_rd_valid,
    input  logic                   [ysr_pkg::FrameW-1:0] p_rd_row,
    input  logic                   [ysr_pkg::FrameW-1:0] p_rd_row_b,
    input  logic                   [ysr_pkg::FrameW-1:0] p_rd_col_a,
    input  logic                   [ysr_pkg::FrameW-1:0] p_rd_col_b,
    output ysr_pkg::cfp32_t                         p_rd_a,
    output ysr_pkg::cfp32_t                         p_rd_b,
    input  logic                                    p_diag_valid,
    input  logic                   [ysr_pkg::FrameW-1:0] p_diag_index,
    output logic                   [              31:0] p_diag,
    // solver port
    input  logic                                    solver_active,
    input  bank_req_t                               a_req,
    output bank_rsp_t                               a_rsp,
    input  bank_req_t                               v_req,
    output bank_rsp_t                               v_rsp,
    input  logic                                    d_wr_valid,
    input  logic [ysr_jacobi_pkg::BlockW-1:0]       d_wr_block,
    input  logic                   [              31:0] d_wr_data [2],
    input  logic                                    map_reverse,
    input  logic [ysr_jacobi_pkg::SizeW-1:0]        map_size
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned BlocksMax = Cfg.max_frames / 2;
  localparam int unsigned ColGroups = (BlocksMax + BankGroups - 1) / BankGroups;
  localparam int unsigned Depth = BlocksMax * ColGroups;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned DiagAddrW = (BlocksMax > 1) ? $clog2(BlocksMax) : 1;

  typedef logic [$clog2(Banks)-1:0] bank_index_t;

  // the bank depends on the low five bits of the row and column only
  function automatic bank_index_t bank_of(logic [4:0] row, logic [4:0] col);
    return bank_index_t'({row[0], col[0], group_of(row[4:1], col[4:1])});
  endfunction

  function automatic bank_addr_t entry_addr(logic [FrameW-1:0] row, logic [FrameW-1:0] col);
    return addr_of(BlockW'(row >> 1), BlockW'(col >> 1), ColGroups);
  endfunction

  // projection columns in the solver's final layout
  logic [FrameW-1:0] col_a_phys;
  logic [FrameW-1:0] col_b_phys;
  logic [FrameW-1:0] diag_phys;

  assign col_a_phys = map_reverse ? FrameW'(map_size - SizeW'(1) - SizeW'(p_rd_col_a)) : p_rd_col_a;
  assign col_b_phys = map_reverse ? FrameW'(map_size - SizeW'(1) - SizeW'(p_rd_col_b)) : p_rd_col_b;
  assign diag_phys = map_reverse ? FrameW'(map_size - SizeW'(1) - SizeW'(p_diag_index)) : p_diag_index;

  // bank requests
  bank_index_t gram_rd_bank[2];
  bank_index_t gram_wr_bank[2];
  bank_index_t proj_bank_a;
  bank_index_t proj_bank_b;

  assign gram_rd_bank[0] = bank_of(g_rd_row[4:0], g_rd_col[4:0]);
  assign gram_rd_bank[1] = bank_of(g_rd_row[4:0] | 5'd1, g_rd_col[4:0]);
  assign gram_wr_bank[0] = bank_of(g_wr_row[4:0], g_wr_col[4:0]);
  assign gram_wr_bank[1] = bank_of(g_wr_row[4:0] | 5'd1, g_wr_col[4:0]);
  assign proj_bank_a = bank_of(p_rd_row[4:0], col_a_phys[4:0]);
  assign proj_bank_b = bank_of(p_rd_row_b[4:0], col_b_phys[4:0]);

  logic [Banks-1:0] a_rd_en;
  bank_addr_t a_rd_addr[Banks];
  logic [Banks-1:0] a_wr_en;
  bank_addr_t a_wr_addr[Banks];
  store_word_t a_wr_data[Banks];
  logic [Banks-1:0] v_rd_en;
  bank_addr_t v_rd_addr[Banks];
  logic [Banks-1:0] v_wr_en;
  bank_addr_t v_wr_addr[Banks];
  store_word_t v_wr_data[Banks];

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      a_rd_en[bank] = solver_active && a_req.rd_en[bank];
      a_rd_addr[bank] = a_req.rd_addr[bank];
      a_wr_en[bank] = solver_active && a_req.wr_en[bank];
      a_wr_addr[bank] = a_req.wr_addr[bank];
      a_wr_data[bank] = a_req.wr_data[bank];
      v_rd_en[bank] = solver_active && v_req.rd_en[bank];
      v_rd_addr[bank] = v_req.rd_addr[bank];
      v_wr_en[bank] = solver_active && v_req.wr_en[bank];
      v_wr_addr[bank] = v_req.wr_addr[bank];
      v_wr_data[bank] = v_req.wr_data[bank];
    end
    if (!solver_active) begin
      for (int half = 0; half < 2; half++) begin
        if (g_rd_valid) begin
          a_rd_en[gram_rd_bank[half]] = 1'b1;
          a_rd_addr[gram_rd_bank[half]] = entry_addr(g_rd_row, g_rd_col);
        end
        if (g_wr_valid && g_wr_mask[half]) begin
          a_wr_en[gram_wr_bank[half]] = 1'b1;
          a_wr_addr[gram_wr_bank[half]] = entry_addr(g_wr_row, g_wr_col);
          a_wr_data[gram_wr_bank[half]] = g_wr_data[half];
        end
      end
      if (p_rd_valid) begin
        v_rd_en[proj_bank_a] = 1'b1;
        v_rd_addr[proj_bank_a] = entry_addr(p_rd_row, col_a_phys);
        a_rd_en[proj_bank_b] = 1'b1;
        a_rd_addr[proj_bank_b] = entry_addr(p_rd_row_b, col_b_phys);
      end
    end
  end

  // banks
  store_word_t a_rd_data[Banks];
  store_word_t v_rd_data[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [2*Fp32W-1:0] v_word;

    ysr_ram_1r1w #(
        .Depth(Depth),
        .Width(StoreEntryW)
    ) u_a (
        .clk  (clk),
        .re   (a_rd_en[bank]),
        .raddr(AddrW'(a_rd_addr[bank])),
        .rdata(a_rd_data[bank]),
        .we   (a_wr_en[bank]),
        .waddr(AddrW'(a_wr_addr[bank])),
        .wdata(a_wr_data[bank])
    );

    ysr_ram_1r1w #(
        .Depth(Depth),
        .Width(2 * Fp32W)
    ) u_v (
        .clk  (clk),
        .re   (v_rd_en[bank]),
        .raddr(AddrW'(v_rd_addr[bank])),
        .rdata(v_word),
        .we   (v_wr_en[bank]),
        .waddr(AddrW'(v_wr_addr[bank])),
        .wdata(v_wr_data[bank][2*Fp32W-1:0])
    );

    assign v_rd_data[bank] = {{(StoreEntryW - 2 * Fp32W) {1'b0}}, v_word};
    assign a_rsp.rd_data[bank] = a_rd_data[bank];
    assign v_rsp.rd_data[bank] = v_rd_data[bank];
  end

  // eigenvalues, even and odd index
  logic [31:0] diag_word[2];
  logic diag_odd;

  for (genvar half = 0; half < 2; half++) begin : g_diag
    ysr_ram_1r1w #(
        .Depth(BlocksMax),
        .Width(32)
    ) u_diag (
        .clk  (clk),
        .re   (p_diag_valid && (diag_phys[0] == 1'(half))),
        .raddr(DiagAddrW'(diag_phys >> 1)),
        .rdata(diag_word[half]),
        .we   (d_wr_valid),
        .waddr(DiagAddrW'(d_wr_block)),
        .wdata(d_wr_data[half])
    );
  end

  // return path, registered
  bank_index_t gram_bank_held[2];
  bank_index_t proj_bank_held[2];

  always_ff @(posedge clk) begin
    gram_bank_held <= gram_rd_bank;
    proj_bank_held[0] <= proj_bank_a;
    proj_bank_held[1] <= proj_bank_b;
    diag_odd <= diag_phys[0];
    for (int half = 0; half < 2; half++) begin
      g_rd_data[half] <= a_rd_data[gram_bank_held[half]];
    end
    p_rd_a <= v_rd_data[proj_bank_held[0]][2*Fp32W-1:0];
    p_rd_b <= a_rd_data[proj_bank_held[1]][2*Fp32W-1:0];
    p_diag <= diag_word[diag_odd];
  end

  // each bank serves one read and one write per cycle
  gram_rows_even :
  assert property (@(posedge clk) disable iff (!rst_n) (g_rd_valid |-> !g_rd_row[0])
                                                    and (g_wr_valid |-> !g_wr_row[0]));

  phases_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_active |-> !(g_rd_valid || g_wr_valid || p_rd_valid || p_diag_valid));

  gram_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_rd_valid |-> gram_rd_bank[0] != gram_rd_bank[1])
      and (g_wr_valid |-> gram_wr_bank[0] != gram_wr_bank[1]));

endmodule
