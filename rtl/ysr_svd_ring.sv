module ysr_svd_ring
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic     [  Contexts-1:0] run,
    input logic     [  Contexts-1:0] run_set,
    input logic     [  Contexts-1:0] run_clear,
    input svd_cfg_t                  run_cfg    [Contexts],
    input svd_cfg_t                  svd_cfg    [Contexts],
    input logic     [RingCountW-1:0] ring_frames[Contexts],

    input  logic          frame_valid,
    input  frame_event_t  frame_event,
    output logic          release_valid,
    output ring_release_t release_data,

    input logic                   take,
    input logic [  CtxIndexW-1:0] take_index,
    input logic                   job_release,
    input ctx_t                   job_ctx,
    input logic [FrameCountW-1:0] job_hop,
    input logic [   Contexts-1:0] job_is,
    input logic [   Contexts-1:0] reads_pending,
    input logic [   Contexts-1:0] save_open,

    output logic [  RingCountW-1:0] ready           [Contexts],
    output logic [  RingCountW-1:0] held            [Contexts],
    output logic [    Contexts-1:0] stopping,
    output logic [    Contexts-1:0] owing,
    output logic [       RingW-1:0] next_base       [Contexts],
    output logic [FrameNumberW-1:0] next_first_frame[Contexts],
    output logic [    Contexts-1:0] release_all
);

  logic [  RingCountW-1:0] ready_q            [Contexts];
  logic [ FrameCountW-1:0] to_ready_q         [Contexts];
  logic [  RingCountW-1:0] held_q             [Contexts];
  logic [  RingCountW-1:0] owed_q             [Contexts];
  logic [       RingW-1:0] base_q             [Contexts];
  logic [    Contexts-1:0] base_known_q;
  logic [FrameNumberW-1:0] first_frame_q      [Contexts];
  logic [    Contexts-1:0] stopping_q;

  logic                    release_pick_valid;
  logic [   CtxIndexW-1:0] release_pick;

  // a run clear releases every held frame once the context has no job, no read and no save in flight
  for (genvar c = 0; c < Contexts; c++) begin : g_release_all
    assign release_all[c] = stopping_q[c] && !job_is[c] && !reads_pending[c] && !save_open[c];
  end

  always_comb begin
    release_pick_valid = 1'b0;
    release_pick = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (owed_q[c] != '0) begin
        release_pick_valid = 1'b1;
        release_pick = CtxIndexW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        ready_q[c] <= '0;
        to_ready_q[c] <= '0;
        held_q[c] <= '0;
        owed_q[c] <= '0;
        base_q[c] <= '0;
        first_frame_q[c] <= '0;
      end
      stopping_q <= '0;
      base_known_q <= '0;
      release_valid <= 1'b0;
      release_data <= '0;
    end else begin
      release_valid <= release_pick_valid;
      release_data.ctx <= ctx_t'(release_pick);
      release_data.count <= owed_q[release_pick];

      for (int c = 0; c < Contexts; c++) begin
        logic frame_hit;
        logic frame_held;
        logic [RingCountW-1:0] owed_next;
        logic [RingCountW-1:0] held_next;
        logic [RingCountW-1:0] ready_next;
        logic [FrameCountW-1:0] to_ready_next;
        logic [RingW-1:0] base_next;
        logic base_known_next;
        logic [FrameNumberW-1:0] first_next;
        logic [RingCountW:0] base_sum;
        logic [FrameCountW-1:0] frames_now;
        logic [FrameCountW-1:0] hop_now;

        // the settings may change with run set, so the ports stand in for the register in that cycle
        frames_now = run_set[c] ? run_cfg[c].frames : svd_cfg[c].frames;
        hop_now = run_set[c] ? run_cfg[c].hop : svd_cfg[c].hop;
        frame_hit = frame_valid && (frame_event.ctx == ctx_t'(c));
        frame_held = frame_hit && run[c] && !stopping_q[c];
        owed_next = (release_pick_valid && (release_pick == CtxIndexW'(c))) ? '0 : owed_q[c];
        held_next = held_q[c];
        ready_next = ready_q[c];
        to_ready_next = to_ready_q[c];
        base_next = base_q[c];
        base_known_next = base_known_q[c];
        first_next = first_frame_q[c];

        // run set starts from ensemble 0
        if (run_set[c]) begin
          ready_next = '0;
          to_ready_next = frames_now;
          base_known_next = 1'b0;
          first_next = '0;
        end

        if (frame_held) begin
          held_next = held_next + 1'b1;
          if (!base_known_next) begin
            base_next = frame_event.ring_index;
            base_known_next = 1'b1;
          end
          if (to_ready_next <= FrameCountW'(1)) begin
            ready_next = ready_next + 1'b1;
            to_ready_next = hop_now;
          end else begin
            to_ready_next = to_ready_next - 1'b1;
          end
        end
        if (job_release && (job_ctx == ctx_t'(c))) begin
          owed_next = owed_next + RingCountW'(job_hop);
          held_next = held_next - RingCountW'(job_hop);
        end

        // a fresh job takes the oldest ready ensemble
        if (take && (take_index == CtxIndexW'(c))) begin
          ready_next = ready_next - 1'b1;
          base_sum = (RingCountW + 1)'(base_q[c]) + (RingCountW + 1)'(svd_cfg[c].hop);
          base_next = (base_sum >= (RingCountW + 1)'(ring_frames[c])) ?
              RingW'(base_sum - (RingCountW + 1)'(ring_frames[c])) : RingW'(base_sum);
          first_next = first_frame_q[c] + FrameNumberW'(svd_cfg[c].hop);
        end

        if (run_clear[c] || (!run[c] && !stopping_q[c] && (held_q[c] != '0 || ready_q[c] != '0))) begin
          stopping_q[c] <= 1'b1;
        end else if (release_all[c]) begin
          // no frame is held and no job of the context ends in this cycle, so held_q[c] equals held_next
          owed_next = owed_next + held_q[c];
          held_next = '0;
          ready_next = '0;
          to_ready_next = svd_cfg[c].frames;
          base_known_next = 1'b0;
          first_next = '0;
          stopping_q[c] <= 1'b0;
        end

        // a frame written while run is clear is owed at once, added last to keep the port path short
        if (frame_hit && !frame_held) begin
          owed_next = owed_next + 1'b1;
        end

        owed_q[c] <= owed_next;
        held_q[c] <= held_next;
        ready_q[c] <= ready_next;
        to_ready_q[c] <= to_ready_next;
        base_q[c] <= base_next;
        base_known_q[c] <= base_known_next;
        first_frame_q[c] <= first_next;
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_outputs
    assign ready[c] = ready_q[c];
    assign held[c] = held_q[c];
    assign owing[c] = (owed_q[c] != '0);
    assign next_base[c] = base_q[c];
    assign next_first_frame[c] = first_frame_q[c];
  end

  assign stopping = stopping_q;

`ifndef SYNTHESIS
  held_not_below_hop :
  assert property (@(posedge clk) disable iff (!rst_n) job_release |-> held_q[job_ctx] >= RingCountW'(job_hop));

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    held_within_ring :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[c] <= ring_frames[c] || !run[c]);

    ready_needs_base :
    assert property (@(posedge clk) disable iff (!rst_n) ready_q[c] != '0 |-> base_known_q[c]);

    ready_within_held :
    assert property (@(posedge clk) disable iff (!rst_n) ready_q[c] <= held_q[c]);

    no_run_set_while_stopping :
    assert property (@(posedge clk) disable iff (!rst_n) run_set[c] |-> !stopping_q[c]);

    release_all_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_all[c] |-> !(job_release && job_ctx == ctx_t'(c)) &&
        !(frame_valid && frame_event.ctx == ctx_t'(c) && run[c] && !stopping_q[c]));

    take_needs_ready :
    assert property (@(posedge clk) disable iff (!rst_n) take && take_index == CtxIndexW'(c) |-> ready_q[c] != '0);
  end
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      held_not_below_hop_proof : assert (!job_release || held_q[job_ctx] >= RingCountW'(job_hop));
    end
  end
`endif

endmodule
