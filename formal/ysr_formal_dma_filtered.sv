module ysr_formal_dma_filtered
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       filt_valid,
    input filt_beat_t                                 filt_beat,
    input logic                                       start_valid,
    input ctx_t                                       start_ctx,
    input logic       [              FrameCountW-1:0] start_frames,
    input logic                                       abort_valid,
    input ctx_t                                       abort_ctx,
    input logic       [YsrFormalCfg.num_contexts-1:0] run,
    input logic       [YsrFormalCfg.num_contexts-1:0] kill_now,
    input logic       [YsrFormalCfg.num_contexts-1:0] clear_dead,
    input logic       [YsrFormalCfg.num_contexts-1:0] head_valid,
    input buffer_t                                    head         [YsrFormalCfg.num_contexts],
    input logic       [YsrFormalCfg.num_contexts-1:0] program_ended,
    input logic       [YsrFormalCfg.num_contexts-1:0] write_full,
    input logic       [YsrFormalCfg.num_contexts-1:0] status_room,
    input logic                                       wr_ready,
    input logic                                       data_pop,
    input logic                                       b_valid,
    input ctx_t                                       b_ctx,
    input logic                                       status_ready
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned CtxIndexW = clog2_min1(Contexts);
  localparam int unsigned BeatsW = FrameCountW + 2;
  localparam int unsigned OpenW = 8;
  // intake states by value, in their declaration order
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateDecide = 3'd1;
  localparam logic [2:0] StateWrite = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateDiscard = 3'd4;

  logic [Contexts-1:0] run_last;
  logic [Contexts-1:0] run_set;
  logic [Contexts-1:0] dead;
  logic [Contexts-1:0] kill;
  logic filt_ready;
  logic [Contexts-1:0] head_pop;
  logic wr_valid;
  dma_req_t wr_req;
  logic data_valid;
  axi_w_t data;
  logic status_valid;
  status_req_t status;
  logic [Contexts-1:0] blocks_written;
  logic [Contexts-1:0] blocks_dropped;
  logic [Contexts-1:0] busy;

  assign run_set = run & ~run_last;
  assign kill = kill_now & ~dead;

  ysr_dma_filtered #(
      .Cfg(Cfg)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .filt_valid    (filt_valid),
      .filt_ready    (filt_ready),
      .filt_beat     (filt_beat),
      .start_valid   (start_valid),
      .start_ctx     (start_ctx),
      .start_frames  (start_frames),
      .abort_valid   (abort_valid),
      .abort_ctx     (abort_ctx),
      .run           (run),
      .dead          (dead),
      .kill          (kill),
      .run_set       (run_set),
      .head_valid    (head_valid),
      .head          (head),
      .program_ended (program_ended),
      .write_full    (write_full),
      .status_room   (status_room),
      .head_pop      (head_pop),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_req        (wr_req),
      .data_valid    (data_valid),
      .data          (data),
      .data_pop      (data_pop),
      .b_valid       (b_valid),
      .b_ctx         (b_ctx),
      .status_valid  (status_valid),
      .status_ready  (status_ready),
      .status        (status),
      .blocks_written(blocks_written),
      .blocks_dropped(blocks_dropped),
      .busy          (busy)
  );

  ysr_dma_filtered_check #(
      .Contexts(Contexts)
  ) check (
      .clk           (clk),
      .rst_n         (rst_n),
      .filt_ctx      (filt_beat.ctx),
      .start_valid   (start_valid),
      .start_ctx     (start_ctx),
      .start_frames  (start_frames),
      .abort_valid   (abort_valid),
      .abort_ctx     (abort_ctx),
      .kill          (kill),
      .run_set       (run_set),
      .head_valid    (head_valid),
      .head          (head),
      .head_pop      (head_pop),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_ctx        (wr_req.ctx),
      .wr_addr       (wr_req.addr),
      .wr_discard    (wr_req.discard),
      .blocks_dropped(blocks_dropped),
      .block_open    (dut.decide_write),
      .open_page     (dut.burst_page)
  );

  ysr_dma_hold_check #(
      .Contexts (Contexts),
      .HoldSlack(5)
  ) hold_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .stream_valid(filt_valid),
      .stream_ready(filt_ready),
      .stream_ctx  (filt_beat.ctx),
      .head_pop    (head_pop),
      .write_full  (write_full),
      .wr_valid    (wr_valid),
      .wr_ctx      (wr_req.ctx),
      .wr_discard  (wr_req.discard),
      .data_valid  (data_valid),
      .intake_idle (dut.intake == StateIdle)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  ysr_formal_dma_dead #(
      .Contexts(Contexts)
  ) context_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .kill      (kill),
      .clear_dead(clear_dead),
      .busy      (busy),
      .run_last  (run_last),
      .dead      (dead)
  );

  // jobs and blocks as the SVD engine sends them
  logic [Contexts-1:0] job_active;
  logic [FrameCountW-1:0] job_frames[Contexts];
  logic in_block;
  ctx_t block_ctx;
  logic [BeatsW-1:0] beats;
  logic beat_take;
  logic [CtxIndexW-1:0] beat_index;
  logic [BeatsW-1:0] beat_number;

  assign beat_take   = filt_valid && filt_ready;
  assign beat_index  = filt_beat.ctx[CtxIndexW-1:0];
  assign beat_number = in_block ? beats : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= '0;
      for (int c = 0; c < int'(Contexts); c++) begin
        job_frames[c] <= '0;
      end
      in_block <= 1'b0;
      block_ctx <= '0;
      beats <= '0;
    end else begin
      if (beat_take) begin
        in_block <= !filt_beat.block_last;
        block_ctx <= filt_beat.ctx;
        beats <= filt_beat.block_last ? '0 : beat_number + 1'b1;
        if (filt_beat.last) begin
          job_active[beat_index] <= 1'b0;
        end
      end
      if (abort_valid && in_block && block_ctx == abort_ctx) begin
        in_block <= 1'b0;
        beats <= '0;
      end
      for (int c = 0; c < int'(Contexts); c++) begin
        if (start_valid && start_ctx == ctx_t'(c)) begin
          job_active[c] <= 1'b1;
          job_frames[c] <= start_frames;
        end
        if (abort_valid && abort_ctx == ctx_t'(c)) begin
          job_active[c] <= 1'b0;
        end
      end
    end
  end

  // writes issued and not answered, per context
  logic [Contexts-1:0][OpenW-1:0] writes_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        writes_open[c] <= writes_open[c] +
            OpenW'(wr_valid && wr_ready && !wr_req.discard && wr_req.ctx == ctx_t'(c)) -
            OpenW'(b_valid && b_ctx == ctx_t'(c));
      end
    end
  end

  logic filt_waiting;
  ctx_t last_ctx;
  logic last_block_last;
  logic last_last;
  logic [Contexts-1:0] head_kept;
  buffer_t head_last[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_waiting <= 1'b0;
      head_kept <= '0;
    end else begin
      filt_waiting <= filt_valid && !filt_ready;
      head_kept <= head_valid & ~head_pop & ~kill & ~run_set;
    end
  end

  always_ff @(posedge clk) begin
    last_ctx <= filt_beat.ctx;
    last_block_last <= filt_beat.block_last;
    last_last <= filt_beat.last;
    head_last <= head;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && started) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        // run is set only on an inactive, live context without a job
        assume (!run_set[c] || (!busy[c] && !dead[c] && !job_active[c]));
        // the current buffer stays until the unit retires it, and holds at least one page
        assume (!head_kept[c] || (head_valid[c] && head[c] == head_last[c]));
        assume (!head_valid[c] || head[c].count != '0);
        // the bus unit takes the requests of a dead context at once
        assume (!(write_full[c] && dead[c]));
      end
      // a job starts between jobs of its context, with one to max_frames frames per block
      assume (!start_valid || (32'(start_ctx) < Contexts && !job_active[start_ctx[CtxIndexW-1:0]] &&
                               start_frames != '0 && 32'(start_frames) <= Cfg.max_frames));
      assume (!abort_valid || (32'(abort_ctx) < Contexts && job_active[abort_ctx[CtxIndexW-1:0]]));
      // beats belong to an active job, a block keeps its context, and a block is N x 4 beats
      assume (!filt_valid || (32'(filt_beat.ctx) < Contexts && job_active[beat_index] &&
                              !(abort_valid && abort_ctx == filt_beat.ctx)));
      assume (!filt_valid || !in_block || filt_beat.ctx == block_ctx);
      assume (!filt_valid || filt_beat.block_last ==
              (beat_number == BeatsW'({job_frames[beat_index], 2'b00} - 1'b1)));
      assume (!filt_valid || !filt_beat.last || filt_beat.block_last);
      // a refused beat is held until it is taken or its job is aborted
      assume (!filt_waiting || (abort_valid && abort_ctx == last_ctx) ||
              (filt_valid && filt_beat.ctx == last_ctx && filt_beat.block_last == last_block_last &&
               filt_beat.last == last_last));
      // the bus answers only open writes, and pops a W beat or takes a request only when offered
      assume (!b_valid || (32'(b_ctx) < Contexts && writes_open[b_ctx[CtxIndexW-1:0]] != '0));
      assume (!data_pop || data_valid);
      assume (!wr_ready || wr_valid);
`ifdef ABORT_IN_DRAIN
      // one context with one-frame blocks and a four-page buffer, which keeps the trace short
      assume (!filt_valid || filt_beat.ctx == '0);
      assume (!start_valid || (start_ctx == '0 && start_frames == FrameCountW'(1)));
      assume (kill_now == '0 && head_valid[0] && head[0].count == CountW'(4));
`endif
`ifdef HOLD_CHECK
      // a bus that takes every request of a context below its write limit at once, and every W beat
      assume (wr_ready == (wr_valid && (wr_req.discard || !write_full[wr_req.ctx[CtxIndexW-1:0]])));
      assume (data_pop == data_valid);
`endif
    end
  end

  // induction helpers, left out of a bounded run that keeps only the check's properties
`ifndef CHECK_ONLY
  logic [FrameCountW-1:0] open_frames;
  logic flushed;
  logic flush_skipped;
  logic cut_seen;
  logic [1:0] queued;
  logic queue_ptr;
  dma_req_t queue_first;
  dma_req_t queue_second;
  logic burst_busy;
  logic [BeatsW-1:0] burst_beats;

  assign queued = dut.u_intake.u_burst.u_requests.count;
  assign queue_ptr = dut.u_intake.u_burst.u_requests.read_ptr;
  assign queue_first = dut.u_intake.u_burst.u_requests.storage[queue_ptr];
  assign queue_second = dut.u_intake.u_burst.u_requests.storage[!queue_ptr];
  assign burst_busy = dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending;
  assign burst_beats = {dut.u_intake.u_burst.bursts[FrameCountW-1:0], dut.u_intake.u_burst.partial};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_frames <= '0;
      flushed <= 1'b0;
      flush_skipped <= 1'b0;
      cut_seen <= 1'b0;
    end else if (dut.decide_write) begin
      open_frames <= check.frames[check.open_ctx];
      flushed <= 1'b0;
      flush_skipped <= 1'b0;
      cut_seen <= 1'b0;
    end else begin
      if (dut.u_intake.u_burst.flush_now && dut.u_intake.u_burst.partial != '0) begin
        flushed <= 1'b1;
      end
      // a flushed partial burst leaves as a discard and takes no page of the port
      if (dut.u_intake.u_burst.skip_valid && !cut_seen && !dut.cut) begin
        flush_skipped <= 1'b1;
      end
      if (dut.cut) begin
        cut_seen <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      queue_first_in_place :
      assert (queued == '0 || (check.port_open && queue_first.ctx == check.port_ctx && cut_seen) ||
              (check.port_open && queue_first.ctx == check.port_ctx &&
                               queue_first.addr == {check.port_page, 8'h00} && (!queue_first.discard || (flushed && queued == 2'd1))));
      queue_second_in_place :
      assert (queued != 2'd2 || (queue_second.ctx == check.port_ctx && cut_seen) ||
              (queue_second.ctx == check.port_ctx &&
                                 queue_second.addr == {check.port_page + 1'b1, 8'h00} &&
                                 (!queue_second.discard || flushed)));
      burst_in_step :
      assert (!burst_busy || (check.port_open && dut.u_intake.u_burst.active_ctx == check.port_ctx &&
                              (cut_seen || dut.u_intake.u_burst.page == check.port_page + PageW'(queued)) &&
                              !dut.u_intake.u_burst.second_open));
      bursts_counted :
      assert (!check.port_open || cut_seen ||
              (32'(check.port_left) + 32'(dut.u_intake.u_burst.bursts) + 32'(flushed) ==
               32'(open_frames) + 32'(queued) + 32'(flush_skipped) &&
               32'(queued) <= 32'(dut.u_intake.u_burst.bursts) + 32'(flushed)));
      flush_skip_after_flush :
      assert (!flush_skipped || (flushed && queued == '0 && !burst_busy));
      cut_block_discarded :
      assert (!cut_seen || ((queued == '0 || dut.u_intake.u_burst.discarding) &&
                            (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending)));
      queue_per_context :
      assert (dut.u_intake.u_burst.u_requests.write_ptr == (queue_ptr ^ queued[0]) && queued != 2'd3 &&
              (dut.u_intake.u_burst.active || dut.u_intake.u_burst.partial == '0) && (!flushed || !dut.u_intake.u_burst.active) &&
              (queued == '0 || 32'(check.port_ctx) < Contexts) &&
              dut.u_intake.u_burst.queued[check.port_ctx[CtxIndexW-1:0]] == queued &&
              dut.u_intake.u_burst.queued[!check.port_ctx[CtxIndexW-1:0]] == '0);
      intake_state :
      assert (32'(dut.current) < Contexts && dut.intake <= StateDiscard &&
              (dut.intake == StateIdle || dut.u_intake.current_hot == Contexts'(1) << dut.current) &&
              (dut.intake != StateDecide || (filt_waiting && last_ctx == dut.current)) &&
              (!in_block || dut.intake == StateIdle || block_ctx == dut.current) &&
              ((dut.intake != StateWrite && dut.intake != StateDiscard) || in_block ||
               (filt_waiting && last_ctx == dut.current)) &&
              (dut.intake == StateWrite || dut.intake == StateDiscard || !in_block) &&
              ((dut.intake != StateWrite && dut.intake != StateDrain) || !dut.end_due[dut.cur]) &&
              (!dut.abandoned || dut.intake == StateIdle || dut.intake == StateDrain) &&
              !(dut.abandoned && dut.current_end) &&
              (dut.intake == StateIdle || dut.intake == StateDrain || !dut.current_end));
      burst_unit_state :
      assert ((dut.intake != StateDrain || (!dut.u_intake.u_burst.discarding && dut.current == check.port_ctx)) &&
              (dut.intake != StateDrain || dut.abandoned ||
               (!burst_busy && !flushed && 32'(dut.u_intake.u_burst.bursts) == 32'(open_frames))) &&
              (!dut.u_intake.u_burst.abort_pending || dut.u_intake.u_burst.active) &&
              dut.u_intake.u_burst.active_ctx == check.port_ctx &&
              (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending || dut.intake == StateWrite) &&
              (!dut.u_intake.u_burst.discarding || (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending) &&
               cut_seen && dut.u_intake.u_burst.discard_ctx == check.port_ctx) &&
              (!check.port_open || (open_frames != '0 && 32'(open_frames) <= Cfg.max_frames)));
      bursts_within_block :
      assert (!check.port_open ||
              32'(dut.u_intake.u_burst.bursts) + 32'(dut.u_intake.u_burst.active) + 32'(flushed) <= 32'(open_frames));
      beats_in_burst :
      assert (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending ||
              (beat_number == burst_beats && (!in_block || block_ctx == check.port_ctx) &&
               32'(dut.u_intake.u_burst.bursts) < 32'(open_frames) && open_frames == job_frames[dut.cur]));
      write_with_burst :
      assert (dut.intake != StateWrite ||
              (dut.u_intake.u_burst.active && !dut.u_intake.u_burst.abort_pending && dut.current == check.port_ctx &&
               (dut.current_dead || (check.live && check.live_ctx == dut.cur))));
      draining_block_live :
      assert (dut.intake != StateDrain || dut.current_dead || (dut.abandoned && !check.live) ||
              (dut.burst_drained && !check.live) ||
              (!dut.burst_drained && check.live && !dut.u_intake.u_burst.discarding));
      live_block_kept :
      assert (!check.live || (check.port_open && check.port_ctx == ctx_t'(check.live_ctx) &&
                              !dut.end_due[check.live_ctx] && !cut_seen && dut.cur == check.live_ctx &&
                              !dut.abandoned &&
                              dut.used[check.live_ctx] &&
                              ((job_active[check.live_ctx] && !check.job_first[check.live_ctx]) ||
                               (dut.intake == StateDrain && dut.current_end)) &&
                              (dut.intake == StateWrite || dut.intake == StateDrain) &&
                              dut.current_fill == check.live_before &&
                              check.used[check.live_ctx] == check.live_before + CountW'(open_frames)));
    end
  end

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        frames_kept :
        assert (dut.block_pages[c] == check.frames[c] && job_frames[c] == check.frames[c] &&
                (!job_active[c] || (check.frames[c] != '0 && 32'(check.frames[c]) <= Cfg.max_frames)));
        fill_matches :
        assert (dut.fill[c] == check.used[c] || (dut.end_due[c] && check.used[c] == '0));
        unused_buffer_empty : assert (dut.used[c] || dut.fill[c] == '0);
        job_after_retire :
        assert (!check.job_first[c] || dut.cur != CtxIndexW'(c) || dut.current_dead ||
                (dut.intake != StateWrite && (dut.intake != StateDrain || dut.current_end || dut.abandoned)));
        // a job that follows an unretired buffer has placed no block yet
        job_behind_end :
        assert (!job_active[c] || check.job_first[c] ||
                (!dut.end_due[c] && !(dut.intake == StateDrain && dut.current_end && dut.cur == CtxIndexW'(c))));
        job_first_retired :
        assert ((job_active[c] && !check.job_first[c]) || check.used[c] == '0 || dut.end_due[c] ||
                (dut.intake == StateDrain && dut.current_end && dut.cur == CtxIndexW'(c)));
      end
    end
  end

`endif

`ifdef HOLD_CHECK
  logic [31:0] hold_plus;

  assign hold_plus = 32'(dut.u_intake.hold);

  always_comb begin
    if (rst_n) begin
      charge_follows_hold :
      assert (32'(dut.u_intake.hold) <= StreamHoldMax &&
              (dut.intake != StateDecide || 32'(hold_check.charge) <= hold_plus + 1) &&
              (dut.intake != StateWrite || 32'(hold_check.charge) <= hold_plus + 2) &&
              (dut.intake != StateDrain || 32'(hold_check.charge) <= hold_plus + 2 +
               (dut.abandoned ? 2 - 32'(dut.u_intake.u_burst.abort_pending) : 0)) &&
              (dut.intake != StateDiscard || 32'(hold_check.charge) <= hold_plus + 3) &&
              (dut.intake != StateIdle || 32'(hold_check.charge) <= hold_plus + 3 + 2 * 32'(dut.abandoned)));
    end
  end
`endif

`ifdef FILTERED_COVER
  always_comb begin
    if (rst_n) begin
      second_block_placed : cover (dut.decide_write && check.used[beat_index] != '0);
      buffer_retired_for_block : cover (|head_pop && dut.decide_retire);
      block_held_in_write : cover (dut.intake == StateWrite && 32'(hold_check.charge) >= 4);
    end
  end
`endif

endmodule
