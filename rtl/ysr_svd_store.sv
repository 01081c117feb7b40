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
  import ysr_svd_pkg::StorePortStages;
  import ysr_svd_pkg::GramReadLatency;
  import ysr_svd_pkg::GramWriteLatency;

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

  // reversal flag and size, copied next to the port decode
  logic map_reverse_q;
  logic [SizeW-1:0] map_size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_reverse_q <= 1'b0;
      map_size_q <= '0;
    end else begin
      map_reverse_q <= map_reverse;
      map_size_q <= map_size;
    end
  end

  // projection columns in the solver's final layout
  logic [FrameW-1:0] col_a_phys;
  logic [FrameW-1:0] col_b_phys;
  logic [FrameW-1:0] diag_phys;

  assign col_a_phys = map_reverse_q ? FrameW'(map_size_q - SizeW'(1) - SizeW'(p_rd_col_a)) : p_rd_col_a;
  assign col_b_phys = map_reverse_q ? FrameW'(map_size_q - SizeW'(1) - SizeW'(p_rd_col_b)) : p_rd_col_b;
  assign diag_phys = map_reverse_q ? FrameW'(map_size_q - SizeW'(1) - SizeW'(p_diag_index)) : p_diag_index;

  // port entries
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

  // first port stage: bank and address of each entry
  logic gram_rd_q;
  logic [1:0] gram_wr_q;
  logic proj_rd_q;
  logic diag_rd_q;
  bank_index_t gram_rd_bank_q[2];
  bank_index_t gram_wr_bank_q[2];
  bank_index_t proj_bank_q[2];
  logic [AddrW-1:0] gram_rd_addr_q;
  logic [AddrW-1:0] gram_wr_addr_q;
  logic [AddrW-1:0] proj_addr_q[2];
  gram_entry_t gram_wr_data_q[2];
  logic [FrameW-1:0] diag_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_rd_q <= 1'b0;
      gram_wr_q <= '0;
      proj_rd_q <= 1'b0;
      diag_rd_q <= 1'b0;
    end else begin
      gram_rd_q <= g_rd_valid;
      gram_wr_q <= g_wr_valid ? g_wr_mask : 2'b00;
      proj_rd_q <= p_rd_valid;
      diag_rd_q <= p_diag_valid;
    end
  end

  always_ff @(posedge clk) begin
    gram_rd_bank_q <= gram_rd_bank;
    gram_wr_bank_q <= gram_wr_bank;
    proj_bank_q[0] <= proj_bank_a;
    proj_bank_q[1] <= proj_bank_b;
    gram_rd_addr_q <= AddrW'(entry_addr(g_rd_row, g_rd_col));
    gram_wr_addr_q <= AddrW'(entry_addr(g_wr_row, g_wr_col));
    proj_addr_q[0] <= AddrW'(entry_addr(p_rd_row, col_a_phys));
    proj_addr_q[1] <= AddrW'(entry_addr(p_rd_row_b, col_b_phys));
    gram_wr_data_q <= g_wr_data;
    diag_index_q <= diag_phys;
  end

  // second port stage: one request per bank, registered at the bank; the addresses that every bank takes alike
  // are kept apart, because one register would drive the word selects of all banks
  logic [Banks-1:0] port_a_rd_q;
  logic [AddrW-1:0] port_a_rd_addr_q[Banks];
  logic [Banks-1:0] port_a_wr_q;
  (* keep *) logic [AddrW-1:0] port_a_wr_addr_q[Banks];
  store_word_t port_a_wr_data_q[Banks];
  logic [Banks-1:0] port_v_rd_q;
  (* keep *) logic [AddrW-1:0] port_v_rd_addr_q[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_port
    localparam bank_index_t Index = bank_index_t'(bank);
    // the row bit of the bank picks the half of a Gram write
    localparam int unsigned Half = bank / (Banks / 2);

    logic gram_rd_hit;
    logic proj_a_hit;
    logic proj_v_hit;

    assign gram_rd_hit = gram_rd_q && (gram_rd_bank_q[0] == Index || gram_rd_bank_q[1] == Index);
    assign proj_a_hit = proj_rd_q && (proj_bank_q[1] == Index);
    assign proj_v_hit = proj_rd_q && (proj_bank_q[0] == Index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_a_rd_q[bank] <= 1'b0;
        port_a_wr_q[bank] <= 1'b0;
        port_v_rd_q[bank] <= 1'b0;
      end else begin
        port_a_rd_q[bank] <= gram_rd_hit || proj_a_hit;
        port_a_wr_q[bank] <= gram_wr_q[Half] && (gram_wr_bank_q[Half] == Index);
        port_v_rd_q[bank] <= proj_v_hit;
      end
    end

    always_ff @(posedge clk) begin
      port_a_rd_addr_q[bank] <= proj_a_hit ? proj_addr_q[1] : gram_rd_addr_q;
      port_a_wr_addr_q[bank] <= gram_wr_addr_q;
      port_a_wr_data_q[bank] <= gram_wr_data_q[Half];
      port_v_rd_addr_q[bank] <= proj_addr_q[0];
    end
  end

  // bank requests, the port stage in front of the solver
  logic [Banks-1:0] a_rd_en;
  logic [AddrW-1:0] a_rd_addr[Banks];
  logic [Banks-1:0] a_wr_en;
  logic [AddrW-1:0] a_wr_addr[Banks];
  store_word_t a_wr_data[Banks];
  logic [Banks-1:0] v_rd_en;
  logic [AddrW-1:0] v_rd_addr[Banks];
  logic [Banks-1:0] v_wr_en;
  logic [AddrW-1:0] v_wr_addr[Banks];
  store_word_t v_wr_data[Banks];

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      a_rd_en[bank] = (solver_active && a_req.rd_en[bank]) || port_a_rd_q[bank];
      a_rd_addr[bank] = port_a_rd_q[bank] ? port_a_rd_addr_q[bank] : AddrW'(a_req.rd_addr[bank]);
      a_wr_en[bank] = (solver_active && a_req.wr_en[bank]) || port_a_wr_q[bank];
      a_wr_addr[bank] = port_a_wr_q[bank] ? port_a_wr_addr_q[bank] : AddrW'(a_req.wr_addr[bank]);
      a_wr_data[bank] = port_a_wr_q[bank] ? port_a_wr_data_q[bank] : a_req.wr_data[bank];
      v_rd_en[bank] = (solver_active && v_req.rd_en[bank]) || port_v_rd_q[bank];
      v_rd_addr[bank] = port_v_rd_q[bank] ? port_v_rd_addr_q[bank] : AddrW'(v_req.rd_addr[bank]);
      v_wr_en[bank] = solver_active && v_req.wr_en[bank];
      v_wr_addr[bank] = AddrW'(v_req.wr_addr[bank]);
      v_wr_data[bank] = v_req.wr_data[bank];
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
        .raddr(a_rd_addr[bank]),
        .rdata(a_rd_data[bank]),
        .we   (a_wr_en[bank]),
        .waddr(a_wr_addr[bank]),
        .wdata(a_wr_data[bank])
    );

    ysr_ram_1r1w #(
        .Depth(Depth),
        .Width(2 * Fp32W)
    ) u_v (
        .clk  (clk),
        .re   (v_rd_en[bank]),
        .raddr(v_rd_addr[bank]),
        .rdata(v_word),
        .we   (v_wr_en[bank]),
        .waddr(v_wr_addr[bank]),
        .wdata(v_wr_data[bank][2*Fp32W-1:0])
    );

    assign v_rd_data[bank] = {{(StoreEntryW - 2 * Fp32W) {1'b0}}, v_word};
    assign a_rsp.rd_data[bank] = a_rd_data[bank];
    assign v_rsp.rd_data[bank] = v_rd_data[bank];
  end

  // eigenvalues, even and odd index
  logic [1:0] diag_rd_en_q;
  logic [DiagAddrW-1:0] diag_addr_q;
  logic [31:0] diag_word[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_rd_en_q <= '0;
    end else begin
      diag_rd_en_q[0] <= diag_rd_q && !diag_index_q[0];
      diag_rd_en_q[1] <= diag_rd_q && diag_index_q[0];
    end
  end

  always_ff @(posedge clk) begin
    diag_addr_q <= DiagAddrW'(diag_index_q >> 1);
  end

  for (genvar half = 0; half < 2; half++) begin : g_diag
    ysr_ram_1r1w #(
        .Depth(BlocksMax),
        .Width(32)
    ) u_diag (
        .clk  (clk),
        .re   (diag_rd_en_q[half]),
        .raddr(diag_addr_q),
        .rdata(diag_word[half]),
        .we   (d_wr_valid),
        .waddr(DiagAddrW'(d_wr_block)),
        .wdata(d_wr_data[half])
    );
  end

  // return path, registered
  // the bank of each return is held as one pick flag per bank, kept apart in synthesis, because a single
  // bank index in front of the 64-to-1 select of every bit misses the clock after layout
  bank_index_t gram_bank_held[2];
  bank_index_t proj_bank_held[2];
  (* keep *) logic [Banks-1:0] gram_pick[2];
  (* keep *) logic [Banks-1:0] proj_pick_v;
  (* keep *) logic [Banks-1:0] proj_pick_a;
  logic diag_odd_held[2];
  store_word_t gram_word[2];
  cfp32_t proj_word_a;
  cfp32_t proj_word_b;

  always_ff @(posedge clk) begin
    gram_bank_held <= gram_rd_bank_q;
    proj_bank_held <= proj_bank_q;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int half = 0; half < 2; half++) begin
        gram_pick[half][bank] <= gram_bank_held[half] == bank_index_t'(bank);
      end
      proj_pick_v[bank] <= proj_bank_held[0] == bank_index_t'(bank);
      proj_pick_a[bank] <= proj_bank_held[1] == bank_index_t'(bank);
    end
    diag_odd_held[0] <= diag_index_q[0];
    diag_odd_held[1] <= diag_odd_held[0];
  end

  always_comb begin
    gram_word = '{default: '0};
    proj_word_a = '0;
    proj_word_b = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int half = 0; half < 2; half++) begin
        gram_word[half] |= a_rd_data[bank] & {StoreEntryW{gram_pick[half][bank]}};
      end
      proj_word_a |= v_rd_data[bank][2*Fp32W-1:0] & {(2 * Fp32W) {proj_pick_v[bank]}};
      proj_word_b |= a_rd_data[bank][2*Fp32W-1:0] & {(2 * Fp32W) {proj_pick_a[bank]}};
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      g_rd_data[half] <= gram_entry_t'(gram_word[half]);
    end
    p_rd_a <= proj_word_a;
    p_rd_b <= proj_word_b;
    p_diag <= diag_word[diag_odd_held[1]];
  end

  if (GramReadLatency != StorePortStages + 2 || GramWriteLatency != StorePortStages) begin : g_latency_mismatch
    $error("ysr_svd_store: port latencies do not match the port stages");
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

  // the solver starts only once the port stages have written their last entry
  port_stages_empty_for_solver :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_active |-> !(gram_rd_q || gram_wr_q != '0 || proj_rd_q || diag_rd_q)
                        && port_a_rd_q == '0 && port_a_wr_q == '0 && port_v_rd_q == '0
                        && diag_rd_en_q == '0);

  // the port decode takes the copies, which must hold the solver's final layout
  reversal_copy_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p_rd_valid || p_diag_valid) |-> map_reverse_q == map_reverse && map_size_q == map_size);

  port_requests_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(port_a_rd_q) <= 2 && $countones(port_a_wr_q) <= 2 && $countones(port_v_rd_q) <= 1
      && $countones(diag_rd_en_q) <= 1);

  port_requests_follow_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (g_rd_valid |=> ##1 $countones(port_a_rd_q) == 2)
      and (p_rd_valid |=> ##1 port_v_rd_q != '0 && port_a_rd_q != '0)
      and (g_wr_valid |=> ##1 $countones(port_a_wr_q) == $countones($past(g_wr_mask, 2)))
      and (p_diag_valid |=> ##1 diag_rd_en_q != '0));

endmodule
