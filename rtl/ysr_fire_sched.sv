module ysr_fire_sched #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned RingPorts = 3,
    localparam int unsigned QuantumW = 24,
    localparam int unsigned WaitW = 32
) (
    input logic clk,
    input logic rst_n,

    // context table
    input logic              [Contexts-1:0]                          run,
    input logic              [Contexts-1:0]                          dead,
    input logic              [Contexts-1:0]                          run_set,
    input ysr_pkg::acq_cfg_t [Contexts-1:0]                          acq_cfg,
    input logic              [Contexts-1:0][   ysr_pkg::WeightW-1:0] weight,
    input logic              [QuantumW-1:0]                          quantum,
    input logic              [Contexts-1:0][ysr_pkg::RingCountW-1:0] ring_frames,
    input logic                                                      counter_clear,

    // firing grants to the receive board
    output logic                 fire_valid,
    input  logic                 fire_ready,
    output ysr_pkg::fire_grant_t fire,

    // issue records to the ingress
    output logic            issue_valid,
    input  logic            issue_ready,
    output ysr_pkg::issue_t issue,

    // slot credits back from the ingress (mask) and the delay generator
    input logic           [Slots-1:0] ingress_slot_release,
    input logic                       bf_slot_release_valid,
    input ysr_pkg::slot_t             bf_slot_release_slot,

    // ring frames back from compound, DMA and SVD scheduler
    input logic                   [RingPorts-1:0] ring_release_valid,
    input ysr_pkg::ring_release_t [RingPorts-1:0] ring_release,

    // counters and status
    output logic                                                served_valid,
    output ysr_pkg::ctx_t                                       served_ctx,
    output logic          [ysr_pkg::PixelCountW-1:0]            served_pixels,
    output logic          [            Contexts-1:0][WaitW-1:0] wait_max,
    output logic          [            Contexts-1:0]            busy
);

  import ysr_pkg::*;

  localparam int unsigned CostW = PixelCountW + AngleCountW;
  localparam int unsigned ScaledW = QuantumW + WeightW;
  localparam int unsigned QuantumHalfW = QuantumW / 2;
  localparam int unsigned ReleaseSumW = RingCountW + 2;

  // per-context cost and quantum, two stages each
  logic [Contexts-1:0][PixelCountW-1:0] pixels;
  logic [Contexts-1:0][AngleCountW-1:0] angles;
  logic [Contexts-1:0][CostW-1:0] cost;
  logic [Contexts-1:0][WeightW+QuantumHalfW-1:0] scaled_low;
  logic [Contexts-1:0][WeightW+QuantumHalfW-1:0] scaled_high;
  logic [Contexts-1:0][ScaledW-1:0] context_quantum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixels <= '0;
      angles <= '0;
      cost <= '0;
      scaled_low <= '0;
      scaled_high <= '0;
      context_quantum <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        pixels[c] <= PixelCountW'(acq_cfg[c].cols) * PixelCountW'(acq_cfg[c].rows);
        angles[c] <= acq_cfg[c].angles;
        cost[c] <= CostW'(pixels[c]) * CostW'(angles[c]);
        scaled_low[c] <= (WeightW + QuantumHalfW)'(weight[c]) *
            (WeightW + QuantumHalfW)'(quantum[QuantumHalfW-1:0]);
        scaled_high[c] <= (WeightW + QuantumHalfW)'(weight[c]) *
            (WeightW + QuantumHalfW)'(quantum[QuantumW-1:QuantumHalfW]);
        context_quantum[c] <= (ScaledW'(scaled_high[c]) << QuantumHalfW) + ScaledW'(scaled_low[c]);
      end
    end
  end

  // ring accounting
  logic [Contexts-1:0][RingCountW-1:0] ring_free;
  logic [Contexts-1:0][RingCountW-1:0] ring_held;
  logic [Contexts-1:0][RingCountW-1:0] ring_size;
  logic [RingPorts-1:0] release_valid;
  ring_release_t [RingPorts-1:0] release_record;
  logic [Contexts-1:0][ReleaseSumW-1:0] released;
  logic [Contexts-1:0] eligible;
  logic [Contexts-1:0] admit_onehot;
  logic admit_valid;
  ctx_t admit_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid  <= '0;
      release_record <= '0;
    end else begin
      release_valid  <= ring_release_valid;
      release_record <= ring_release;
    end
  end

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      released[c] = '0;
      for (int p = 0; p < int'(RingPorts); p++) begin
        if (release_valid[p] && 32'(release_record[p].ctx) == 32'(c)) begin
          released[c] = released[c] + ReleaseSumW'(release_record[p].count);
        end
      end
      admit_onehot[c] = admit_valid && 32'(admit_ctx) == 32'(c);
      eligible[c] = run[c] && !dead[c] && !run_set[c] && ring_free[c] != '0 && cost[c] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free <= '0;
      ring_held <= '0;
      ring_size <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (run_set[c]) begin
          ring_free[c] <= ring_frames[c];
          ring_held[c] <= '0;
          ring_size[c] <= ring_frames[c];
        end else begin
          ring_free[c] <= RingCountW'(ReleaseSumW'(ring_free[c]) + released[c] -
                                     ReleaseSumW'(admit_onehot[c]));
          ring_held[c] <= RingCountW'(ReleaseSumW'(ring_held[c]) - released[c] +
                                     ReleaseSumW'(admit_onehot[c]));
        end
      end
    end
  end

  // group choice
  logic next_valid;

  ysr_fire_drr #(
      .Cfg(Cfg),
      .CostW(CostW),
      .QuantumW(ScaledW)
  ) drr (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(eligible),
      .cost(cost),
      .quantum(context_quantum),
      .hold(next_valid),
      .admit_valid(admit_valid),
      .admit_ctx(admit_ctx)
  );

  // admitted groups, current and next
  ctx_t next_ctx;
  angle_t next_final;
  logic [PixelCountW-1:0] next_pixels;
  logic current_valid;
  ctx_t current_ctx;
  angle_t current_angle;
  angle_t current_final;
  logic [PixelCountW-1:0] current_pixels;

  // offer register and slot credits
  logic [Slots-1:0] slot_free;
  logic [Slots-1:0] slot_take;
  logic [Slots-1:0] slot_return;
  slot_t take_slot;
  slot_t offer_slot;
  logic offer_first;
  logic offer_last;
  logic [PixelCountW-1:0] offer_pixels;
  logic accept;
  logic offer_open;
  logic current_dead;
  logic load_offer;
  logic push_empty;
  logic step;
  logic current_done;
  logic take_next;

  always_comb begin
    take_slot = '0;
    for (int s = int'(Slots) - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        take_slot = slot_t'(s);
      end
    end
  end

  assign accept = fire_valid && fire_ready;
  assign offer_open = !fire_valid || accept;
  assign current_dead = dead[current_ctx];
  assign load_offer = current_valid && !current_dead && (|slot_free) && issue_ready && offer_open;
  assign push_empty = current_valid && current_dead && !fire_valid && issue_ready;
  assign step = load_offer || push_empty;
  assign current_done = step && current_angle == current_final;
  assign take_next = next_valid && (!current_valid || current_done);

  always_comb begin
    slot_take = '0;
    if (load_offer) begin
      slot_take[take_slot] = 1'b1;
    end
    slot_return = ingress_slot_release;
    if (bf_slot_release_valid) begin
      slot_return[bf_slot_release_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_ctx <= '0;
      next_final <= '0;
      next_pixels <= '0;
      current_valid <= 1'b0;
      current_ctx <= '0;
      current_angle <= '0;
      current_final <= '0;
      current_pixels <= '0;
    end else begin
      if (admit_valid) begin
        next_valid <= 1'b1;
        next_ctx <= admit_ctx;
        next_final <= angle_t'(angles[admit_ctx] - 1'b1);
        next_pixels <= pixels[admit_ctx];
      end else if (take_next) begin
        next_valid <= 1'b0;
      end

      if (take_next) begin
        current_valid <= 1'b1;
        current_ctx <= next_ctx;
        current_angle <= '0;
        current_final <= next_final;
        current_pixels <= next_pixels;
      end else if (current_done) begin
        current_valid <= 1'b0;
      end else if (step) begin
        current_angle <= current_angle + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free <= '1;
      fire_valid <= 1'b0;
      fire <= '0;
      offer_slot <= '0;
      offer_first <= 1'b0;
      offer_last <= 1'b0;
      offer_pixels <= '0;
    end else begin
      slot_free <= (slot_free & ~slot_take) | slot_return;
      if (load_offer) begin
        fire_valid <= 1'b1;
        fire.ctx <= current_ctx;
        fire.angle <= current_angle;
        offer_slot <= take_slot;
        offer_first <= current_angle == '0;
        offer_last <= current_angle == current_final;
        offer_pixels <= current_pixels;
      end else if (accept) begin
        fire_valid <= 1'b0;
      end
    end
  end

  // issue records, one per grant or per skipped angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue <= '0;
      served_valid <= 1'b0;
      served_ctx <= '0;
      served_pixels <= '0;
    end else begin
      issue_valid <= accept || push_empty;
      if (accept) begin
        issue.ctx   <= fire.ctx;
        issue.angle <= fire.angle;
        issue.first <= offer_first;
        issue.last  <= offer_last;
        issue.empty <= 1'b0;
        issue.slot  <= offer_slot;
      end else if (push_empty) begin
        issue.ctx   <= current_ctx;
        issue.angle <= current_angle;
        issue.first <= current_angle == '0;
        issue.last  <= current_angle == current_final;
        issue.empty <= 1'b1;
        issue.slot  <= '0;
      end
      served_valid <= accept;
      served_ctx <= fire.ctx;
      served_pixels <= offer_pixels;
    end
  end

  // longest wait from eligibility to admission
  logic [Contexts-1:0][WaitW-1:0] wait_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
      wait_max   <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (counter_clear) begin
          wait_max[c] <= '0;
        end else if (admit_onehot[c] && wait_count[c] > wait_max[c]) begin
          wait_max[c] <= wait_count[c];
        end

        if (admit_onehot[c] || !eligible[c]) begin
          wait_count[c] <= '0;
        end else if (wait_count[c] != '1) begin
          wait_count[c] <= wait_count[c] + 1'b1;
        end
      end
    end
  end

  // a group admitted in the cycle that clears run is held only from the next edge, and the ingress shows an
  // issue record in its busy two edges after the record leaves, so both count here until then
  logic [Contexts-1:0] eligible_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_seen <= '0;
    end else begin
      eligible_seen <= eligible;
    end
  end

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      busy[c] = eligible_seen[c] ||
          (current_valid && 32'(current_ctx) == 32'(c)) ||
          (next_valid && 32'(next_ctx) == 32'(c)) ||
          (fire_valid && 32'(fire.ctx) == 32'(c)) ||
          (issue_valid && 32'(issue.ctx) == 32'(c));
    end
  end

`ifndef SYNTHESIS
  logic [Contexts-1:0][ReleaseSumW-1:0] ring_total;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      ring_total[c] = ReleaseSumW'(ring_free[c]) + ReleaseSumW'(ring_held[c]);
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_ring_checks
    ring_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_total[c] == ReleaseSumW'(ring_size[c]))
    else $error("ysr_fire_sched: context %0d ring free plus held differs from its size", c);

    release_within_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !run_set[c] |-> released[c] <= ReleaseSumW'(ring_held[c]))
    else $error("ysr_fire_sched: context %0d returned a ring frame it did not hold", c);

    run_set_with_ring_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_set[c] |-> ring_held[c] == '0 && released[c] == '0)
    else $error("ysr_fire_sched: context %0d run set while ring frames are held", c);

    admit_with_free_frame :
    assert property (@(posedge clk) disable iff (!rst_n) admit_onehot[c] |-> ring_free[c] != '0)
    else $error("ysr_fire_sched: context %0d admitted with a full ring", c);
  end

  slot_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_take & ~slot_free) == '0)
  else $error("ysr_fire_sched: slot credit taken twice");

  slot_returned_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ingress_slot_release & slot_free) == '0)
  else $error("ysr_fire_sched: ingress returned a free slot credit");

  bf_slot_returned_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_slot_release_valid |-> !slot_free[bf_slot_release_slot])
  else $error("ysr_fire_sched: delay generator returned a free slot credit");

  slot_returned_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_slot_release_valid |-> !ingress_slot_release[bf_slot_release_slot])
  else $error("ysr_fire_sched: one slot credit returned by two ports");

  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_slot_release_valid |-> 32'(bf_slot_release_slot) < Slots)
  else $error("ysr_fire_sched: slot index beyond the slot count");

  fire_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid && !fire_ready |=> fire_valid && $stable(
      fire
  ))
  else $error("ysr_fire_sched: fire grant changed before it was taken");

  offer_owns_its_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fire_valid |-> !slot_free[offer_slot])
  else $error("ysr_fire_sched: offered firing lost its slot credit");

  group_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid |-> current_angle <= current_final)
  else $error("ysr_fire_sched: angle beyond the group");

  grant_becomes_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |=> issue_valid && !issue.empty && issue.ctx == $past(
      fire.ctx
  ) && issue.angle == $past(
      fire.angle
  ) && issue.slot == $past(
      offer_slot
  ))
  else $error("ysr_fire_sched: grant without its issue record");

  issue_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue.empty |-> $past(
      accept
  ))
  else $error("ysr_fire_sched: issue record without a grant");

  admit_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> busy[admit_ctx])
  else $error("ysr_fire_sched: group admitted for a context not reported busy");

  issue_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> busy[issue.ctx])
  else $error("ysr_fire_sched: issue record for a context not reported busy");

  empty_issue_only_dead :
  assert property (@(posedge clk) disable iff (!rst_n) push_empty |-> dead[current_ctx])
  else $error("ysr_fire_sched: empty issue record for a live context");

`endif

`ifdef FORMAL
  logic accept_seen;
  fire_grant_t accept_grant;
  slot_t accept_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seen  <= 1'b0;
      accept_grant <= '0;
      accept_slot  <= '0;
    end else begin
      accept_seen  <= accept;
      accept_grant <= fire;
      accept_slot  <= offer_slot;
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_ring_proof
    always_comb begin
      if (rst_n) begin
        ring_conserved_proof :
        assert (ReleaseSumW'(ring_free[c]) + ReleaseSumW'(ring_held[c]) ==
                ReleaseSumW'(ring_size[c]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      slot_taken_when_free_proof : assert ((slot_take & ~slot_free) == '0);
      offer_owns_its_slot_proof : assert (!fire_valid || !slot_free[offer_slot]);
      grant_becomes_issue_proof :
      assert (!accept_seen || (issue_valid && !issue.empty && issue.ctx == accept_grant.ctx &&
                               issue.angle == accept_grant.angle && issue.slot == accept_slot));
      issue_from_grant_proof : assert (!issue_valid || issue.empty || accept_seen);
      group_in_order_proof : assert (!current_valid || current_angle <= current_final);
    end
  end
`endif

endmodule
