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
    input  logic                       filtered_valid,
    output logic                       filtered_ready,
    input  status_req_t                filtered_status,
    input  logic        [Contexts-1:0] dead,
    input  logic        [Contexts-1:0] kill,
    output logic        [Contexts-1:0] room,
    output logic        [Contexts-1:0] filtered_room,
    output logic        [Contexts-1:0] wr_valid,
    input  logic        [Contexts-1:0] wr_ready,
    output dma_req_t                   wr_req            [Contexts],
    output logic                       data_valid,
    output axi_w_t                     data,
    input  logic                       data_pop,
    input  logic                       b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rsp_t                   b_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [Contexts-1:0] image_done,
    output logic        [Contexts-1:0] images_written,
    output logic        [Contexts-1:0] velocities_skipped,
    output logic        [Contexts-1:0] records_skipped,
    output logic        [Contexts-1:0] filter_done,
    output logic        [Contexts-1:0] busy
);

  localparam int unsigned PendingDepth = 4;
  localparam int unsigned PendingPtrW = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;

  typedef struct packed {
    logic irq;
    logic image;
    logic filtered;
    logic skipped;
    logic record_skipped;
  } pending_t;

  // frame and image alternate, and a filtered word that was passed over goes first in the next cycle
  logic prefer_image;
  logic filtered_turn;
  logic queue_push;
  status_req_t queue_in;
  logic [CtxIndexW-1:0] in_ctx;
  logic [Contexts-1:0] queue_free;

  logic filtered_first;

  assign filtered_first = filtered_valid && (filtered_turn || (!frame_valid && !image_valid));

  always_comb begin
    frame_ready = 1'b0;
    image_ready = 1'b0;
    filtered_ready = filtered_first && queue_free[filtered_status.ctx[CtxIndexW-1:0]];
    if (filtered_first) begin
      frame_ready = 1'b0;
      image_ready = 1'b0;
    end else if (frame_valid && image_valid) begin
      frame_ready = !prefer_image && queue_free[frame_status.ctx[CtxIndexW-1:0]];
      image_ready = prefer_image && queue_free[image_status.ctx[CtxIndexW-1:0]];
    end else begin
      frame_ready = queue_free[frame_status.ctx[CtxIndexW-1:0]];
      image_ready = queue_free[image_status.ctx[CtxIndexW-1:0]];
    end
  end

  assign queue_push = (frame_valid && frame_ready) || (image_valid && image_ready) ||
      (filtered_valid && filtered_ready);

  always_comb begin
    if (filtered_valid && filtered_ready) begin
      queue_in = filtered_status;
    end else if (image_valid && image_ready) begin
      queue_in = image_status;
    end else begin
      queue_in = frame_status;
    end
  end

  assign in_ctx = queue_in.ctx[CtxIndexW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_image  <= 1'b0;
      filtered_turn <= 1'b0;
    end else begin
      if (frame_valid && image_valid && !filtered_first) begin
        prefer_image <= !prefer_image;
      end
      filtered_turn <= filtered_valid && !filtered_first;
    end
  end

  // status words queued per context, so a context at its write limit holds only its own
  status_req_t queue[Contexts][QueueDepth];
  logic [QueuePtrW-1:0] queue_head[Contexts];
  logic [QueuePtrW-1:0] queue_tail[Contexts];
  logic [QueuePtrW:0] queue_count[Contexts];
  logic [Contexts-1:0] queue_pop;
  logic [Contexts-1:0] held_frame;
  logic [Contexts-1:0] held_image;
  logic [Contexts-1:0] held_filtered;

  // Room leaves a place for a status already waiting at any producer. The frame and image paths also
  // reserve one for each other, and the filtered path one for each of them, so the three can load a
  // word for one context in the same cycle.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      held_frame[c] = frame_valid && (frame_status.ctx == ctx_t'(c));
      held_image[c] = image_valid && (image_status.ctx == ctx_t'(c));
      held_filtered[c] = filtered_valid && (filtered_status.ctx == ctx_t'(c));
      queue_free[c] = 32'(queue_count[c]) < QueueDepth;
      room[c] = 32'(queue_count[c]) + 32'(held_frame[c]) + 32'(held_image[c]) +
          32'(held_filtered[c]) + 2 <= QueueDepth;
      filtered_room[c] = 32'(queue_count[c]) + 32'(held_frame[c]) + 32'(held_image[c]) +
          32'(held_filtered[c]) + 3 <= QueueDepth;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        queue_head[c]  <= '0;
        queue_tail[c]  <= '0;
        queue_count[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (queue_push && (in_ctx == CtxIndexW'(c))) begin
          queue_tail[c] <= queue_tail[c] + 1'b1;
        end
        if (queue_pop[c]) begin
          queue_head[c] <= queue_head[c] + 1'b1;
        end
        queue_count[c] <= queue_count[c] + (QueuePtrW + 1)'(queue_push && (in_ctx == CtxIndexW'(c)))
            - (QueuePtrW + 1)'(queue_pop[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[in_ctx][queue_tail[in_ctx]] <= queue_in;
    end
  end

  // request and data
  pending_t pending[Contexts][PendingDepth];
  logic [PendingPtrW-1:0] pending_head[Contexts];
  logic [PendingPtrW-1:0] pending_tail[Contexts];
  logic [PendingPtrW:0] pending_count[Contexts];
  logic data_ready;

  typedef struct packed {
    logic [StatusWordW-1:0] word;
    logic [1:0] lane;
    logic irq;
    logic image;
    logic filtered;
    logic skipped;
    logic record_skipped;
  } issue_t;

  issue_t head_issue[Contexts];
  issue_t issued;
  logic [Contexts-1:0] issued_hot;
  logic [Contexts-1:0] issued_live;
  logic data_held;
  logic [PendingPtrW:0] granted_count[Contexts];
  logic [CtxIndexW-1:0] b_ctx;
  logic b_hit;

  // The limit is checked against the words granted and not answered, because the response record of a grant is
  // written a cycle later and pending_count would let a second grant through in that cycle.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      wr_valid[c] = (queue_count[c] != '0) && data_ready && (32'(granted_count[c]) < PendingDepth);
      wr_req[c] = '0;
      wr_req[c].ctx = ctx_t'(c);
      wr_req[c].cls = TcStatus;
      wr_req[c].addr = {queue[c][queue_head[c]].desc, 4'hC};
      wr_req[c].len = '0;
      wr_req[c].size = WordSize;
      queue_pop[c] = wr_valid[c] && wr_ready[c];
    end
  end

  // The head word of every context is registered beside its pop, so that the beat lane and the response
  // record are formed a cycle after the grant from registers alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_hot <= '0;
      issued_live <= '0;
      for (int c = 0; c < Contexts; c++) begin
        head_issue[c] <= '0;
      end
    end else begin
      issued_hot <= queue_pop;
      issued_live <= queue_pop & ~dead;
      for (int c = 0; c < Contexts; c++) begin
        head_issue[c] <= '{
            word: queue[c][queue_head[c]].word,
            lane: queue[c][queue_head[c]].desc[1:0],
            irq: queue[c][queue_head[c]].irq,
            image: queue[c][queue_head[c]].image,
            filtered: queue[c][queue_head[c]].filtered,
            skipped: queue[c][queue_head[c]].skipped,
            record_skipped: queue[c][queue_head[c]].record_skipped
        };
      end
    end
  end

  always_comb begin
    issued = '0;
    for (int c = 0; c < Contexts; c++) begin
      if (issued_hot[c]) begin
        issued = issued | head_issue[c];
      end
    end
  end

  assign data_held = |issued_hot;
  logic [QueuePtrW:0] data_count;

  assign data_ready = 32'(data_count) + 32'(data_held) < QueueDepth;

  ysr_fifo #(
      .T    (axi_w_t),
      .Depth(QueueDepth)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_held),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data(
      '{
          data: AxiDataW'(issued.word) << {issued.lane, 4'hC, 3'b000},
          strb: AxiStrbW'(4'hF) << {issued.lane, 4'hC},
          last: 1'b1
      }
      ),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data(data),
      .count(data_count)
  );

  // write responses in issue order per context
  pending_t answered;

  assign b_ctx = b_info.ctx[CtxIndexW-1:0];
  assign b_hit = b_valid && (b_info.cls == TcStatus) && !dead[b_ctx] && (pending_count[b_ctx] != '0);
  assign answered = pending[b_ctx][pending_head[b_ctx]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        pending_head[c]  <= '0;
        pending_tail[c]  <= '0;
        pending_count[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (kill[c]) begin
          pending_head[c]  <= '0;
          pending_tail[c]  <= '0;
          pending_count[c] <= '0;
        end else begin
          if (issued_live[c]) begin
            pending_tail[c] <= pending_tail[c] + 1'b1;
          end
          if (b_hit && (b_ctx == CtxIndexW'(c))) begin
            pending_head[c] <= pending_head[c] + 1'b1;
          end
          pending_count[c] <= pending_count[c]
              + (PendingPtrW + 1)'(issued_live[c])
              - (PendingPtrW + 1)'(b_hit && (b_ctx == CtxIndexW'(c)));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        granted_count[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (kill[c]) begin
          granted_count[c] <= '0;
        end else begin
          granted_count[c] <= granted_count[c]
              + (PendingPtrW + 1)'(queue_pop[c] && !dead[c])
              - (PendingPtrW + 1)'(b_hit && (b_ctx == CtxIndexW'(c)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Contexts; c++) begin
      if (issued_live[c]) begin
        pending[c][pending_tail[c]] <= '{
            irq: head_issue[c].irq,
            image: head_issue[c].image,
            filtered: head_issue[c].filtered,
            skipped: head_issue[c].skipped,
            record_skipped: head_issue[c].record_skipped
        };
      end
    end
  end

  always_comb begin
    image_done = '0;
    images_written = '0;
    velocities_skipped = '0;
    records_skipped = '0;
    filter_done = '0;
    image_done[b_ctx] = b_hit && !b_info.error && answered.irq && !answered.filtered;
    images_written[b_ctx] = b_hit && !b_info.error && answered.image;
    velocities_skipped[b_ctx] = b_hit && !b_info.error && answered.skipped;
    records_skipped[b_ctx] = b_hit && !b_info.error && answered.record_skipped;
    filter_done[b_ctx] = b_hit && !b_info.error && answered.irq && answered.filtered;
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (pending_count[c] != '0) || (queue_count[c] != '0) || issued_hot[c];
    end
  end

`ifndef SYNTHESIS
  one_issue_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_pop))
  else $error("ysr_dma_status: two status writes issued in one cycle");

  for (genvar c = 0; c < Contexts; c++) begin : g_pending
    issued_word_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_pop[c] |=> data_held && (issued == head_issue[c]))
    else $error("ysr_dma_status: issued word differs from the word granted on context %0d", c);

    granted_counts_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(granted_count[c]) == 32'(pending_count[c]) + 32'(issued_live[c]))
    else $error("ysr_dma_status: granted words and response records differ on context %0d", c);

    pending_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count[c]) <= PendingDepth)
    else $error("ysr_dma_status: pending overflow on context %0d", c);

    queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[c]) <= QueueDepth)
    else $error("ysr_dma_status: queue overflow on context %0d", c);
  end
`endif

endmodule
