module ysr_formal_credit_loop
  import ysr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acq_cfg_t      [YsrFormalCfg.num_contexts-1:0]                 acq_cfg,
    input logic          [YsrFormalCfg.num_contexts-1:0]                 dead,
    input logic          [                         23:0]                 fire_timeout,
    input logic          [                 AxiDataW-1:0]                 s_axis_tdata,
    input logic          [                  RfUserW-1:0]                 s_axis_tuser,
    input logic                                                          s_axis_tlast,
    input logic                                                          s_axis_tvalid,
    input logic                                                          token_ready,
    input logic                                                          bf_release,
    input slot_t                                                         bf_release_slot,
    input logic                                                          watch_pick,
    input logic          [YsrFormalCfg.num_contexts-1:0]                 run,
    input logic          [YsrFormalCfg.num_contexts-1:0]                 run_set,
    input logic          [YsrFormalCfg.num_contexts-1:0][   WeightW-1:0] weight,
    input logic          [                         23:0]                 quantum,
    input logic          [YsrFormalCfg.num_contexts-1:0][RingCountW-1:0] ring_frames,
    input logic                                                          fire_ready,
    input logic          [                          2:0]                 ring_release_valid,
    input ring_release_t [                          2:0]                 ring_release
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned Slots = Cfg.rf_slots;
  localparam int unsigned Groups = Cfg.num_channels / BeatChannels;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  logic s_axis_tready;
  logic issue_valid;
  issue_t issue;
  logic issue_ready;
  logic fire_valid;
  fire_grant_t fire;
  logic served_valid;
  ctx_t served_ctx;
  logic [PixelCountW-1:0] served_pixels;
  logic [Contexts-1:0][31:0] wait_max;
  logic [Contexts-1:0] sched_busy;
  logic wr_valid;
  slot_t wr_slot;
  logic [GroupW-1:0] wr_group;
  logic [SampleW-1:0] wr_sample;
  logic [AxiDataW-1:0] wr_data;
  logic token_valid;
  token_t token;
  logic [Slots-1:0] slot_release;
  logic [Contexts-1:0][1:0] discard_count;
  logic [Contexts-1:0][1:0] lost_count;
  logic [Contexts-1:0] busy;

  ysr_rf_ingress #(
      .Cfg(Cfg)
  ) ingress (
      .clk(clk),
      .rst_n(rst_n),
      .acq_cfg(acq_cfg),
      .dead(dead),
      .fire_timeout(fire_timeout),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      .wr_valid(wr_valid),
      .wr_slot(wr_slot),
      .wr_group(wr_group),
      .wr_sample(wr_sample),
      .wr_data(wr_data),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .slot_release(slot_release),
      .discard_count(discard_count),
      .lost_count(lost_count),
      .busy(busy)
  );

  ysr_fire_sched #(
      .Cfg(Cfg)
  ) sched (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .acq_cfg(acq_cfg),
      .weight(weight),
      .quantum(quantum),
      .ring_frames(ring_frames),
      .counter_clear(1'b0),
      .fire_valid(fire_valid),
      .fire_ready(fire_ready),
      .fire(fire),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      .ingress_slot_release(slot_release),
      .bf_slot_release_valid(bf_release),
      .bf_slot_release_slot(bf_release_slot),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      .served_valid(served_valid),
      .served_ctx(served_ctx),
      .served_pixels(served_pixels),
      .wait_max(wait_max),
      .busy(sched_busy)
  );

  // environment, starting in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the ingress rules, with the issue port driven by the scheduler
  logic [Slots-1:0] at_ingress;
  logic [Slots-1:0] at_bf;

  ysr_formal_ingress_check #(
      .IssueAssumed(1'b0)
  ) ingress_check (
      .clk(clk),
      .rst_n(rst_n),
      .started(started),
      .acq_cfg(acq_cfg),
      .fire_timeout(fire_timeout),
      .issue_valid(issue_valid),
      .issue(issue),
      .issue_ready(issue_ready),
      .fire_valid(fire_valid),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .slot_release(slot_release),
      .bf_release(bf_release),
      .bf_release_slot(bf_release_slot),
      .watch_pick(watch_pick),
      .token_record(ingress.token_record),
      .token_valid_flag(ingress.token_valid_flag),
      .token_done(ingress.token_done),
      .token_full(ingress.token_full),
      .token_write(ingress.token_write),
      .token_read(ingress.token_read),
      .token_count(ingress.token_count),
      .full_pending(ingress.full_pending),
      .full_pending_token(ingress.full_pending_token),
      .entry_state(ingress.entry_state),
      .entry_token(ingress.entry_token),
      .entry_timer(ingress.entry_timer),
      .older(ingress.older),
      .starts(ingress.starts),
      .chosen(ingress.chosen),
      .packet_hit(ingress.packet_hit),
      .packet_index(ingress.packet_index),
      .packet_final(ingress.packet_final),
      .at_ingress(at_ingress),
      .at_bf(at_bf)
  );

  // the scheduler rules, with each slot credit held by the ingress or the delay generator
  ysr_formal_sched_check #(
      .Holders(2)
  ) sched_check (
      .clk(clk),
      .rst_n(rst_n),
      .run_set(run_set),
      .acq_cfg(acq_cfg),
      .ring_frames(ring_frames),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      .busy(sched_busy),
      .fire_valid(fire_valid),
      .fire(fire),
      .issue_valid(issue_valid),
      .issue(issue),
      .held({at_bf, at_ingress}),
      .slot_free(sched.slot_free),
      .offer_slot(sched.offer_slot),
      .offer_first(sched.offer_first),
      .release_valid(sched.release_valid),
      .release_record(sched.release_record),
      .next_valid(sched.next_valid),
      .next_ctx(sched.next_ctx),
      .current_valid(sched.current_valid),
      .current_ctx(sched.current_ctx),
      .current_angle(sched.current_angle),
      .drr_pointer(sched.drr.pointer),
      .ring_held(sched.ring_held),
      .ring_size(sched.ring_size),
      .issuing()
  );

endmodule
