module ysr_formal_fire_sched
  import ysr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [YsrFormalCfg.num_contexts-1:0]                 run,
    input logic          [YsrFormalCfg.num_contexts-1:0]                 dead,
    input logic          [YsrFormalCfg.num_contexts-1:0]                 run_set,
    input acq_cfg_t      [YsrFormalCfg.num_contexts-1:0]                 acq_cfg,
    input logic          [YsrFormalCfg.num_contexts-1:0][   WeightW-1:0] weight,
    input logic          [                         23:0]                 quantum,
    input logic          [YsrFormalCfg.num_contexts-1:0][RingCountW-1:0] ring_frames,
    input logic                                                          counter_clear,
    input logic                                                          fire_ready,
    input logic                                                          issue_ready,
    input logic          [    YsrFormalCfg.rf_slots-1:0]                 ingress_slot_release,
    input logic                                                          bf_slot_release_valid,
    input slot_t                                                         bf_slot_release_slot,
    input logic          [                          2:0]                 ring_release_valid,
    input ring_release_t [                          2:0]                 ring_release
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned Slots = Cfg.rf_slots;

  logic fire_valid;
  fire_grant_t fire;
  logic issue_valid;
  issue_t issue;
  logic served_valid;
  ctx_t served_ctx;
  logic [PixelCountW-1:0] served_pixels;
  logic [Contexts-1:0][31:0] wait_max;
  logic [Contexts-1:0] busy;

  ysr_fire_sched #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .acq_cfg(acq_cfg),
      .weight(weight),
      .quantum(quantum),
      .ring_frames(ring_frames),
      .counter_clear(counter_clear),
      .fire_valid(fire_valid),
      .fire_ready(fire_ready),
      .fire(fire),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      .ingress_slot_release(ingress_slot_release),
      .bf_slot_release_valid(bf_slot_release_valid),
      .bf_slot_release_slot(bf_slot_release_slot),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      .served_valid(served_valid),
      .served_ctx(served_ctx),
      .served_pixels(served_pixels),
      .wait_max(wait_max),
      .busy(busy)
  );

  // slots held downstream, as the ingress and delay generator see them
  logic [Slots-1:0] owned;
  logic [Slots-1:0] issuing;
  logic [Slots-1:0] returned;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      returned[s] = ingress_slot_release[s] || (bf_slot_release_valid && 32'(bf_slot_release_slot) == 32'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      owned <= (owned & ~returned) | issuing;
    end
  end

  // environment, starting in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int s = 0; s < int'(Slots); s++) begin
        // only a slot that went out with a grant comes back, and from one port
        assume (!returned[s] || owned[s]);
        assume (!(ingress_slot_release[s] && bf_slot_release_valid && 32'(bf_slot_release_slot) == 32'(s)));
      end
      assume (!bf_slot_release_valid || 32'(bf_slot_release_slot) < Slots);
    end
  end

  ysr_formal_sched_check #(
      .Holders(1)
  ) check (
      .clk(clk),
      .rst_n(rst_n),
      .run_set(run_set),
      .acq_cfg(acq_cfg),
      .ring_frames(ring_frames),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      .busy(busy),
      .fire_valid(fire_valid),
      .fire(fire),
      .issue_valid(issue_valid),
      .issue(issue),
      .held(owned),
      .slot_free(dut.slot_free),
      .offer_slot(dut.offer_slot),
      .offer_first(dut.offer_first),
      .release_valid(dut.release_valid),
      .release_record(dut.release_record),
      .next_valid(dut.next_valid),
      .next_ctx(dut.next_ctx),
      .current_valid(dut.current_valid),
      .current_ctx(dut.current_ctx),
      .current_angle(dut.current_angle),
      .drr_pointer(dut.drr.pointer),
      .ring_held(dut.ring_held),
      .ring_size(dut.ring_size),
      .issuing(issuing)
  );

endmodule
