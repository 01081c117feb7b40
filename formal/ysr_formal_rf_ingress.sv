module ysr_formal_rf_ingress
  import ysr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acq_cfg_t [YsrFormalCfg.num_contexts-1:0] acq_cfg,
    input logic     [YsrFormalCfg.num_contexts-1:0] dead,
    input logic     [                         23:0] fire_timeout,
    input logic     [                 AxiDataW-1:0] s_axis_tdata,
    input logic     [                  RfUserW-1:0] s_axis_tuser,
    input logic                                     s_axis_tlast,
    input logic                                     s_axis_tvalid,
    input logic                                     issue_valid,
    input issue_t                                   issue,
    input logic                                     token_ready,
    input logic                                     bf_release,
    input slot_t                                    bf_release_slot,
    input logic                                     watch_pick
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned Slots = Cfg.rf_slots;
  localparam int unsigned Groups = Cfg.num_channels / BeatChannels;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned SeqW = 8;
  localparam int unsigned TimeoutMax = 6;

  logic s_axis_tready;
  logic issue_ready;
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
  ) dut (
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
        watch_ptr <= dut.token_write;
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
        if (issued[s] || dut.entry_state[s] != 2'd1) begin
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
      assume (!issue_valid || allowance_now != '0);
      for (int s = 0; s < int'(Slots); s++) begin
        // the scheduler hands out a slot only after it came back
        assume (!issued[s] || (!at_ingress[s] && !at_bf[s]));
        assume (!bf_returned[s] || at_bf[s]);
      end
      assume (issue.empty || 32'(issue.slot) < Slots);
      assume (!bf_release || 32'(bf_release_slot) < Slots);
      assume (32'(issue.ctx) < Contexts);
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
      token_matches_issue :
      assert (!(watching && token_pop && popped == watch_seq) ||
              (token.ctx == watch_record.ctx && token.angle == watch_record.angle &&
               token.first == watch_record.first && token.last == watch_record.last &&
               (token.full ? token.slot == watch_record.slot && !watch_record.empty : 1'b1)));
      token_count_matches : assert (32'(dut.token_count) == 32'(SeqW'(pushed - popped)));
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
      holds[i] = dut.token_valid_flag[i] && !dut.token_record[i].empty &&
          (!dut.token_done[i] || dut.token_full[i]);
      for (int s = 0; s < int'(Slots); s++) begin
        holds_slot[s][i] = holds[i] && 32'(dut.token_record[i].slot) == 32'(s);
      end
    end
  end

  for (genvar i = 0; i < int'(Depth); i++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        queue_window :
        assert (dut.token_valid_flag[i] == ({1'b0, 3'(i - 32'(dut.token_read))} < dut.token_count));
        empty_done :
        assert (!dut.token_valid_flag[i] || !dut.token_record[i].empty || dut.token_done[i]);
        full_only_granted :
        assert (!dut.token_valid_flag[i] || !dut.token_full[i] ||
                (dut.token_done[i] && !dut.token_record[i].empty));
        slot_in_range : assert (!holds[i] || 32'(dut.token_record[i].slot) < Slots);
        pending_owned :
        assert (!holds[i] || dut.token_done[i] ||
                dut.entry_state[dut.token_record[i].slot] != 2'd0 &&
                dut.entry_token[dut.token_record[i].slot] == 3'(i) ||
                dut.full_pending && dut.full_pending_token == 3'(i));
      end
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        entry_points_to_token :
        assert (dut.entry_state[s] == 2'd0 ||
                (dut.entry_state[s] != 2'd3 && dut.token_valid_flag[dut.entry_token[s]] &&
                 !dut.token_done[dut.entry_token[s]] &&
                 !dut.token_record[dut.entry_token[s]].empty &&
                 32'(dut.token_record[dut.entry_token[s]].slot) == 32'(s) &&
                 !(dut.full_pending && dut.full_pending_token == dut.entry_token[s])));
        slot_held_once :
        assert ((holds_slot[s] & (holds_slot[s] - 1'b1)) == '0 && (!slot_release[s] || holds_slot[s] == '0) &&
                at_ingress[s] == (slot_release[s] || holds_slot[s] != '0) &&
                !(at_ingress[s] && at_bf[s]));
        timer_is_age : assert (dut.entry_state[s] != 2'd1 || dut.entry_timer[s] == 24'(age[s]));
      end
    end
  end

  logic [Slots-1:0] used;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      used[s] = dut.entry_state[s] != 2'd0;
    end
  end

  always_comb begin
    if (rst_n) begin
      age_order_total : assert (!(used[0] && used[1]) || dut.older[0][1] != dut.older[1][0]);
      assert (!(used[0] && used[2]) || dut.older[0][2] != dut.older[2][0]);
      assert (!(used[1] && used[2]) || dut.older[1][2] != dut.older[2][1]);
      age_order_acyclic :
      assert (!(used == '1 && dut.older[0][1] && dut.older[1][2] && dut.older[2][0]) &&
              !(used == '1 && dut.older[0][2] && dut.older[2][1] && dut.older[1][0]));
      assert (!dut.older[0][0] && !dut.older[1][1] && !dut.older[2][2]);
      packet_inside_count : assert (!dut.packet_hit || dut.packet_index <= dut.packet_final);
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (32'(dut.token_count) <= Depth &&
              dut.token_write == 3'(32'(dut.token_read) + 32'(dut.token_count)));
      pending_token_live :
      assert (!dut.full_pending || (dut.token_valid_flag[dut.full_pending_token] &&
                                    !dut.token_done[dut.full_pending_token] &&
                                    !dut.token_record[dut.full_pending_token].empty));
      followed_record_queued :
      assert (!watching || (dut.token_valid_flag[watch_ptr] &&
                            dut.token_record[watch_ptr] == watch_record &&
                            watch_ptr == 3'(dut.token_read + 3'(watch_seq - popped)) &&
                            SeqW'(watch_seq - popped) < SeqW'(dut.token_count)));
      allowance_covers_queue :
      assert ((!issue_ready || 32'(dut.token_count) + 4 <= Depth) &&
              32'(dut.token_count) + 32'(allowance) <= Depth - 1);
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        grant_times_out : assert (dut.entry_state[s] != 2'd1 || 32'(age[s]) <= 32'(fire_timeout));
      end
    end
  end

`ifdef PACKET_TIMEOUT
  // cycles since the last beat, counted at the input port
  logic arrived;
  logic arrived_last;
  logic [7:0] stall;
  logic hit_last;
  slot_t hit_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_last <= 1'b0;
      stall <= '0;
      hit_last <= 1'b0;
      hit_slot <= '0;
    end else begin
      arrived <= s_axis_tvalid && s_axis_tready;
      arrived_last <= arrived;
      stall <= arrived ? '0 : (stall == '1) ? stall : stall + 1'b1;
      hit_last <= dut.packet_hit;
      hit_slot <= dut.packet_slot;
    end
  end

  always_comb begin
    if (rst_n) begin
      stalled_packet_times_out : assert (!dut.packet_hit || 32'(stall) <= 32'(fire_timeout));
      stalled_packet_released :
      assert (!hit_last || arrived_last || dut.packet_hit || slot_release[hit_slot]);
      packet_idle_is_stall : assert (!dut.packet_hit || dut.packet_idle == 24'(stall));
      timed_out : cover (hit_last && !arrived_last && !dut.packet_hit);
    end
  end
`endif

endmodule
