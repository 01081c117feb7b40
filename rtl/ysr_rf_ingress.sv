module ysr_rf_ingress #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned Groups = Cfg.num_channels / ysr_pkg::BeatChannels,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned TimeoutW = 24,
    localparam int unsigned EventW = 2
) (
    input logic clk,
    input logic rst_n,

    // context table
    input ysr_pkg::acq_cfg_t [Contexts-1:0] acq_cfg,
    input logic              [Contexts-1:0] dead,
    input logic              [TimeoutW-1:0] fire_timeout,

    // channel data from the receive board
    input  logic [ysr_pkg::AxiDataW-1:0] s_axis_tdata,
    input  logic [ ysr_pkg::RfUserW-1:0] s_axis_tuser,
    input  logic                         s_axis_tlast,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,

    // issue records from the scheduler
    input  logic            issue_valid,
    output logic            issue_ready,
    input  ysr_pkg::issue_t issue,

    // store write port
    output logic                                   wr_valid,
    output ysr_pkg::slot_t                         wr_slot,
    output logic           [           GroupW-1:0] wr_group,
    output logic           [ ysr_pkg::SampleW-1:0] wr_sample,
    output logic           [ysr_pkg::AxiDataW-1:0] wr_data,

    // tokens to the delay generator
    output logic            token_valid,
    input  logic            token_ready,
    output ysr_pkg::token_t token,

    // slot credits of retired grants, counters and status
    output logic [   Slots-1:0]             slot_release,
    output logic [Contexts-1:0][EventW-1:0] discard_count,
    output logic [Contexts-1:0][EventW-1:0] lost_count,
    output logic [Contexts-1:0]             busy
);

  import ysr_pkg::*;

  localparam int unsigned BeatW = $clog2(Groups * Cfg.num_samples + 1);
  localparam int unsigned TokenDepth = 8;
  localparam int unsigned TokenPtrW = $clog2(TokenDepth);
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);
  localparam int unsigned IssueHeadroom = 4;
  localparam int unsigned BeatShift = $clog2(BeatChannels);

  typedef enum logic [1:0] {
    EntryFree,
    EntryWaiting,
    EntryActive
  } entry_state_e;

  // per-context beat count of a firing
  logic [Contexts-1:0][BeatW-1:0] beat_total;
  logic [Contexts-1:0][BeatW-1:0] beat_final;
  logic [Contexts-1:0][GroupW-1:0] group_final;
  logic [Contexts-1:0] shape_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_total <= '0;
      beat_final <= '0;
      group_final <= '0;
      shape_ok <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        beat_total[c] <= BeatW'(acq_cfg[c].channels >> BeatShift) * BeatW'(acq_cfg[c].samples);
        beat_final[c] <= beat_total[c] - 1'b1;
        group_final[c] <= GroupW'((acq_cfg[c].channels >> BeatShift) - 1'b1);
        shape_ok[c] <= acq_cfg[c].channels[BeatShift-1:0] == '0 &&
            acq_cfg[c].channels != '0 && 32'(acq_cfg[c].channels) <= Cfg.num_channels &&
            acq_cfg[c].samples != '0 && 32'(acq_cfg[c].samples) <= Cfg.num_samples;
      end
    end
  end

  // input register; the stream never stalls
  logic beat_valid;
  logic [AxiDataW-1:0] beat_data;
  logic [RfUserW-1:0] beat_user;
  logic beat_last;
  ctx_t beat_ctx;
  angle_t beat_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
      beat_valid <= 1'b0;
      beat_user <= '0;
      beat_last <= 1'b0;
    end else begin
      s_axis_tready <= 1'b1;
      beat_valid <= s_axis_tvalid && s_axis_tready;
      beat_user <= s_axis_tuser;
      beat_last <= s_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    beat_data <= s_axis_tdata;
  end

  assign beat_ctx   = beat_user[RfUserW-1:AngleW];
  assign beat_angle = beat_user[AngleW-1:0];

  // grant table, one entry per slot
  entry_state_e [Slots-1:0] entry_state;
  ctx_t [Slots-1:0] entry_ctx;
  angle_t [Slots-1:0] entry_angle;
  logic [Slots-1:0][TokenPtrW-1:0] entry_token;
  logic [Slots-1:0][TimeoutW-1:0] entry_timer;
  logic [Slots-1:0][Slots-1:0] older;

  // packet in progress
  logic packet_open;
  logic [RfUserW-1:0] packet_user;
  logic packet_hit;
  slot_t packet_slot;
  logic [BeatW-1:0] packet_index;
  logic [BeatW-1:0] packet_final;
  logic [GroupW-1:0] packet_group;
  logic [GroupW-1:0] packet_group_final;
  logic [SampleW-1:0] packet_sample;
  logic [TimeoutW-1:0] packet_idle;

  // matching of a first beat
  logic starts;
  logic cut;
  logic [Slots-1:0] expired;
  logic [Slots-1:0] candidate;
  logic [Slots-1:0] same_ctx;
  logic [Slots-1:0] chosen;
  logic [Slots-1:0] stale;
  logic matched;
  slot_t chosen_slot;
  logic live;

  // an entry that reaches FIRE_TIMEOUT is retired in that cycle and no first beat can take it
  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      expired[s]   = entry_state[s] == EntryWaiting && entry_timer[s] >= fire_timeout;
      same_ctx[s]  = entry_state[s] == EntryWaiting && !expired[s] && entry_ctx[s] == beat_ctx;
      candidate[s] = same_ctx[s] && entry_angle[s] == beat_angle;
    end
    for (int s = 0; s < int'(Slots); s++) begin
      chosen[s] = candidate[s];
      for (int t = 0; t < int'(Slots); t++) begin
        if (candidate[t] && older[t][s]) begin
          chosen[s] = 1'b0;
        end
      end
    end
    chosen_slot = '0;
    for (int s = 0; s < int'(Slots); s++) begin
      if (chosen[s]) begin
        chosen_slot = slot_t'(s);
      end
    end
    for (int s = 0; s < int'(Slots); s++) begin
      stale[s] = starts && same_ctx[s] && |(older[s] & chosen);
    end
  end

  // idle timeout of an open packet
  // a beat in the cycle of the timeout comes too late to keep a grant, and it starts a new packet when the
  // open one holds no grant
  logic idle_expired;
  logic holding;
  logic lapsed;
  assign idle_expired = packet_open && packet_idle >= fire_timeout;
  assign holding = packet_hit && !idle_expired;
  assign lapsed = idle_expired && !packet_hit;

  assign starts = beat_valid && (!packet_open || lapsed || beat_user != packet_user);
  assign cut = beat_valid && packet_open && beat_user != packet_user;
  assign matched = |chosen;
  assign live = matched && !dead[beat_ctx] && shape_ok[beat_ctx];

  // position of this beat
  logic hit;
  slot_t slot;
  logic [BeatW-1:0] index;
  logic [BeatW-1:0] index_final;
  logic [GroupW-1:0] group;
  logic [GroupW-1:0] group_last;
  logic [SampleW-1:0] sample;
  logic at_count;
  logic ends;
  logic complete;
  logic broken_end;
  ctx_t packet_ctx;

  assign packet_ctx = packet_user[RfUserW-1:AngleW];
  assign hit = starts ? live : holding;
  assign slot = starts ? chosen_slot : packet_slot;
  assign index = starts ? '0 : packet_index;
  assign index_final = starts ? beat_final[beat_ctx] : packet_final;
  assign group = starts ? '0 : packet_group;
  assign group_last = starts ? group_final[beat_ctx] : packet_group_final;
  assign sample = starts ? '0 : packet_sample;
  assign at_count = index == index_final;
  assign ends = beat_valid && (beat_last || at_count);
  assign complete = beat_valid && hit && at_count && beat_last && !dead[beat_ctx];
  assign broken_end = beat_valid && hit && ends && !complete;

  // retirement of grants
  logic [Slots-1:0] retire_lost;
  logic [Slots-1:0] retire_broken;
  logic [Slots-1:0] retire_full;
  logic [Slots-1:0] retire_counted;
  logic [Slots-1:0] activate;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      retire_lost[s] = expired[s] || stale[s] ||
          (idle_expired && packet_hit && 32'(packet_slot) == 32'(s));
      retire_broken[s] = (starts && chosen[s] && !live) ||
          (cut && holding && 32'(packet_slot) == 32'(s)) ||
          (broken_end && 32'(slot) == 32'(s));
      retire_full[s] = complete && 32'(slot) == 32'(s);
      retire_counted[s] = (retire_lost[s] || retire_broken[s]) && !dead[entry_ctx[s]];
      activate[s] = starts && chosen[s] && live && !ends;
    end
  end

  // token queue in issue order
  issue_t [TokenDepth-1:0] token_record;
  logic [TokenDepth-1:0] token_valid_flag;
  logic [TokenDepth-1:0] token_done;
  logic [TokenDepth-1:0] token_full;
  logic [TokenPtrW-1:0] token_write;
  logic [TokenPtrW-1:0] token_read;
  logic [TokenCountW-1:0] token_count;
  logic [TokenCountW-1:0] token_count_next;
  logic token_push;
  logic token_pop;
  logic full_pending;
  logic [TokenPtrW-1:0] full_pending_token;

  assign token_push = issue_valid;
  assign token_pop = token_valid && token_ready;
  assign token_count_next = token_count + TokenCountW'(token_push) - TokenCountW'(token_pop);
  assign token_valid = token_valid_flag[token_read] && token_done[token_read];

  always_comb begin
    token.ctx = token_record[token_read].ctx;
    token.angle = token_record[token_read].angle;
    token.first = token_record[token_read].first;
    token.last = token_record[token_read].last;
    token.full = token_full[token_read];
    token.broken = !token_full[token_read];
    token.slot = token_record[token_read].slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_flag <= '0;
      token_done <= '0;
      token_full <= '0;
      token_write <= '0;
      token_read <= '0;
      token_count <= '0;
      issue_ready <= 1'b0;
      full_pending <= 1'b0;
      full_pending_token <= '0;
    end else begin
      token_count  <= token_count_next;
      issue_ready  <= 32'(token_count_next) + IssueHeadroom <= TokenDepth;

      // a full token waits one more cycle so that its last beat is in the store first
      full_pending <= |retire_full;
      for (int s = 0; s < int'(Slots); s++) begin
        if (retire_full[s]) begin
          full_pending_token <= entry_token[s];
        end
      end
      if (full_pending) begin
        token_done[full_pending_token] <= 1'b1;
        token_full[full_pending_token] <= 1'b1;
      end

      for (int s = 0; s < int'(Slots); s++) begin
        if (retire_lost[s] || retire_broken[s]) begin
          token_done[entry_token[s]] <= 1'b1;
        end
      end

      if (token_pop) begin
        token_valid_flag[token_read] <= 1'b0;
        token_read <= token_read + 1'b1;
      end

      if (token_push) begin
        token_valid_flag[token_write] <= 1'b1;
        token_done[token_write] <= issue.empty;
        token_full[token_write] <= 1'b0;
        token_write <= token_write + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_push) begin
      token_record[token_write] <= issue;
    end
  end

  // grant table update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state <= {Slots{EntryFree}};
      entry_ctx <= '0;
      entry_angle <= '0;
      entry_token <= '0;
      entry_timer <= '0;
      older <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (entry_state[s] == EntryWaiting && !expired[s]) begin
          entry_timer[s] <= entry_timer[s] + 1'b1;
        end
        if (retire_lost[s] || retire_broken[s] || retire_full[s]) begin
          entry_state[s] <= EntryFree;
        end else if (activate[s]) begin
          entry_state[s] <= EntryActive;
        end
      end

      if (issue_valid && !issue.empty) begin
        entry_state[issue.slot] <= EntryWaiting;
        entry_ctx[issue.slot]   <= issue.ctx;
        entry_angle[issue.slot] <= issue.angle;
        entry_token[issue.slot] <= token_write;
        entry_timer[issue.slot] <= '0;
        for (int s = 0; s < int'(Slots); s++) begin
          older[s][issue.slot] <= entry_state[s] != EntryFree;
          older[issue.slot][s] <= 1'b0;
        end
      end
    end
  end

  // packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      packet_user <= '0;
      packet_hit <= 1'b0;
      packet_slot <= '0;
      packet_index <= '0;
      packet_final <= '0;
      packet_group <= '0;
      packet_group_final <= '0;
      packet_sample <= '0;
      packet_idle <= '0;
    end else if (beat_valid) begin
      // an overlong packet stays open without its grant, so its tail is dropped uncounted
      packet_open <= !beat_last;
      packet_user <= beat_user;
      packet_hit <= hit && !ends;
      packet_slot <= slot;
      packet_index <= index + 1'b1;
      packet_final <= index_final;
      packet_group_final <= group_last;
      if (group == group_last) begin
        packet_group  <= '0;
        packet_sample <= sample + 1'b1;
      end else begin
        packet_group  <= group + 1'b1;
        packet_sample <= sample;
      end
      packet_idle <= '0;
    end else if (idle_expired) begin
      // the tail of a stalled packet stays open without the grant, and this cycle is its first without a
      // beat, so the count restarts at 1
      packet_open <= packet_hit;
      packet_hit  <= 1'b0;
      packet_idle <= TimeoutW'(1);
    end else if (packet_open) begin
      packet_idle <= packet_idle + 1'b1;
    end
  end

  // store writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= beat_valid && hit;
    end
  end

  always_ff @(posedge clk) begin
    wr_slot   <= slot;
    wr_group  <= group;
    wr_sample <= sample;
    wr_data   <= beat_data;
  end

  // slot credits, counters and status
  logic [Contexts-1:0][EventW-1:0] discard_next;
  logic [Contexts-1:0][EventW-1:0] lost_next;
  logic [Contexts-1:0] busy_next;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      discard_next[c] = '0;
      lost_next[c] = '0;
      busy_next[c] = issue_valid && 32'(issue.ctx) == 32'(c);
      if (starts && !matched && 32'(beat_ctx) == 32'(c)) begin
        discard_next[c] = discard_next[c] + 1'b1;
      end
      if (cut && holding && 32'(packet_ctx) == 32'(c)) begin
        discard_next[c] = discard_next[c] + 1'b1;
      end
      if (broken_end && !dead[c] && 32'(beat_ctx) == 32'(c)) begin
        discard_next[c] = discard_next[c] + 1'b1;
      end
      for (int s = 0; s < int'(Slots); s++) begin
        if (retire_counted[s] && 32'(entry_ctx[s]) == 32'(c)) begin
          lost_next[c] = lost_next[c] + 1'b1;
        end
        if (entry_state[s] != EntryFree && 32'(entry_ctx[s]) == 32'(c)) begin
          busy_next[c] = 1'b1;
        end
      end
      for (int t = 0; t < int'(TokenDepth); t++) begin
        if (token_valid_flag[t] && 32'(token_record[t].ctx) == 32'(c)) begin
          busy_next[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_release <= '0;
      discard_count <= '0;
      lost_count <= '0;
      busy <= '0;
    end else begin
      slot_release <= retire_lost | retire_broken;
      discard_count <= discard_next;
      lost_count <= lost_next;
      busy <= busy_next;
    end
  end

`ifndef SYNTHESIS
  logic [Slots-1:0] entry_used;
  logic [Slots-1:0] entry_active;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      entry_used[s]   = entry_state[s] != EntryFree;
      entry_active[s] = entry_state[s] == EntryActive;
    end
  end

  // an issue record is covered by the scheduler in its own cycle, and from the next edge by this busy
  issue_then_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |=> busy[$past(issue.ctx)])
  else $error("ysr_rf_ingress: issue record not shown in busy at the next edge");

  issue_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue.empty |-> entry_state[issue.slot] == EntryFree)
  else $error("ysr_rf_ingress: issue into a slot whose grant is outstanding");

  issue_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue.empty |-> 32'(issue.slot) < Slots)
  else $error("ysr_rf_ingress: issue slot beyond the slot count");

  token_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> 32'(token_count) < TokenDepth)
  else $error("ysr_rf_ingress: issue record with the token queue full");

  token_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && !token_ready |=> token_valid && $stable(
      token
  ))
  else $error("ysr_rf_ingress: token changed before it was taken");

  one_outcome_per_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire_lost & retire_broken) == '0 && (retire_lost & retire_full) == '0 &&
      (retire_broken & retire_full) == '0)
  else $error("ysr_rf_ingress: grant retired twice in one cycle");

  retire_only_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((retire_lost | retire_broken | retire_full) & ~entry_used) == '0)
  else $error("ysr_rf_ingress: retirement of a free table entry");

  resolve_pending_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_pending |-> token_valid_flag[full_pending_token] && !token_done[full_pending_token])
  else $error("ysr_rf_ingress: full token resolved twice");

  write_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && hit |-> index <= index_final)
  else $error("ysr_rf_ingress: beat written past the firing's count");

  one_active_packet :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_active))
  else $error("ysr_rf_ingress: more than one packet in progress");

  active_entry_is_open_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_active != '0 |-> packet_open && packet_hit && entry_active[packet_slot])
  else $error("ysr_rf_ingress: table and packet state disagree");

  open_packet_owns_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_hit |-> packet_open && 32'(packet_slot) < Slots && entry_active[packet_slot])
  else $error("ysr_rf_ingress: packet writes a slot whose grant is not active");

  // a rewrite of FIRE_TIMEOUT under waiting grants is not checked until the table empties
  logic [TimeoutW-1:0] timeout_seen;
  logic timeout_rewritten;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_seen <= '0;
      timeout_rewritten <= 1'b0;
    end else begin
      timeout_seen <= fire_timeout;
      timeout_rewritten <= (timeout_rewritten && entry_used != '0) || fire_timeout != timeout_seen;
    end
  end

  // cycles since the issue record of each slot, counted apart from the entry timer
  logic [Slots-1:0][TimeoutW-1:0] grant_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_age <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (issue_valid && !issue.empty && 32'(issue.slot) == 32'(s)) begin
          grant_age[s] <= '0;
        end else if (grant_age[s] != '1) begin
          grant_age[s] <= grant_age[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_timeout_checks
    waiting_within_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_state[s] == EntryWaiting && !timeout_rewritten |-> entry_timer[s] <= fire_timeout)
    else $error("ysr_rf_ingress: grant in slot %0d waited past the firing timeout", s);

    taken_before_timeout :
    assert property (@(posedge clk) disable iff (!rst_n)
        starts && chosen[s] |-> grant_age[s] < fire_timeout)
    else $error("ysr_rf_ingress: grant in slot %0d taken at or after the firing timeout", s);
  end

  // a started packet that stops loses its grant and its slot once FIRE_TIMEOUT cycles pass without a beat
  logic [TimeoutW-1:0] packet_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_stall <= '0;
    end else if (beat_valid) begin
      packet_stall <= '0;
    end else if (packet_stall != '1) begin
      packet_stall <= packet_stall + 1'b1;
    end
  end

  stalled_packet_times_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_hit && !timeout_rewritten |-> packet_stall <= fire_timeout)
  else $error("ysr_rf_ingress: started packet kept its grant past the firing timeout");

  stalled_packet_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_hit && !beat_valid |=> packet_hit || slot_release[$past(packet_slot)])
  else $error("ysr_rf_ingress: timed-out packet did not release its slot");

  late_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && packet_hit && !starts && hit |-> packet_stall < fire_timeout)
  else $error("ysr_rf_ingress: beat written after its packet timed out");

`endif

`ifdef FORMAL
  logic [Slots-1:0] entry_used_proof;
  logic [Slots-1:0] entry_active_proof;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      entry_used_proof[s]   = entry_state[s] != EntryFree;
      entry_active_proof[s] = entry_state[s] == EntryActive;
    end
  end

  always_comb begin
    if (rst_n) begin
      token_queue_no_overflow_proof : assert (!issue_valid || 32'(token_count) < TokenDepth);
      one_outcome_per_grant_proof :
      assert ((retire_lost & retire_broken) == '0 && (retire_lost & retire_full) == '0 &&
              (retire_broken & retire_full) == '0);
      retire_only_outstanding_proof :
      assert (((retire_lost | retire_broken | retire_full) & ~entry_used_proof) == '0);
      write_within_count_proof : assert (!(beat_valid && hit) || index <= index_final);
      one_active_packet_proof : assert ((entry_active_proof & (entry_active_proof - 1'b1)) == '0);
      active_entry_is_open_packet_proof :
      assert (entry_active_proof == '0 ||
              (packet_open && packet_hit && entry_active_proof[packet_slot]));
      open_packet_owns_entry_proof :
      assert (!packet_hit ||
              (packet_open && 32'(packet_slot) < Slots && entry_active_proof[packet_slot]));
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_timeout_proof
    always_comb begin
      if (rst_n) begin
        waiting_within_timeout_proof :
        assert (entry_state[s] != EntryWaiting || entry_timer[s] <= fire_timeout);
      end
    end
  end
`endif

endmodule
