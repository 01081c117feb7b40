module ysr_dma_burst
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter traffic_class_e Class = TcFrame,
    parameter int unsigned DataDepth = 8,
    parameter int unsigned Contexts = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       open,
    input  ctx_t                       open_ctx,
    input  logic     [      PageW-1:0] open_page,
    input  logic     [      PageW-1:0] open_second_page,
    input  logic                       beat_valid,
    output logic                       beat_ready,
    input  logic     [   AxiDataW-1:0] beat_data,
    input  logic                       beat_last,
    input  logic                       beat_second,
    input  logic                       abort,
    input  logic                       cut,
    output logic                       close_valid,
    output ctx_t                       close_ctx,
    output logic     [BurstCountW-1:0] close_bursts,
    output logic                       wr_valid,
    input  logic                       wr_ready,
    output dma_req_t                   wr_req,
    output logic                       data_valid,
    output axi_w_t                     data,
    input  logic                       data_pop,
    output logic                       skip_valid,
    output ctx_t                       skip_ctx,
    output logic                       active,
    output logic                       drained,
    output logic     [   Contexts-1:0] holding,
    output logic     [            1:0] requests
);

  logic [PageW-1:0] page;
  logic [PageW-1:0] second_page;
  logic second_open;
  logic second_now;
  logic [1:0] partial;
  logic [BurstCountW-1:0] bursts;
  logic abort_pending;
  logic beat_take;
  logic burst_end;
  logic request_push;
  logic request_ready;
  dma_req_t request;
  logic data_ready;
  logic [AxiDataW-1:0] data_head;
  logic flush_now;
  ctx_t active_ctx;
  logic discarding;
  ctx_t discard_ctx;
  logic [1:0] queued[Contexts];
  dma_req_t queue_head;

  assign beat_ready = rst_n && active && !abort_pending && data_ready && request_ready;
  assign beat_take = beat_valid && beat_ready;
  assign burst_end = beat_take && ((partial == 2'd3) || beat_last);
  assign flush_now = abort_pending && request_ready;
  assign request_push = burst_end || (flush_now && (partial != '0));

  // a burst goes to the second page run when its beats are marked, which changes only at four-beat bounds
  assign second_now = beat_take ? beat_second : second_open;

  always_comb begin
    request = '0;
    request.ctx = active_ctx;
    request.cls = Class;
    request.addr = {second_now ? second_page : page, 8'h00};
    request.len = burst_end ? 8'(partial) : 8'(partial - 1'b1);
    request.size = BeatSize;
    // a flushed partial burst is never written, because every data burst must be four beats
    request.discard = !burst_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_ctx <= '0;
      page <= '0;
      second_page <= '0;
      second_open <= 1'b0;
      partial <= '0;
      bursts <= '0;
      abort_pending <= 1'b0;
      close_valid <= 1'b0;
      close_ctx <= '0;
      close_bursts <= '0;
    end else begin
      close_valid <= 1'b0;

      // the pages follow the open ports while no object is open, so that open only starts the object and
      // the decision behind it does not reach these registers
      if (!active) begin
        page <= open_page;
        second_page <= open_second_page;
      end

      if (open) begin
        active <= 1'b1;
        active_ctx <= open_ctx;
        second_open <= 1'b0;
        partial <= '0;
        bursts <= '0;
      end else if (flush_now) begin
        abort_pending <= 1'b0;
        active <= 1'b0;
        partial <= '0;
        close_valid <= 1'b1;
        close_ctx <= active_ctx;
        close_bursts <= bursts + BurstCountW'(partial != '0);
      end else if (beat_take) begin
        partial <= burst_end ? '0 : partial + 1'b1;
        second_open <= beat_second;
        if (burst_end) begin
          if (beat_second) begin
            second_page <= second_page + 1'b1;
          end else begin
            page <= page + 1'b1;
          end
          bursts <= bursts + 1'b1;
        end
        if (beat_last) begin
          active <= 1'b0;
          close_valid <= 1'b1;
          close_ctx <= active_ctx;
          close_bursts <= bursts + 1'b1;
        end
      end else if ((abort || cut) && active) begin
        abort_pending <= 1'b1;
      end
    end
  end

  // a cut object's queued bursts leave as discards, which count as answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarding  <= 1'b0;
      discard_ctx <= '0;
    end else if (cut) begin
      discarding  <= 1'b1;
      discard_ctx <= active_ctx;
    end else if (discarding && !active && !abort_pending && (queued[discard_ctx] == '0)) begin
      discarding <= 1'b0;
    end
  end

  // every queued request is of the cut context while discarding (discard_alone), so the flag is used without
  // a compare, which keeps the added discard bit of a flushed burst off the depth of the write grant
  always_comb begin
    wr_req = queue_head;
    wr_req.discard = queue_head.discard || discarding;
  end

  assign skip_valid = wr_valid && wr_ready && wr_req.discard;
  assign skip_ctx   = wr_req.ctx;

  ysr_fifo #(
      .T    (dma_req_t),
      .Depth(2)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_push),
      .in_ready (request_ready),
      .in_data  (request),
      .out_valid(wr_valid),
      .out_ready(wr_ready),
      .out_data (queue_head),
      .count    (requests)
  );

  ysr_fifo #(
      .T    (logic [AxiDataW-1:0]),
      .Depth(DataDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_take),
      .in_ready (data_ready),
      .in_data  (beat_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign data = '{data: data_head, strb: '1, last: 1'b0};

  // queued requests per context

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        queued[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        queued[c] <= queued[c] + 2'(request_push && (request.ctx == ctx_t'(c)))
            - 2'(wr_valid && wr_ready && (wr_req.ctx == ctx_t'(c)));
      end
    end
  end

  always_comb begin
    drained = !active && !abort_pending && !wr_valid && !discarding;
    for (int c = 0; c < Contexts; c++) begin
      holding[c] = (queued[c] != '0) || (active && (active_ctx == ctx_t'(c)));
    end
  end

`ifndef SYNTHESIS
  open_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !active && !abort_pending)
  else $error("ysr_dma_burst: object opened while another is open");

  no_abort_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) abort || cut |-> !beat_take)
  else $error("ysr_dma_burst: abort in the cycle of a beat");

  cut_once :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !discarding)
  else $error("ysr_dma_burst: cut while a cut is draining");

  whole_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_req.discard |-> wr_req.len == 8'd3)
  else $error("ysr_dma_burst: data burst of %0d beats", wr_req.len + 1);

  for (genvar c = 0; c < Contexts; c++) begin : g_discard
    discard_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        discarding && (discard_ctx != ctx_t'(c)) |-> queued[c] == '0)
    else $error("ysr_dma_burst: bursts of context %0d queued behind a cut", c);
  end
`endif

endmodule
