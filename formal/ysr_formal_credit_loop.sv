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
  localparam int unsigned SeqW = 8;
  localparam int unsigned TimeoutMax = 6;

  localparam int unsigned RingPorts = 3;
  localparam int unsigned SumW = RingCountW + 2;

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

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // slot ownership as the scheduler sees it
  logic token_pop;
  logic [Slots-1:0] issued;
  logic [Slots-1:0] popped_full;
  logic [Slots-1:0] bf_returned;
  logic [Slots-1:0] at_ingress;
  logic [Slots-1:0] at_bf;

  assign token_pop = token_valid && token_ready;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      issued[s] = issue_valid && !issue.empty && 32'(issue.slot) == 32'(s);
      popped_full[s] = token_pop && token.full && 32'(token.slot) == 32'(s);
      bf_returned[s] = bf_release && 32'(bf_release_slot) == 32'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_ingress <= '0;
      at_bf <= '0;
    end else begin
      at_ingress <= (at_ingress & ~slot_release & ~popped_full) | issued;
      at_bf <= (at_bf & ~bf_returned) | popped_full;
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
        if (sched.release_valid[p] && 32'(sched.release_record[p].ctx) == 32'(c)) begin
          release_pending[c] = release_pending[c] + SumW'(sched.release_record[p].count);
        end
      end
      opened[c] = issue_valid && issue.first && 32'(issue.ctx) == 32'(c);
      admitted[c] = SumW'(sched.next_valid && 32'(sched.next_ctx) == 32'(c)) +
          SumW'(sched.current_valid && 32'(sched.current_ctx) == 32'(c) && sched.current_angle == '0) +
          SumW'(fire_valid && 32'(fire.ctx) == 32'(c) && sched.offer_first) + SumW'(opened[c]);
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

  // the scheduler starts at most two issue records after the last cycle it saw issue_ready
  logic [1:0] allowance;
  logic [1:0] allowance_now;

  assign allowance_now = issue_ready ? 2'd2 : allowance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowance <= '0;
    end else begin
      allowance <= issue_ready ? 2'd2 : allowance - 2'(issue_valid);
    end
  end

  // one issue record picked at random and followed to its token
  logic [SeqW-1:0] pushed;
  logic [SeqW-1:0] popped;
  logic watching;
  logic watch_done;
  issue_t watch_record;
  logic [SeqW-1:0] watch_seq;
  logic [2:0] watch_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
      watching <= 1'b0;
      watch_done <= 1'b0;
      watch_record <= '0;
      watch_seq <= '0;
      watch_ptr <= '0;
    end else begin
      pushed <= pushed + SeqW'(issue_valid);
      popped <= popped + SeqW'(token_pop);
      if (issue_valid && watch_pick && !watching && !watch_done) begin
        watching <= 1'b1;
        watch_record <= issue;
        watch_seq <= pushed;
        watch_ptr <= ingress.token_write;
      end
      if (watching && token_pop && popped == watch_seq) begin
        watching   <= 1'b0;
        watch_done <= 1'b1;
      end
    end
  end

  // age of each waiting grant
  logic [Slots-1:0][7:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (issued[s] || ingress.entry_state[s] != 2'd1) begin
          age[s] <= '0;
        end else begin
          age[s] <= age[s] + 1'b1;
        end
      end
    end
  end

  logic [23:0] timeout_last;

  always_ff @(posedge clk) begin
    timeout_last <= fire_timeout;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int s = 0; s < int'(Slots); s++) begin
        // the delay generator returns only the slots of full tokens it took
        assume (!bf_returned[s] || at_bf[s]);
      end
      assume (!bf_release || 32'(bf_release_slot) < Slots);
      for (int c = 0; c < int'(Contexts); c++) begin
        assume (acq_cfg[c].angles != '0 && 32'(acq_cfg[c].angles) <= Cfg.max_angles);
        assume (32'(ring_frames[c]) <= Cfg.ring_frames);
        // a unit returns only frames of groups it has seen
        assume (release_now[c] <= frames_out[c]);
        // run is set again only once the context has gone inactive
        assume (!run_set[c] || (!sched_busy[c] && frames_out[c] == '0 &&
                                release_pending[c] == '0 && !opened[c]));
      end
      for (int p = 0; p < int'(RingPorts); p++) begin
        assume (!ring_release_valid[p] || 32'(ring_release[p].ctx) < Contexts);
      end
      for (int c = 0; c < int'(Contexts); c++) begin
        // register ranges of the context table
        assume (32'(acq_cfg[c].channels) <= Cfg.num_channels);
        assume (32'(acq_cfg[c].samples) <= Cfg.num_samples);
      end
      // FIRE_TIMEOUT is held at one small value for the whole run
      assume (fire_timeout != '0 && 32'(fire_timeout) <= TimeoutMax);
      assume (!started || fire_timeout == timeout_last);
    end
  end

  // proof
  always_comb begin
    if (rst_n) begin
      issue_within_allowance : assert (32'(allowance_now) >= 32'(issue_valid) + 32'(fire_valid));
      issue_into_returned_slot : assert ((issued & (at_ingress | at_bf)) == '0);
      contexts_in_range :
      assert (32'(sched.drr.pointer) < Contexts &&
              (!sched.next_valid || 32'(sched.next_ctx) < Contexts) &&
              (!sched.current_valid || 32'(sched.current_ctx) < Contexts) &&
              (!fire_valid || 32'(fire.ctx) < Contexts) && (!issue_valid || 32'(issue.ctx) < Contexts));
      slots_in_range :
      assert ((!fire_valid || 32'(sched.offer_slot) < Slots) &&
              (!issue_valid || issue.empty || 32'(issue.slot) < Slots));
      token_matches_issue :
      assert (!(watching && token_pop && popped == watch_seq) ||
              (token.ctx == watch_record.ctx && token.angle == watch_record.angle &&
               token.first == watch_record.first && token.last == watch_record.last &&
               (token.full ? token.slot == watch_record.slot && !watch_record.empty : 1'b1)));
      token_count_matches : assert (32'(ingress.token_count) == 32'(SeqW'(pushed - popped)));
      slot_released_once :
      assert ((slot_release & ~at_ingress) == '0 && (popped_full & ~at_ingress) == '0 &&
              (slot_release & popped_full) == '0);
    end
  end

  // induction helpers: token queue shape, table entries and the followed record
  localparam int unsigned Depth = 8;

  logic [Depth-1:0] holds;
  logic [Slots-1:0][Depth-1:0] holds_slot;

  always_comb begin
    for (int i = 0; i < int'(Depth); i++) begin
      holds[i] = ingress.token_valid_flag[i] && !ingress.token_record[i].empty &&
          (!ingress.token_done[i] || ingress.token_full[i]);
      for (int s = 0; s < int'(Slots); s++) begin
        holds_slot[s][i] = holds[i] && 32'(ingress.token_record[i].slot) == 32'(s);
      end
    end
  end

  for (genvar i = 0; i < int'(Depth); i++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        queue_window :
        assert (ingress.token_valid_flag[i] == ({1'b0, 3'(i - 32'(ingress.token_read))} < ingress.token_count));
        empty_done :
        assert (!ingress.token_valid_flag[i] || !ingress.token_record[i].empty || ingress.token_done[i]);
        full_only_granted :
        assert (!ingress.token_valid_flag[i] || !ingress.token_full[i] ||
                (ingress.token_done[i] && !ingress.token_record[i].empty));
        slot_in_range : assert (!holds[i] || 32'(ingress.token_record[i].slot) < Slots);
        pending_owned :
        assert (!holds[i] || ingress.token_done[i] ||
                ingress.entry_state[ingress.token_record[i].slot] != 2'd0 &&
                ingress.entry_token[ingress.token_record[i].slot] == 3'(i) ||
                ingress.full_pending && ingress.full_pending_token == 3'(i));
      end
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        entry_points_to_token :
        assert (ingress.entry_state[s] == 2'd0 ||
                (ingress.entry_state[s] != 2'd3 && ingress.token_valid_flag[ingress.entry_token[s]] &&
                 !ingress.token_done[ingress.entry_token[s]] &&
                 !ingress.token_record[ingress.entry_token[s]].empty &&
                 32'(ingress.token_record[ingress.entry_token[s]].slot) == 32'(s) &&
                 !(ingress.full_pending && ingress.full_pending_token == ingress.entry_token[s])));
        slot_held_once :
        assert ((holds_slot[s] & (holds_slot[s] - 1'b1)) == '0 && (!slot_release[s] || holds_slot[s] == '0) &&
                at_ingress[s] == (slot_release[s] || holds_slot[s] != '0) &&
                !(at_ingress[s] && at_bf[s]));
        timer_is_age :
        assert (ingress.entry_state[s] != 2'd1 || ingress.entry_timer[s] == 24'(age[s]));
      end
    end
  end

  logic [Slots-1:0] used;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      used[s] = ingress.entry_state[s] != 2'd0;
    end
  end

  always_comb begin
    if (rst_n) begin
      age_order_total :
      assert (!(used[0] && used[1]) || ingress.older[0][1] != ingress.older[1][0]);
      assert (!(used[0] && used[2]) || ingress.older[0][2] != ingress.older[2][0]);
      assert (!(used[1] && used[2]) || ingress.older[1][2] != ingress.older[2][1]);
      age_order_acyclic :
      assert (!(used == '1 && ingress.older[0][1] && ingress.older[1][2] && ingress.older[2][0]) &&
              !(used == '1 && ingress.older[0][2] && ingress.older[2][1] && ingress.older[1][0]));
      assert (!ingress.older[0][0] && !ingress.older[1][1] && !ingress.older[2][2]);
      packet_inside_count :
      assert (!ingress.packet_hit || ingress.packet_index <= ingress.packet_final);
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (32'(ingress.token_count) <= Depth &&
              ingress.token_write == 3'(32'(ingress.token_read) + 32'(ingress.token_count)));
      pending_token_live :
      assert (!ingress.full_pending || (ingress.token_valid_flag[ingress.full_pending_token] &&
                                    !ingress.token_done[ingress.full_pending_token] &&
                                    !ingress.token_record[ingress.full_pending_token].empty));
      followed_record_queued :
      assert (!watching || (ingress.token_valid_flag[watch_ptr] &&
                            ingress.token_record[watch_ptr] == watch_record &&
                            watch_ptr == 3'(ingress.token_read + 3'(watch_seq - popped)) &&
                            SeqW'(watch_seq - popped) < SeqW'(ingress.token_count)));
      allowance_covers_queue :
      assert ((!issue_ready || 32'(ingress.token_count) + 4 <= Depth) &&
              32'(ingress.token_count) + 32'(allowance) <= Depth - 1);
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        ring_held_matches_groups :
        assert (SumW'(sched.ring_held[c]) == frames_out[c] + admitted[c] + release_pending[c]);
        ring_size_in_range :
        assert (32'(sched.ring_size[c]) <= Cfg.ring_frames &&
                SumW'(frames_out[c]) <= SumW'(sched.ring_size[c]));
      end
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        credit_held_once :
        assert (32'(sched.slot_free[s]) + 32'(fire_valid && 32'(sched.offer_slot) == 32'(s)) +
                32'(issued[s]) + 32'(at_ingress[s]) + 32'(at_bf[s]) == 1);
        grant_times_out :
        assert (ingress.entry_state[s] != 2'd1 || 32'(age[s]) <= 32'(fire_timeout));
      end
    end
  end

endmodule
