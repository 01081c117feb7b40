module ysr_formal_dma_axi
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    localparam int unsigned Contexts = YsrFormalCfg.num_contexts,
    localparam int unsigned ReadSources = 2 * Contexts,
    localparam int unsigned WriteSources = Contexts + 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input axi_rsp_t                    m_axi_rsp,
    input logic     [ ReadSources-1:0] rd_valid,
    input dma_req_t                    rd_req       [ ReadSources],
    input logic     [WriteSources-1:0] wr_valid,
    input dma_req_t                    wr_req       [WriteSources],
    input logic     [WriteSources-1:0] wr_data_valid,
    input axi_w_t                      wr_data      [WriteSources],
    input logic     [    Contexts-1:0] dead,
    input logic     [    AxiAddrW-1:0] window_base  [    Contexts],
    input logic     [    AxiAddrW-1:0] window_limit [    Contexts],
    input logic     [      LimitW-1:0] read_limit   [    Contexts],
    input logic     [      LimitW-1:0] write_limit  [    Contexts],
    input logic                        r_hold
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned CtxIndexW = clog2_min1(Contexts);
  localparam int unsigned WideW = AxiAddrW + 2;

  axi_req_t m_axi_req;
  logic [ReadSources-1:0] rd_ready;
  logic [WriteSources-1:0] wr_ready;
  logic [WriteSources-1:0] wr_pop;
  logic r_valid;
  dma_rsp_t r_info;
  logic [AxiDataW-1:0] r_data;
  logic b_valid;
  dma_rsp_t b_info;
  logic save_aw_taken;
  ctx_t save_aw_ctx;
  logic [KillPorts-1:0] kill_valid;
  kill_t kill[KillPorts];
  logic [Contexts-1:0] write_full;
  logic [Contexts-1:0] outstanding;

  ysr_dma_axi #(
      .Cfg         (Cfg),
      .ReadSources (ReadSources),
      .WriteSources(WriteSources)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_req       (rd_req),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data      (wr_data),
      .wr_pop       (wr_pop),
      .dead         (dead),
      .window_base  (window_base),
      .window_limit (window_limit),
      .read_limit   (read_limit),
      .write_limit  (write_limit),
      .r_hold       (r_hold),
      .r_valid      (r_valid),
      .r_info       (r_info),
      .r_data       (r_data),
      .b_valid      (b_valid),
      .b_info       (b_info),
      .save_aw_taken(save_aw_taken),
      .save_aw_ctx  (save_aw_ctx),
      .kill_valid   (kill_valid),
      .kill         (kill),
      .write_full   (write_full),
      .outstanding  (outstanding)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // window registers of the context table, held for the run
  logic [AxiAddrW-1:0] base_last [Contexts];
  logic [AxiAddrW-1:0] limit_last[Contexts];

  always_ff @(posedge clk) begin
    base_last  <= window_base;
    limit_last <= window_limit;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && started) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        assume (window_base[c] == base_last[c] && window_limit[c] == limit_last[c]);
      end
    end
  end

  // window of a request by the context it names
  function automatic logic outside(dma_req_t req);
    logic [WideW-1:0] req_end;
    req_end = WideW'(req.addr) + ((WideW'(req.len) + WideW'(1)) << req.size);
    return 32'(req.ctx) >= Contexts || req.addr < window_base[req.ctx[CtxIndexW-1:0]] ||
        req_end > WideW'(window_limit[req.ctx[CtxIndexW-1:0]]);
  endfunction

  function automatic logic port_outside(logic [AxiIdW-1:0] id, logic [AxiAddrW-1:0] addr,
                                        logic [7:0] len, logic [2:0] size);
    dma_req_t req;
    req = '0;
    req.ctx = id[AxiIdW-1-:CtxW];
    req.addr = addr;
    req.len = len;
    req.size = size;
    return outside(req);
  endfunction

  // proof
  always_comb begin
    if (rst_n) begin
      write_inside_own_window :
      assert (!m_axi_req.aw_valid || !port_outside(
          m_axi_req.aw.id, m_axi_req.aw.addr, m_axi_req.aw.len, m_axi_req.aw.size
      ));
      read_inside_own_window :
      assert (!m_axi_req.ar_valid || !port_outside(
          m_axi_req.ar.id, m_axi_req.ar.addr, m_axi_req.ar.len, m_axi_req.ar.size
      ));
    end
  end

  // induction helpers: the window stages compare each request with its own context's window
`ifndef CHECK_ONLY
  always_comb begin
    if (rst_n) begin
      write_stage_window :
      assert (!dut.u_write_select.u_window.stage_valid ||
              (32'(dut.u_write_select.u_window.stage_req.ctx) < Contexts &&
               dut.u_write_select.u_window.stage_base ==
               window_base[dut.u_write_select.u_window.stage_req.ctx[CtxIndexW-1:0]] &&
               dut.u_write_select.u_window.stage_limit ==
               window_limit[dut.u_write_select.u_window.stage_req.ctx[CtxIndexW-1:0]]));
      write_check_flags :
      assert (!dut.wr_out_valid || dut.wr_out_violation == outside(dut.wr_out_req));
      read_stage_window :
      assert (!dut.u_read_select.u_window.stage_valid ||
              (32'(dut.u_read_select.u_window.stage_req.ctx) < Contexts &&
               dut.u_read_select.u_window.stage_base ==
               window_base[dut.u_read_select.u_window.stage_req.ctx[CtxIndexW-1:0]] &&
               dut.u_read_select.u_window.stage_limit ==
               window_limit[dut.u_read_select.u_window.stage_req.ctx[CtxIndexW-1:0]]));
      read_check_flags :
      assert (!dut.rd_out_valid || dut.rd_out_violation == outside(dut.rd_out_req));
    end
  end
`endif

`ifdef WINDOW_COVER
  // a filtered burst reaches the port, and one outside its window is held back
  always_comb begin
    if (rst_n) begin
      filtered_write_issued : cover (m_axi_req.aw_valid && m_axi_req.aw.id[2:0] == TcFiltered);
      filtered_write_refused : cover (kill_valid[1] && dut.wr_out_req.cls == TcFiltered);
    end
  end
`endif

endmodule
