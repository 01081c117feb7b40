module ysr_dma_axi
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type axi_req_t = ysr_pkg::axi_req_t,
    parameter type axi_rsp_t = ysr_pkg::axi_rsp_t,
    parameter int unsigned ReadSources = 2,
    parameter int unsigned WriteSources = 3,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned WriteSourceW = clog2_min1(WriteSources),
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    output axi_req_t                    m_axi_req,
    input  axi_rsp_t                    m_axi_rsp,
    input  logic     [ ReadSources-1:0] rd_valid,
    output logic     [ ReadSources-1:0] rd_ready,
    input  dma_req_t                    rd_req       [ ReadSources],
    input  logic     [WriteSources-1:0] wr_valid,
    output logic     [WriteSources-1:0] wr_ready,
    input  dma_req_t                    wr_req       [WriteSources],
    input  logic     [WriteSources-1:0] wr_data_valid,
    input  axi_w_t                      wr_data      [WriteSources],
    output logic     [WriteSources-1:0] wr_pop,
    input  logic     [    Contexts-1:0] dead,
    input  logic     [    AxiAddrW-1:0] window_base  [    Contexts],
    input  logic     [    AxiAddrW-1:0] window_limit [    Contexts],
    input  logic     [      LimitW-1:0] read_limit   [    Contexts],
    input  logic     [      LimitW-1:0] write_limit  [    Contexts],
    input  logic                        r_hold,
    output logic                        r_valid,
    output dma_rsp_t                    r_info,
    output logic     [    AxiDataW-1:0] r_data,
    output logic                        b_valid,
    output dma_rsp_t                    b_info,
    output logic                        save_aw_taken,
    output ctx_t                        save_aw_ctx,
    output logic     [   KillPorts-1:0] kill_valid,
    output kill_t                       kill         [   KillPorts],
    output logic     [    Contexts-1:0] write_full,
    output logic     [    Contexts-1:0] outstanding
);

  typedef struct packed {
    logic [WriteSourceW-1:0] source;
    logic [7:0] len;
    logic discard;
  } w_order_t;

  logic alive;
  logic [LimitW-1:0] read_count[Contexts];
  logic [LimitW-1:0] write_count[Contexts];
  logic [LimitW-1:0] read_room[Contexts];
  logic [LimitW-1:0] write_room[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // effective limits, zero acts as one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        read_room[c]  <= LimitW'(1);
        write_room[c] <= LimitW'(1);
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (read_limit[c] == '0) begin
          read_room[c] <= LimitW'(1);
        end else if (32'(read_limit[c]) > ReadMax) begin
          read_room[c] <= LimitW'(ReadMax);
        end else begin
          read_room[c] <= read_limit[c];
        end
        write_room[c] <= (write_limit[c] == '0) ? LimitW'(1) : write_limit[c];
      end
    end
  end

  // read select and window check
  logic [Contexts-1:0] rd_eligible;
  logic [CtxIndexW-1:0] rd_take_ctx;
  logic rd_take_counted;
  logic rd_out_valid;
  logic rd_out_ready;
  // the source field is used on the write side only
  /* verilator lint_off UNUSEDSIGNAL */
  dma_req_t rd_out_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_out_violation;
  logic rd_drop;
  logic ar_free;
  logic ar_valid_q;
  axi_ax_t ar_q;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      rd_eligible[c] = dead[c] || (read_count[c] < read_room[c]);
    end
  end

  ysr_dma_select #(
      .Contexts(Contexts),
      .Sources (ReadSources)
  ) u_read_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (rd_valid),
      .ready        (rd_ready),
      .req          (rd_req),
      .eligible     (rd_eligible),
      .window_base  (window_base),
      .window_limit (window_limit),
      .take_ctx     (rd_take_ctx),
      .take_counted (rd_take_counted),
      .out_valid    (rd_out_valid),
      .out_ready    (rd_out_ready),
      .out_req      (rd_out_req),
      .out_violation(rd_out_violation)
  );

  assign ar_free = !ar_valid_q || m_axi_rsp.ar_ready;
  assign rd_drop = rd_out_valid && (rd_out_violation || dead[rd_out_req.ctx[CtxIndexW-1:0]]);
  assign rd_out_ready = rd_drop || ar_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= rd_out_valid && !rd_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_free && rd_out_valid && !rd_drop) begin
      ar_q.id <= {rd_out_req.ctx, rd_out_req.cls};
      ar_q.addr <= rd_out_req.addr;
      ar_q.len <= rd_out_req.len;
      ar_q.size <= rd_out_req.size;
      ar_q.burst <= 2'b01;
      ar_q.cache <= 4'b0011;
      ar_q.prot <= 3'b000;
    end
  end

  // read data
  logic   r_ready_now;
  axi_r_t r_q;

  assign r_ready_now = alive && !r_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= m_axi_rsp.r_valid && r_ready_now;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rsp.r_valid && r_ready_now) begin
      r_q <= m_axi_rsp.r;
    end
  end

  assign r_data = r_q.data;
  assign r_info = '{
          ctx: r_q.id[AxiIdW-1-:CtxW],
          cls: traffic_class_e'(r_q.id[2:0]),
          last: r_q.last,
          error: r_q.resp[1]
      };

  // write select and window check
  logic [Contexts-1:0] wr_eligible;
  logic [CtxIndexW-1:0] wr_take_ctx;
  logic wr_take_counted;
  logic wr_out_valid;
  logic wr_out_ready;
  dma_req_t wr_out_req;
  logic wr_out_violation;
  logic wr_drop;
  logic aw_free;
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic [WriteSourceW-1:0] wr_out_source;
  logic order_in_ready;
  logic order_push;
  w_order_t order_in;
  logic order_valid;
  logic order_pop;
  w_order_t order_head;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      wr_eligible[c] = dead[c] || (write_count[c] < write_room[c]);
      write_full[c]  = !wr_eligible[c];
    end
  end

  ysr_dma_select #(
      .Contexts(Contexts),
      .Sources (WriteSources),
      .Rotate  (1'b1)
  ) u_write_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (wr_valid),
      .ready        (wr_ready),
      .req          (wr_req),
      .eligible     (wr_eligible),
      .window_base  (window_base),
      .window_limit (window_limit),
      .take_ctx     (wr_take_ctx),
      .take_counted (wr_take_counted),
      .out_valid    (wr_out_valid),
      .out_ready    (wr_out_ready),
      .out_req      (wr_out_req),
      .out_violation(wr_out_violation)
  );

  assign wr_out_source = WriteSourceW'(wr_out_req.source);

  assign aw_free = !aw_valid_q || m_axi_rsp.aw_ready;
  assign wr_drop = wr_out_valid &&
      (wr_out_violation || wr_out_req.discard || dead[wr_out_req.ctx[CtxIndexW-1:0]]);
  assign wr_out_ready = order_in_ready && (wr_drop || aw_free);
  assign order_push = wr_out_valid && wr_out_ready;
  assign order_in = '{source: wr_out_source, len: wr_out_req.len, discard: wr_drop};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= order_push && !wr_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_free && order_push && !wr_drop) begin
      aw_q.id <= {wr_out_req.ctx, wr_out_req.cls};
      aw_q.addr <= wr_out_req.addr;
      aw_q.len <= wr_out_req.len;
      aw_q.size <= wr_out_req.size;
      aw_q.burst <= 2'b01;
      aw_q.cache <= 4'b0011;
      aw_q.prot <= 3'b000;
    end
  end

  ysr_fifo #(
      .T    (w_order_t),
      .Depth(8)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // write data in address order
  logic w_valid_q;
  axi_w_t w_q;
  logic [7:0] w_beat;
  logic w_free;
  logic w_step;
  logic w_last;

  // a select by comparison, because the source count need not be a power of two
  logic w_data_valid;
  logic [AxiDataW-1:0] w_payload;
  logic [AxiStrbW-1:0] w_strobe;

  always_comb begin
    w_data_valid = 1'b0;
    w_payload = '0;
    w_strobe = '0;
    for (int s = 0; s < WriteSources; s++) begin
      if (order_head.source == WriteSourceW'(s)) begin
        w_data_valid = wr_data_valid[s];
        w_payload = wr_data[s].data;
        w_strobe = wr_data[s].strb;
      end
    end
  end

  assign w_free = !w_valid_q || m_axi_rsp.w_ready;
  assign w_step = order_valid && w_data_valid && (order_head.discard || w_free);
  assign w_last = (w_beat == order_head.len);
  assign order_pop = w_step && w_last;

  always_comb begin
    for (int s = 0; s < WriteSources; s++) begin
      wr_pop[s] = w_step && (order_head.source == WriteSourceW'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
      w_valid_q <= 1'b0;
    end else begin
      if (w_step) begin
        w_beat <= w_last ? '0 : w_beat + 1'b1;
      end
      if (w_free) begin
        w_valid_q <= w_step && !order_head.discard;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_free && w_step && !order_head.discard) begin
      w_q.data <= w_payload;
      w_q.strb <= w_strobe;
      w_q.last <= w_last;
    end
  end

  assign save_aw_taken = aw_valid_q && m_axi_rsp.aw_ready && (aw_q.id[2:0] == TcSave);
  assign save_aw_ctx   = aw_q.id[AxiIdW-1-:CtxW];

  // write responses
  axi_b_t b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= m_axi_rsp.b_valid && alive;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rsp.b_valid && alive) begin
      b_q <= m_axi_rsp.b;
    end
  end

  assign b_info = '{
          ctx: b_q.id[AxiIdW-1-:CtxW],
          cls: traffic_class_e'(b_q.id[2:0]),
          last: 1'b1,
          error: b_q.resp[1]
      };

  // bus outputs
  always_comb begin
    m_axi_req = '0;
    m_axi_req.ar = ar_q;
    m_axi_req.ar_valid = ar_valid_q;
    m_axi_req.r_ready = r_ready_now;
    m_axi_req.aw = aw_q;
    m_axi_req.aw_valid = aw_valid_q;
    m_axi_req.w = w_q;
    m_axi_req.w_valid = w_valid_q;
    m_axi_req.b_ready = alive;
  end

  // outstanding transactions per context, counted from the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        read_count[c]  <= '0;
        write_count[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        read_count[c] <= read_count[c]
            + LimitW'(rd_take_counted && (rd_take_ctx == CtxIndexW'(c)))
            - LimitW'(rd_out_valid && rd_drop && !rd_out_req.discard && (rd_out_req.ctx == ctx_t'(c)))
            - LimitW'(r_valid && r_info.last && (r_info.ctx == ctx_t'(c)) && (read_count[c] != '0));
        write_count[c] <= write_count[c]
            + LimitW'(wr_take_counted && (wr_take_ctx == CtxIndexW'(c)))
            - LimitW'(order_push && wr_drop && !wr_out_req.discard && (wr_out_req.ctx == ctx_t'(c)))
            - LimitW'(b_valid && (b_info.ctx == ctx_t'(c)) && (write_count[c] != '0));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      outstanding[c] = (read_count[c] != '0) || (write_count[c] != '0);
    end
  end

  // kills: window on reads and writes, error responses
  always_comb begin
    kill_valid[0] = rd_out_valid && rd_out_ready && rd_out_violation;
    kill[0] = '{
        ctx: rd_out_req.ctx,
        code: (rd_out_req.cls == TcRestore) ? EvtRestoreWindow : EvtWindow
    };
    kill_valid[1] = order_push && wr_out_violation;
    kill[1] = '{
        ctx: wr_out_req.ctx,
        code: (wr_out_req.cls == TcSave) ? EvtSaveWindow : EvtWindow
    };
    kill_valid[2] = r_valid && r_info.error;
    unique case (r_info.cls)
      TcDescriptor: kill[2] = '{ctx: r_info.ctx, code: EvtDescriptorRead};
      TcRestore: kill[2] = '{ctx: r_info.ctx, code: EvtRestoreRead};
      default: kill[2] = '{ctx: r_info.ctx, code: EvtDataRead};
    endcase
    kill_valid[3] = b_valid && b_info.error;
    unique case (b_info.cls)
      TcStatus: kill[3] = '{ctx: b_info.ctx, code: EvtStatusWrite};
      TcSave:   kill[3] = '{ctx: b_info.ctx, code: EvtSaveWrite};
      default:  kill[3] = '{ctx: b_info.ctx, code: EvtDataWrite};
    endcase
  end

`ifndef SYNTHESIS
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.ar_valid && !m_axi_rsp.ar_ready |=> m_axi_req.ar_valid && $stable(
      m_axi_req.ar
  ))
  else $error("ysr_dma_axi: AR changed while waiting");

  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid && !m_axi_rsp.aw_ready |=> m_axi_req.aw_valid && $stable(
      m_axi_req.aw
  ))
  else $error("ysr_dma_axi: AW changed while waiting");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.w_valid && !m_axi_rsp.w_ready |=> m_axi_req.w_valid && $stable(
      m_axi_req.w
  ))
  else $error("ysr_dma_axi: W changed while waiting");

  no_4k_crossing_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.ar_valid |-> (({1'b0, m_axi_req.ar.addr[11:0]} +
                              (13'(m_axi_req.ar.len) + 13'd1) * (13'd1 << m_axi_req.ar.size)) <= 13'd4096))
  else $error("ysr_dma_axi: read burst crosses 4 KB");

  no_4k_crossing_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid |-> (({1'b0, m_axi_req.aw.addr[11:0]} +
                              (13'(m_axi_req.aw.len) + 13'd1) * (13'd1 << m_axi_req.aw.size)) <= 13'd4096))
  else $error("ysr_dma_axi: write burst crosses 4 KB");

  for (genvar c = 0; c < Contexts; c++) begin : g_limit_check
    read_limit_kept :
    assert property (@(posedge clk) disable iff (!rst_n) read_count[c] <= read_room[c] || dead[c])
    else $error("ysr_dma_axi: context %0d above its read limit", c);

    write_limit_kept :
    assert property (@(posedge clk) disable iff (!rst_n) write_count[c] <= write_room[c] || dead[c])
    else $error("ysr_dma_axi: context %0d above its write limit", c);
  end

`endif

endmodule
