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
  localparam int unsigned RingPorts = 3;
  localparam int unsigned SumW = RingCountW + 2;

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
  logic [Slots-1:0] offered;
  logic [Slots-1:0] returned;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      issuing[s] = issue_valid && !issue.empty && 32'(issue.slot) == 32'(s);
      offered[s] = fire_valid && 32'(dut.offer_slot) == 32'(s);
      returned[s] = ingress_slot_release[s] ||
          (bf_slot_release_valid && 32'(bf_slot_release_slot) == 32'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      owned <= (owned & ~returned) | issuing;
    end
  end

  // ring frames whose group has reached the ingress, and releases still in the scheduler's input register
  logic [Contexts-1:0][SumW-1:0] frames_out;
  logic [Contexts-1:0][SumW-1:0] release_now;
  logic [Contexts-1:0][SumW-1:0] release_pending;
  logic [Contexts-1:0][SumW-1:0] admitted;
  logic [Contexts-1:0] opened;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      release_now[c] = '0;
      release_pending[c] = '0;
      for (int p = 0; p < int'(RingPorts); p++) begin
        if (ring_release_valid[p] && 32'(ring_release[p].ctx) == 32'(c)) begin
          release_now[c] = release_now[c] + SumW'(ring_release[p].count);
        end
        if (dut.release_valid[p] && 32'(dut.release_record[p].ctx) == 32'(c)) begin
          release_pending[c] = release_pending[c] + SumW'(dut.release_record[p].count);
        end
      end
      opened[c] = issue_valid && issue.first && 32'(issue.ctx) == 32'(c);
      admitted[c] = SumW'(dut.next_valid && 32'(dut.next_ctx) == 32'(c)) +
          SumW'(dut.current_valid && 32'(dut.current_ctx) == 32'(c) && dut.current_angle == '0) +
          SumW'(fire_valid && 32'(fire.ctx) == 32'(c) && dut.offer_first) + SumW'(opened[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_out <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        frames_out[c] <= frames_out[c] + SumW'(opened[c]) - release_now[c];
      end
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
        assume (!(ingress_slot_release[s] && bf_slot_release_valid &&
                  32'(bf_slot_release_slot) == 32'(s)));
      end
      assume (!bf_slot_release_valid || 32'(bf_slot_release_slot) < Slots);
      for (int c = 0; c < int'(Contexts); c++) begin
        // register ranges of the context table
        assume (acq_cfg[c].angles != '0 && 32'(acq_cfg[c].angles) <= Cfg.max_angles);
        assume (32'(ring_frames[c]) <= Cfg.ring_frames);
        // a unit returns only frames of groups it has seen
        assume (release_now[c] <= frames_out[c]);
        // run is set again only once the context has gone inactive
        assume (!run_set[c] || (!busy[c] && frames_out[c] == '0 && release_pending[c] == '0 &&
                                !opened[c]));
      end
      for (int p = 0; p < int'(RingPorts); p++) begin
        assume (!ring_release_valid[p] || 32'(ring_release[p].ctx) < Contexts);
      end
    end
  end

  // proof
  for (genvar s = 0; s < int'(Slots); s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        credit_held_once :
        assert (32'(dut.slot_free[s]) + 32'(offered[s]) + 32'(issuing[s]) + 32'(owned[s]) == 1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      contexts_in_range :
      assert (32'(dut.drr.pointer) < Contexts && (!dut.next_valid || 32'(dut.next_ctx) < Contexts) &&
              (!dut.current_valid || 32'(dut.current_ctx) < Contexts) &&
              (!fire_valid || 32'(fire.ctx) < Contexts) &&
              (!issue_valid || 32'(issue.ctx) < Contexts));
      slots_in_range :
      assert ((!fire_valid || 32'(dut.offer_slot) < Slots) &&
              (!issue_valid || issue.empty || 32'(issue.slot) < Slots));
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        ring_held_matches_groups :
        assert (SumW'(dut.ring_held[c]) == frames_out[c] + admitted[c] + release_pending[c]);
        ring_size_in_range :
        assert (32'(dut.ring_size[c]) <= Cfg.ring_frames && SumW'(frames_out[c]) <= SumW'(dut.ring_size[c]));
      end
    end
  end

endmodule
