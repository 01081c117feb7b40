module ysr_formal_ingress_check
  import ysr_pkg::*;
#(
    // 1 where the harness drives the issue port and assumes its rules, 0 where the scheduler drives it and
    // the rules are proved
    parameter bit IssueAssumed = 1'b1,
    localparam ysr_cfg_t Cfg = YsrFormalCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned Groups = Cfg.num_channels / BeatChannels,
    localparam int unsigned BeatW = $clog2(Groups * Cfg.num_samples + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic started,

    input acq_cfg_t [Contexts-1:0] acq_cfg,
    input logic [23:0] fire_timeout,
    input logic issue_valid,
    input issue_t issue,
    input logic issue_ready,
    input logic fire_valid,
    input logic token_valid,
    input logic token_ready,
    input token_t token,
    input logic [Slots-1:0] slot_release,
    input logic bf_release,
    input slot_t bf_release_slot,
    input logic watch_pick,

    // ingress state
    input issue_t [7:0] token_record,
    input logic [7:0] token_valid_flag,
    input logic [7:0] token_done,
    input logic [7:0] token_full,
    input logic [2:0] token_write,
    input logic [2:0] token_read,
    input logic [3:0] token_count,
    input logic full_pending,
    input logic [2:0] full_pending_token,
    input logic [Slots-1:0][1:0] entry_state,
    input logic [Slots-1:0][2:0] entry_token,
    input logic [Slots-1:0][23:0] entry_timer,
    input logic [Slots-1:0][Slots-1:0] older,
    input logic starts,
    input logic [Slots-1:0] chosen,
    input logic packet_hit,
    input logic [BeatW-1:0] packet_index,
    input logic [BeatW-1:0] packet_final,

    output logic [Slots-1:0] at_ingress,
    output logic [Slots-1:0] at_bf
);

  localparam int unsigned SeqW = 8;
  localparam int unsigned TimeoutMax = 6;
  localparam int unsigned Depth = 8;

  // slot ownership as the scheduler sees it
  logic token_pop;
  logic [Slots-1:0] issued;
  logic [Slots-1:0] popped_full;
  logic [Slots-1:0] bf_returned;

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
        watch_ptr <= token_write;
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
        if (issued[s] || entry_state[s] != 2'd1) begin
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

  // issue port rules
  if (IssueAssumed) begin : g_issue_assumed
    always_comb begin
      if (rst_n) begin
        assume (!issue_valid || allowance_now != '0);
        for (int s = 0; s < int'(Slots); s++) begin
          // the scheduler hands out a slot only after it came back
          assume (!issued[s] || (!at_ingress[s] && !at_bf[s]));
        end
        assume (issue.empty || 32'(issue.slot) < Slots);
        assume (32'(issue.ctx) < Contexts);
      end
    end
  end else begin : g_issue_proved
    always_comb begin
      if (rst_n) begin
        issue_within_allowance : assert (32'(allowance_now) >= 32'(issue_valid) + 32'(fire_valid));
        issue_into_returned_slot : assert ((issued & (at_ingress | at_bf)) == '0);
      end
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < int'(Slots); s++) begin
        // the delay generator returns only the slots of full tokens it took
        assume (!bf_returned[s] || at_bf[s]);
      end
      assume (!bf_release || 32'(bf_release_slot) < Slots);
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
      token_count_matches : assert (32'(token_count) == 32'(SeqW'(pushed - popped)));
      slot_released_once :
      assert ((slot_release & ~at_ingress) == '0 && (popped_full & ~at_ingress) == '0 &&
              (slot_release & popped_full) == '0);
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        grant_times_out : assert (entry_state[s] != 2'd1 || 32'(age[s]) <= 32'(fire_timeout));
        taken_before_timeout : assert (!(starts && chosen[s]) || 32'(age[s]) < 32'(fire_timeout));
      end
    end
  end

  // induction helpers: token queue shape, table entries and the followed record
  logic [Depth-1:0] holds;
  logic [Slots-1:0][Depth-1:0] holds_slot;

  always_comb begin
    for (int i = 0; i < int'(Depth); i++) begin
      holds[i] = token_valid_flag[i] && !token_record[i].empty && (!token_done[i] || token_full[i]);
      for (int s = 0; s < int'(Slots); s++) begin
        holds_slot[s][i] = holds[i] && 32'(token_record[i].slot) == 32'(s);
      end
    end
  end

  for (genvar i = 0; i < int'(Depth); i++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        queue_window : assert (token_valid_flag[i] == ({1'b0, 3'(i - 32'(token_read))} < token_count));
        empty_done : assert (!token_valid_flag[i] || !token_record[i].empty || token_done[i]);
        full_only_granted :
        assert (!token_valid_flag[i] || !token_full[i] || (token_done[i] && !token_record[i].empty));
        slot_in_range : assert (!holds[i] || 32'(token_record[i].slot) < Slots);
        pending_owned :
        assert (!holds[i] || token_done[i] ||
                entry_state[token_record[i].slot] != 2'd0 && entry_token[token_record[i].slot] == 3'(i) ||
                full_pending && full_pending_token == 3'(i));
      end
    end
  end

  for (genvar s = 0; s < int'(Slots); s++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        entry_points_to_token :
        assert (entry_state[s] == 2'd0 ||
                (entry_state[s] != 2'd3 && token_valid_flag[entry_token[s]] &&
                 !token_done[entry_token[s]] && !token_record[entry_token[s]].empty &&
                 32'(token_record[entry_token[s]].slot) == 32'(s) &&
                 !(full_pending && full_pending_token == entry_token[s])));
        slot_held_once :
        assert ((holds_slot[s] & (holds_slot[s] - 1'b1)) == '0 && (!slot_release[s] || holds_slot[s] == '0) &&
                at_ingress[s] == (slot_release[s] || holds_slot[s] != '0) && !(at_ingress[s] && at_bf[s]));
        timer_is_age : assert (entry_state[s] != 2'd1 || entry_timer[s] == 24'(age[s]));
      end
    end
  end

  logic [Slots-1:0] used;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      used[s] = entry_state[s] != 2'd0;
    end
  end

  always_comb begin
    if (rst_n) begin
      age_order_total : assert (!(used[0] && used[1]) || older[0][1] != older[1][0]);
      assert (!(used[0] && used[2]) || older[0][2] != older[2][0]);
      assert (!(used[1] && used[2]) || older[1][2] != older[2][1]);
      age_order_acyclic :
      assert (!(used == '1 && older[0][1] && older[1][2] && older[2][0]) &&
              !(used == '1 && older[0][2] && older[2][1] && older[1][0]));
      assert (!older[0][0] && !older[1][1] && !older[2][2]);
      packet_inside_count : assert (!packet_hit || packet_index <= packet_final);
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_pointers :
      assert (32'(token_count) <= Depth && token_write == 3'(32'(token_read) + 32'(token_count)));
      pending_token_live :
      assert (!full_pending || (token_valid_flag[full_pending_token] && !token_done[full_pending_token] &&
                                !token_record[full_pending_token].empty));
      followed_record_queued :
      assert (!watching || (token_valid_flag[watch_ptr] && token_record[watch_ptr] == watch_record &&
                            watch_ptr == 3'(token_read + 3'(watch_seq - popped)) &&
                            SeqW'(watch_seq - popped) < SeqW'(token_count)));
      allowance_covers_queue :
      assert ((!issue_ready || 32'(token_count) + 4 <= Depth) &&
              32'(token_count) + 32'(allowance) <= Depth - 1);
    end
  end

endmodule
