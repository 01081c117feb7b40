module ysr_dma_save
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter int unsigned Contexts = 8,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned OpenW = LimitW + 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      save_valid,
    output logic                      save_ready,
    input  save_beat_t                save_beat,
    input  logic                      start_valid,
    input  ctx_t                      start_ctx,
    input  logic                      abort_valid,
    input  ctx_t                      abort_ctx,
    input  logic       [   PageW-1:0] save_page   [Contexts],
    input  logic       [Contexts-1:0] dead,
    input  logic       [Contexts-1:0] write_full,
    output logic                      wr_valid,
    input  logic                      wr_ready,
    output dma_req_t                  wr_req,
    output logic                      data_valid,
    output axi_w_t                    data,
    input  logic                      data_pop,
    input  logic                      aw_valid,
    input  ctx_t                      aw_ctx,
    input  logic                      b_valid,
    input  ctx_t                      b_ctx,
    input  logic                      b_error,
    output logic                      issued_valid,
    output ctx_t                      issued_ctx,
    output logic                      cut_valid,
    output ctx_t                      cut_ctx,
    output logic                      done_valid,
    output ctx_t                      done_ctx,
    output logic       [Contexts-1:0] busy
);

  intake_e intake;
  ctx_t current;
  logic [CtxIndexW-1:0] cur;
  logic current_dead;
  logic cut_live;
  logic abort_hit;
  logic decide_write;
  logic decide_dead;
  logic burst_drained;
  logic [Contexts-1:0] burst_holding;
  logic close_valid;
  ctx_t close_ctx;
  logic [BurstCountW-1:0] close_bursts;

  // a save has no program, so its first beat is written unless the context is dead
  assign decide_dead  = (intake == IntakeDecide) && !abort_hit && current_dead;
  assign decide_write = (intake == IntakeDecide) && !abort_hit && !current_dead && burst_drained;

  ysr_dma_intake #(
      .Class    (TcSave),
      .Contexts (Contexts),
      .HasAbort (1'b1),
      .BurstHold(1'b1)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_valid    (save_valid),
      .stream_ready    (save_ready),
      .stream_ctx      (save_beat.ctx),
      .beat_data       (save_beat.data),
      .beat_last       (save_beat.last),
      .beat_second     (1'b0),
      .beat_skip       (1'b0),
      .abort_valid     (abort_valid),
      .abort_ctx       (abort_ctx),
      .drain_abortable (1'b1),
      .dead            (dead),
      .write_full      (write_full),
      .decide_write    (decide_write),
      .decide_discard  (1'b0),
      .decide_wait     (1'b0),
      .decide_take     (decide_dead),
      .open_page       (save_page[cur]),
      .open_second_page(save_page[cur]),
      .intake          (intake),
      .current         (current),
      .cur             (cur),
      .current_dead    (current_dead),
      /* verilator lint_off PINCONNECTEMPTY */
      .late            (),
      .cut             (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cut_live        (cut_live),
      /* verilator lint_off PINCONNECTEMPTY */
      .abandoned       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .abort_hit       (abort_hit),
      /* verilator lint_off PINCONNECTEMPTY */
      .abort_drain     (),
      .beat_take       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .drained         (burst_drained),
      .close_valid     (close_valid),
      .close_ctx       (close_ctx),
      .close_bursts    (close_bursts),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_req          (wr_req),
      .data_valid      (data_valid),
      .data            (data),
      .data_pop        (data_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .skip_valid      (),
      .skip_ctx        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .holding         (burst_holding)
  );

  // the open save, from its start until its last burst is on the address channel
  logic open_live;
  ctx_t open_ctx;
  logic open_closed;
  logic [BurstCountW-1:0] open_total;
  logic [BurstCountW-1:0] open_accepted;
  logic open_abort;
  logic issued_now;

  assign open_abort = abort_valid && (abort_ctx == open_ctx);
  assign issued_now = open_live && open_closed && (open_accepted == open_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_live <= 1'b0;
      open_ctx <= '0;
      open_closed <= 1'b0;
      open_total <= '0;
      open_accepted <= '0;
    end else if (start_valid) begin
      open_live <= 1'b1;
      open_ctx <= start_ctx;
      open_closed <= 1'b0;
      open_total <= '0;
      open_accepted <= '0;
    end else begin
      if (aw_valid && (aw_ctx == open_ctx)) begin
        open_accepted <= open_accepted + 1'b1;
      end
      if (close_valid && (close_ctx == open_ctx)) begin
        open_closed <= 1'b1;
        open_total  <= close_bursts;
      end
      if (issued_now || open_abort || cut_live || dead[open_ctx[CtxIndexW-1:0]]) begin
        open_live <= 1'b0;
      end
    end
  end

  // write responses of each context's save
  logic [OpenW-1:0] outstanding[Contexts];
  logic [Contexts-1:0] failed;
  logic [Contexts-1:0] answering;
  logic [Contexts-1:0] done_ready;
  logic done_any;
  logic [CtxIndexW-1:0] done_index;

  always_comb begin
    done_any   = 1'b0;
    done_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      done_ready[c] = answering[c] && (outstanding[c] == '0) && !failed[c] && !dead[c];
      if (done_ready[c]) begin
        done_any   = 1'b1;
        done_index = CtxIndexW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        outstanding[c] <= '0;
      end
      failed <= '0;
      answering <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        outstanding[c] <= outstanding[c] + OpenW'(aw_valid && (aw_ctx == ctx_t'(c)))
            - OpenW'(b_valid && (b_ctx == ctx_t'(c)));
        if (start_valid && (start_ctx == ctx_t'(c))) begin
          failed[c] <= 1'b0;
        end else if (b_valid && b_error && (b_ctx == ctx_t'(c))) begin
          failed[c] <= 1'b1;
        end
        if (issued_now && (open_ctx == ctx_t'(c))) begin
          answering[c] <= 1'b1;
        end else if (dead[c] || (done_any && (done_index == CtxIndexW'(c)))) begin
          answering[c] <= 1'b0;
        end
      end
    end
  end

  // pulses leave from registers, and a kill in the cycle before takes them back
  logic issued_q;
  logic cut_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      issued_ctx <= '0;
      cut_q <= 1'b0;
      cut_ctx <= '0;
      done_q <= 1'b0;
      done_ctx <= '0;
    end else begin
      issued_q <= issued_now;
      cut_q <= cut_live;
      done_q <= done_any;
      if (issued_now) begin
        issued_ctx <= open_ctx;
      end
      if (cut_live) begin
        cut_ctx <= current;
      end
      if (done_any) begin
        done_ctx <= ctx_t'(done_index);
      end
    end
  end

  assign issued_valid = issued_q && !dead[issued_ctx[CtxIndexW-1:0]];
  assign cut_valid = cut_q && !dead[cut_ctx[CtxIndexW-1:0]];
  assign done_valid = done_q && !dead[done_ctx[CtxIndexW-1:0]];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = burst_holding[c] || answering[c] || (outstanding[c] != '0) ||
          (issued_q && (issued_ctx == ctx_t'(c))) || (cut_q && (cut_ctx == ctx_t'(c))) ||
          (done_q && (done_ctx == ctx_t'(c))) ||
          ((intake != IntakeIdle) && (cur == CtxIndexW'(c))) ||
          (open_live && (open_ctx == ctx_t'(c)));
    end
  end

`ifndef SYNTHESIS
  one_context_per_save :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_valid && (intake != IntakeIdle) && (intake != IntakeDrain) && !abort_hit |->
      save_beat.ctx == current)
  else $error("ysr_dma_save: context changed inside a save");

  save_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_write |-> open_live && (open_ctx == current))
  else $error("ysr_dma_save: save beat without a start");

  issue_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_live && open_closed |-> open_accepted <= open_total)
  else $error("ysr_dma_save: more bursts on the address channel than the save holds");

  one_save_answering :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_now |-> !answering[open_ctx[CtxIndexW-1:0]])
  else $error("ysr_dma_save: save issued while the context's previous save is unanswered");

  for (genvar c = 0; c < Contexts; c++) begin : g_counts
    responses_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding[c]) <= 32)
    else $error("ysr_dma_save: save responses of context %0d beyond the write limit", c);
  end
`endif

endmodule
