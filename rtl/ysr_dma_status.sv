module ysr_dma_status
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       frame_valid,
    output logic                       frame_ready,
    input  status_req_t                frame_status,
    input  logic                       image_valid,
    output logic                       image_ready,
    input  status_req_t                image_status,
    input  logic        [Contexts-1:0] dead,
    input  logic        [Contexts-1:0] kill,
    output logic                       wr_valid,
    input  logic                       wr_ready,
    output dma_req_t                   wr_req,
    output logic                       data_valid,
    output axi_w_t                     data,
    input  logic                       data_pop,
    input  logic                       b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rsp_t                   b_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [Contexts-1:0] image_done,
    output logic        [Contexts-1:0] images_written,
    output logic        [Contexts-1:0] busy
);

  localparam int unsigned PendingDepth = 4;
  localparam int unsigned PendingPtrW = 2;
  localparam int unsigned QueueDepth = 4;

  typedef struct packed {
    logic irq;
    logic image;
  } pending_t;

  // two producers, alternating priority
  logic prefer_image;
  logic queue_ready;
  logic queue_push;
  status_req_t queue_in;
  logic queue_valid;
  status_req_t queue_head;
  logic queue_pop;

  always_comb begin
    frame_ready = 1'b0;
    image_ready = 1'b0;
    if (frame_valid && image_valid) begin
      frame_ready = queue_ready && !prefer_image;
      image_ready = queue_ready && prefer_image;
    end else begin
      frame_ready = queue_ready;
      image_ready = queue_ready;
    end
  end

  assign queue_push = (frame_valid && frame_ready) || (image_valid && image_ready);
  assign queue_in   = (image_valid && image_ready) ? image_status : frame_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_image <= 1'b0;
    end else if (queue_push) begin
      prefer_image <= !(image_valid && image_ready);
    end
  end

  ysr_fifo #(
      .T    (status_req_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // request and data
  pending_t pending[Contexts][PendingDepth];
  logic [PendingPtrW-1:0] pending_head[Contexts];
  logic [PendingPtrW-1:0] pending_tail[Contexts];
  logic [PendingPtrW:0] pending_count[Contexts];
  logic [2:0] queued[Contexts];
  logic [CtxIndexW-1:0] head_ctx;
  logic [5:0] lane;
  logic data_ready;
  logic record;

  assign head_ctx = queue_head.ctx[CtxIndexW-1:0];
  assign lane = {queue_head.desc[1:0], 4'hC};
  assign wr_valid = queue_valid && data_ready && (32'(pending_count[head_ctx]) < PendingDepth);
  assign queue_pop = wr_valid && wr_ready;
  assign record = queue_pop && !dead[head_ctx];

  always_comb begin
    wr_req = '0;
    wr_req.ctx = queue_head.ctx;
    wr_req.cls = TcStatus;
    wr_req.addr = {queue_head.desc, 4'hC};
    wr_req.len = '0;
    wr_req.size = WordSize;
  end

  ysr_fifo #(
      .T    (axi_w_t),
      .Depth(QueueDepth)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_pop),
      .in_ready(data_ready),
      .in_data(
      '{
          data: AxiDataW'(queue_head.word) << {lane, 3'b000},
          strb: AxiStrbW'(4'hF) << lane,
          last: 1'b1
      }
      ),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data(data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // write responses in issue order per context
  logic [CtxIndexW-1:0] b_ctx;
  logic b_hit;
  pending_t answered;

  assign b_ctx = b_info.ctx[CtxIndexW-1:0];
  assign b_hit = b_valid && (b_info.cls == TcStatus) && !dead[b_ctx] && (pending_count[b_ctx] != '0);
  assign answered = pending[b_ctx][pending_head[b_ctx]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        pending_head[c] <= '0;
        pending_tail[c] <= '0;
        pending_count[c] <= '0;
        queued[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        queued[c] <= queued[c] + 3'(queue_push && (queue_in.ctx == ctx_t'(c)))
            - 3'(queue_pop && (head_ctx == CtxIndexW'(c)));
        if (kill[c]) begin
          pending_head[c]  <= '0;
          pending_tail[c]  <= '0;
          pending_count[c] <= '0;
        end else begin
          if (record && (head_ctx == CtxIndexW'(c))) begin
            pending_tail[c] <= pending_tail[c] + 1'b1;
          end
          if (b_hit && (b_ctx == CtxIndexW'(c))) begin
            pending_head[c] <= pending_head[c] + 1'b1;
          end
          pending_count[c] <= pending_count[c]
              + (PendingPtrW + 1)'(record && (head_ctx == CtxIndexW'(c)))
              - (PendingPtrW + 1)'(b_hit && (b_ctx == CtxIndexW'(c)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      pending[head_ctx][pending_tail[head_ctx]] <= '{
          irq: queue_head.irq,
          image: queue_head.image
      };
    end
  end

  always_comb begin
    image_done = '0;
    images_written = '0;
    image_done[b_ctx] = b_hit && !b_info.error && answered.irq;
    images_written[b_ctx] = b_hit && !b_info.error && answered.image;
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (pending_count[c] != '0) || (queued[c] != '0);
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < Contexts; c++) begin : g_pending
    pending_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count[c]) <= PendingDepth)
    else $error("ysr_dma_status: pending overflow on context %0d", c);
  end
`endif

endmodule
