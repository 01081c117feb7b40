module ysr_dma_intake
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter traffic_class_e Class = TcFrame,
    parameter int unsigned Contexts = 8,
    parameter bit HasAbort = 1'b1,
    parameter bit BurstHold = 1'b0,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       stream_valid,
    output logic                       stream_ready,
    input  ctx_t                       stream_ctx,
    input  logic     [   AxiDataW-1:0] beat_data,
    input  logic                       beat_last,
    input  logic                       beat_second,
    input  logic                       beat_skip,
    input  logic                       abort_valid,
    input  ctx_t                       abort_ctx,
    input  logic                       drain_abortable,
    input  logic     [   Contexts-1:0] dead,
    input  logic     [   Contexts-1:0] write_full,
    input  logic                       decide_write,
    input  logic                       decide_discard,
    input  logic                       decide_wait,
    input  logic                       decide_take,
    input  logic     [      PageW-1:0] open_page,
    input  logic     [      PageW-1:0] open_second_page,
    output intake_e                    intake,
    output ctx_t                       current,
    output logic     [  CtxIndexW-1:0] cur,
    output logic                       current_dead,
    output logic                       late,
    output logic                       cut,
    output logic                       cut_live,
    output logic                       abandoned,
    output logic                       abort_hit,
    output logic                       abort_drain,
    output logic                       beat_take,
    output logic                       drained,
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
    output logic     [   Contexts-1:0] holding
);

  logic [Contexts-1:0] current_hot;
  logic [HoldW-1:0] hold;
  logic held;
  logic burst_beat_valid;
  logic burst_beat_ready;
  logic burst_abort;
  logic burst_cut;
  // the queued count serves the per-burst hold only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] requests;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stall;

  ysr_dma_burst #(
      .Class    (Class),
      .DataDepth(8),
      .Contexts (Contexts)
  ) u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .open            (decide_write),
      .open_ctx        (current),
      .open_page       (open_page),
      .open_second_page(open_second_page),
      .beat_valid      (burst_beat_valid),
      .beat_ready      (burst_beat_ready),
      .beat_data       (beat_data),
      .beat_last       (beat_last),
      .beat_second     (beat_second),
      .abort           (burst_abort),
      .cut             (burst_cut),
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
      .active          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .skip_valid      (skip_valid),
      .skip_ctx        (skip_ctx),
      .drained         (drained),
      .holding         (holding),
      .requests        (requests)
  );

  assign cur = current[CtxIndexW-1:0];
  // an and-or rather than a mux, because it reaches the ready port
  assign current_dead = |(dead & current_hot);
  assign abort_hit = HasAbort && abort_valid && (abort_ctx == current) && (intake != IntakeIdle) &&
      (intake != IntakeDrain);
  assign abort_drain = HasAbort && abort_valid && (abort_ctx == current) && (intake == IntakeDrain) &&
      drain_abortable;

  // stream hold on the object's own account
  always_comb begin
    unique case (intake)
      IntakeDecide: held = decide_wait;
      // a refused beat counts only while a burst of the object waits to be issued, so a packer full of beats
      // of issued bursts that wait for the W channel holds nothing against the limit
      IntakeWrite:
      held = stream_valid && !burst_beat_ready && !beat_skip && !current_dead && !abort_hit &&
          write_full[cur] && wr_valid;
      IntakeDrain: held = stream_valid && !drained && !current_dead && write_full[cur];
      default: held = 1'b0;
    endcase
  end

  // With BurstHold each burst keeps its own count, from the cycle its last beat is taken until it is
  // issued, and a burst that waits at the write limit stops the intake until it leaves (credit pacing).
  // At most two bursts are queued, and the older one has always waited at least as long.
  if (BurstHold) begin : g_burst_hold
    logic [HoldW-1:0] burst_hold[2];
    logic waiting;
    logic paused;
    logic restart;

    assign waiting = wr_valid && !wr_req.discard && write_full[cur];
    // the second count is zero whenever fewer than two bursts are queued
    assign restart = (requests == '0) || (wr_valid && wr_ready);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        burst_hold[0] <= '0;
        burst_hold[1] <= '0;
        paused <= 1'b0;
      end else begin
        paused <= waiting;
        if (cut) begin
          burst_hold[0] <= '0;
          burst_hold[1] <= '0;
        end else if (restart) begin
          burst_hold[0] <= burst_hold[1];
          burst_hold[1] <= '0;
        end else if (waiting && !late) begin
          burst_hold[0] <= burst_hold[0] + 1'b1;
          if (requests == 2'd2) begin
            burst_hold[1] <= burst_hold[1] + 1'b1;
          end
        end
      end
    end

    assign late = (32'(burst_hold[0]) >= StreamHoldMax);
    assign cut = late && !abandoned && !current_dead &&
        ((intake == IntakeWrite) || (intake == IntakeDrain));
    assign stall = paused || cut;
    // an abort discards the bursts not yet issued, like a cut
    assign burst_cut = cut || (abort_hit && (intake == IntakeWrite)) || abort_drain;
  end else begin : g_object_hold
    assign late = (32'(hold) >= StreamHoldMax);
    assign cut = late && held && ((intake == IntakeWrite) || (intake == IntakeDrain));
    assign stall = 1'b0;
    assign burst_cut = cut;
  end

  // the cut of an abandoned object only turns its bursts into discards
  assign cut_live = cut && !abandoned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (intake == IntakeIdle) begin
      hold <= '0;
    end else if (held && !late) begin
      hold <= hold + 1'b1;
    end
  end

  // an object's cut comes only in a cycle that the packer refuses, and a burst's cut stalls the intake
  assign burst_beat_valid = stream_valid && (intake == IntakeWrite) && !current_dead && !abort_hit &&
      !beat_skip && !stall;
  // a skipped last beat closes the packer through its flush, which finds no partial burst
  assign burst_abort = (intake == IntakeWrite) &&
      (current_dead || abort_hit || (stream_valid && beat_skip && beat_last));

  // the decide stage does not wait for the decision: a dropped object is taken from the next cycle
  always_comb begin
    unique case (intake)
      IntakeDecide: stream_ready = decide_take;
      IntakeWrite:
      stream_ready = !abort_hit && (current_dead || beat_skip || (burst_beat_ready && !stall));
      IntakeDiscard: stream_ready = !abort_hit;
      default: stream_ready = 1'b0;
    endcase
  end

  assign beat_take = stream_valid && stream_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake <= IntakeIdle;
      current <= '0;
      current_hot <= '0;
      abandoned <= 1'b0;
    end else begin
      unique case (intake)
        IntakeIdle: begin
          if (stream_valid) begin
            intake <= IntakeDecide;
            current <= stream_ctx;
            current_hot <= Contexts'(1) << stream_ctx;
            abandoned <= 1'b0;
          end
        end
        IntakeDecide: begin
          if (abort_hit) begin
            intake <= IntakeIdle;
          end else if (decide_write) begin
            intake <= IntakeWrite;
          end else if (decide_discard) begin
            intake <= IntakeDiscard;
          end else if (beat_take) begin
            intake <= beat_last ? IntakeIdle : IntakeDiscard;
          end
        end
        // the bursts of an aborted object drain on its context's account, so that they never hold the
        // decision of another context's object
        IntakeWrite: begin
          if (abort_hit) begin
            intake <= IntakeDrain;
            abandoned <= 1'b1;
          end else if (beat_take && beat_last) begin
            intake <= current_dead ? IntakeIdle : IntakeDrain;
          end else if (current_dead || cut) begin
            intake <= IntakeDiscard;
          end
        end
        IntakeDrain: begin
          if (drained || current_dead || cut) begin
            intake <= IntakeIdle;
          end
          if (abort_drain) begin
            abandoned <= 1'b1;
          end
        end
        default: begin
          if (abort_hit || (beat_take && beat_last)) begin
            intake <= IntakeIdle;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  one_context_per_object :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid && (intake != IntakeIdle) && (intake != IntakeDrain) && !abort_hit |-> stream_ctx == current)
  else $error("ysr_dma_intake: context changed inside an object");

  decided_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {decide_write, decide_discard, decide_wait}
  ))
  else $error("ysr_dma_intake: more than one decision");

  decision_in_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_write || decide_discard || decide_wait |-> (intake == IntakeDecide) && !abort_hit)
  else $error("ysr_dma_intake: decision outside the decide stage");

  hold_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(hold) <= StreamHoldMax)
  else $error("ysr_dma_intake: hold count beyond the limit");

  charge_with_burst :
  assert property (@(posedge clk) disable iff (!rst_n) held && (intake == IntakeWrite) |-> wr_valid)
  else $error("ysr_dma_intake: refused beat charged with no burst waiting");

  if (!HasAbort) begin : g_no_abort
    no_abandoned_object :
    assert property (@(posedge clk) disable iff (!rst_n) !abandoned)
    else $error("ysr_dma_intake: abandoned object on a stream without abort");
  end
`endif

endmodule
