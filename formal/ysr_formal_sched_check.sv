module ysr_formal_sched_check
  import ysr_pkg::*;
#(
    // downstream units that can hold a slot credit, one flag per slot each
    parameter int unsigned Holders = 1,
    localparam ysr_cfg_t Cfg = YsrFormalCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned RingPorts = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [Contexts-1:0] run_set,
    input acq_cfg_t [Contexts-1:0] acq_cfg,
    input logic [Contexts-1:0][RingCountW-1:0] ring_frames,
    input logic [RingPorts-1:0] ring_release_valid,
    input ring_release_t [RingPorts-1:0] ring_release,
    input logic [Contexts-1:0] busy,
    input logic fire_valid,
    input fire_grant_t fire,
    input logic issue_valid,
    input issue_t issue,
    input logic [Holders-1:0][Slots-1:0] held,

    // scheduler state
    input logic [Slots-1:0] slot_free,
    input slot_t offer_slot,
    input logic offer_first,
    input logic [RingPorts-1:0] release_valid,
    input ring_release_t [RingPorts-1:0] release_record,
    input logic next_valid,
    input ctx_t next_ctx,
    input logic current_valid,
    input ctx_t current_ctx,
    input angle_t current_angle,
    input ctx_t drr_pointer,
    input logic [Contexts-1:0][RingCountW-1:0] ring_held,
    input logic [Contexts-1:0][RingCountW-1:0] ring_size,

    output logic [Slots-1:0] issuing
);

  localparam int unsigned SumW = RingCountW + 2;

  // slot credits on their way out
  logic [Slots-1:0] offered;
  logic [Slots-1:0][31:0] held_total;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      issuing[s] = issue_valid && !issue.empty && 32'(issue.slot) == 32'(s);
      offered[s] = fire_valid && 32'(offer_slot) == 32'(s);
      held_total[s] = '0;
      for (int h = 0; h < int'(Holders); h++) begin
        held_total[s] = held_total[s] + 32'(held[h][s]);
      end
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
        if (release_valid[p] && 32'(release_record[p].ctx) == 32'(c)) begin
          release_pending[c] = release_pending[c] + SumW'(release_record[p].count);
        end
      end
      opened[c] = issue_valid && issue.first && 32'(issue.ctx) == 32'(c);
      admitted[c] = SumW'(next_valid && 32'(next_ctx) == 32'(c)) +
          SumW'(current_valid && 32'(current_ctx) == 32'(c) && current_angle == '0) +
          SumW'(fire_valid && 32'(fire.ctx) == 32'(c) && offer_first) + SumW'(opened[c]);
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

  // environment
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        // register ranges of the context table
        assume (acq_cfg[c].angles != '0 && 32'(acq_cfg[c].angles) <= Cfg.max_angles);
        assume (32'(ring_frames[c]) <= Cfg.ring_frames);
        // a unit returns only frames of groups it has seen
        assume (release_now[c] <= frames_out[c]);
        // run is set again only once the context has gone inactive
        assume (!run_set[c] || (!busy[c] && frames_out[c] == '0 && release_pending[c] == '0 && !opened[c]));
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
        assert (32'(slot_free[s]) + 32'(offered[s]) + 32'(issuing[s]) + held_total[s] == 1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      contexts_in_range :
      assert (32'(drr_pointer) < Contexts && (!next_valid || 32'(next_ctx) < Contexts) &&
              (!current_valid || 32'(current_ctx) < Contexts) && (!fire_valid || 32'(fire.ctx) < Contexts) &&
              (!issue_valid || 32'(issue.ctx) < Contexts));
      slots_in_range :
      assert ((!fire_valid || 32'(offer_slot) < Slots) &&
              (!issue_valid || issue.empty || 32'(issue.slot) < Slots));
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        ring_held_matches_groups :
        assert (SumW'(ring_held[c]) == frames_out[c] + admitted[c] + release_pending[c]);
        ring_size_in_range :
        assert (32'(ring_size[c]) <= Cfg.ring_frames && SumW'(frames_out[c]) <= SumW'(ring_size[c]));
      end
    end
  end

endmodule
