module ysr_dma_filtered
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          filt_valid,
    output logic                          filt_ready,
    input  filt_beat_t                    filt_beat,
    input  logic                          start_valid,
    input  ctx_t                          start_ctx,
    input  logic        [FrameCountW-1:0] start_frames,
    input  logic                          abort_valid,
    input  ctx_t                          abort_ctx,
    input  logic        [   Contexts-1:0] run,
    input  logic        [   Contexts-1:0] dead,
    input  logic        [   Contexts-1:0] kill,
    input  logic        [   Contexts-1:0] run_set,
    input  logic        [   Contexts-1:0] head_valid,
    input  buffer_t                       head          [Contexts],
    input  logic        [   Contexts-1:0] program_ended,
    input  logic        [   Contexts-1:0] write_full,
    input  logic        [   Contexts-1:0] status_room,
    output logic        [   Contexts-1:0] head_pop,
    output logic                          wr_valid,
    input  logic                          wr_ready,
    output dma_req_t                      wr_req,
    output logic                          data_valid,
    output axi_w_t                        data,
    input  logic                          data_pop,
    input  logic                          b_valid,
    input  ctx_t                          b_ctx,
    output logic                          status_valid,
    input  logic                          status_ready,
    output status_req_t                   status,
    output logic        [   Contexts-1:0] blocks_written,
    output logic        [   Contexts-1:0] blocks_dropped,
    output logic        [   Contexts-1:0] busy
);

  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordPtrW = clog2_min1(RecordDepth);

  // a block record counts its bursts, a status record retires a buffer behind the blocks before it
  typedef struct packed {
    logic is_status;
    logic [DescAddrW-1:0] desc;
    logic irq;
    logic [CountW-1:0] residue;
    logic complete;
    logic drop_before;
  } filt_record_t;

  intake_e intake;
  ctx_t current;
  logic [CtxIndexW-1:0] cur;
  logic current_dead;
  logic [RecordPtrW-1:0] current_slot;
  logic [CountW-1:0] current_fill;
  logic current_end;
  logic late;
  logic cut;
  logic cut_live;
  logic abandoned;

  // per-context job state
  logic [FrameCountW-1:0] block_pages[Contexts];
  logic [CountW-1:0] fill[Contexts];
  logic [Contexts-1:0] dropping;
  logic [Contexts-1:0] used;
  logic [Contexts-1:0] end_due;
  logic [Contexts-1:0] drop_pending;

  logic [RecordPtrW:0] record_count[Contexts];
  logic [RecordPtrW-1:0] record_slot;
  logic [CtxIndexW-1:0] complete_index;
  logic complete_valid;
  logic [Contexts-1:0] status_held;

  // intake and burst assembly
  logic [PageW-1:0] burst_page;
  logic close_valid;
  ctx_t close_ctx;
  logic [BurstCountW-1:0] close_bursts;
  logic burst_drained;
  logic [Contexts-1:0] burst_holding;
  logic skip_valid;
  ctx_t skip_ctx;
  logic beat_take;

  // block start decision
  logic [CountW:0] fill_sum;
  logic fits;
  logic room;
  logic abort_hit;
  logic end_draining;
  logic decide_write;
  logic decide_retire;
  logic decide_drop;
  logic decide_dead;
  logic decide_wait;
  logic end_seen;

  assign fill_sum = {1'b0, fill[cur]} + (CountW + 1)'(block_pages[cur]);
  assign fits = fill_sum <= {1'b0, head[cur].count};
  // a block takes two record places, so the status that ends its job always finds one
  assign room = (32'(record_count[cur]) + 2 <= RecordDepth) && burst_drained;
  assign burst_page = head[cur].page + PageW'(fill[cur]);
  assign end_draining = (intake == IntakeDrain) && current_end;

  always_comb begin
    decide_write  = 1'b0;
    decide_retire = 1'b0;
    decide_drop   = 1'b0;
    decide_dead   = 1'b0;
    decide_wait   = 1'b0;
    if ((intake == IntakeDecide) && !abort_hit) begin
      if (current_dead) begin
        decide_dead = 1'b1;
      end else if (dropping[cur]) begin
        decide_drop = 1'b1;
      end else if (head_valid[cur] && room && !end_due[cur]) begin
        decide_write  = fits;
        decide_retire = !fits;
      end else if (!head_valid[cur] && !end_due[cur] && (program_ended[cur] || !run[cur])) begin
        decide_drop = 1'b1;
      end else begin
        decide_drop = late;
        decide_wait = !late;
      end
    end
  end

  // an abort after a job's last beat belongs to the context's next job, which has not placed a block yet
  ysr_dma_intake #(
      .Class   (TcFiltered),
      .Contexts(Contexts),
      .HasAbort(1'b1)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_valid    (filt_valid),
      .stream_ready    (filt_ready),
      .stream_ctx      (filt_beat.ctx),
      .beat_data       (filt_beat.data),
      .beat_last       (filt_beat.block_last),
      .beat_second     (1'b0),
      .beat_skip       (1'b0),
      .abort_valid     (abort_valid),
      .abort_ctx       (abort_ctx),
      .drain_abortable (!current_end),
      .dead            (dead),
      .write_full      (write_full),
      .decide_write    (decide_write),
      .decide_discard  (decide_drop),
      .decide_wait     (decide_wait),
      .decide_take     (decide_dead),
      .open_page       (burst_page),
      .open_second_page('0),
      .intake          (intake),
      .current         (current),
      .cur             (cur),
      .current_dead    (current_dead),
      .late            (late),
      .cut             (cut),
      .cut_live        (cut_live),
      .abandoned       (abandoned),
      .abort_hit       (abort_hit),
      /* verilator lint_off PINCONNECTEMPTY */
      .abort_drain     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .beat_take       (beat_take),
      .drained         (burst_drained),
      .close_valid     (close_valid),
      .close_ctx       (close_ctx),
      .close_bursts    (close_bursts),
      .wr_valid        (wr_valid),
      .wr_ready        (wr_ready),
      .wr_req          (wr_req),
      .data_valid      (data_valid),
      .data            (data),
      .data_pop        (data_pop),
      .skip_valid      (skip_valid),
      .skip_ctx        (skip_ctx),
      .holding         (burst_holding)
  );

  assign end_seen = beat_take && filt_beat.last &&
      ((intake == IntakeDecide) || (intake == IntakeDiscard));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_slot <= '0;
      current_fill <= '0;
      current_end  <= 1'b0;
    end else begin
      if (decide_write) begin
        current_slot <= record_slot;
        current_fill <= fill[cur];
      end
      if ((intake == IntakeIdle) && filt_valid) begin
        current_end <= 1'b0;
      end else if ((intake == IntakeWrite) && beat_take && filt_beat.block_last) begin
        current_end <= filt_beat.last;
      end
    end
  end

  // the buffer of a finished job is retired here, one context per cycle, when the intake does not push
  logic decide_push;
  logic push_block;
  logic intake_push;
  logic end_push;
  logic [CtxIndexW-1:0] end_index;
  logic [Contexts-1:0] end_ready;
  logic drain_end;

  // the record and its context are chosen before the abort port is seen, which then only withholds the push
  assign decide_push = (intake == IntakeDecide) && !current_dead && !dropping[cur] && head_valid[cur] && room &&
      !end_due[cur];
  assign push_block = decide_push && fits;
  assign intake_push = decide_push && !abort_hit;
  assign drain_end = (intake == IntakeDrain) && current_end && !current_dead && (burst_drained || cut);

  always_comb begin
    end_push  = 1'b0;
    end_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      end_ready[c] = end_due[c] && !dead[c] && (32'(record_count[c]) < RecordDepth);
      if (end_ready[c]) begin
        end_push  = !decide_push;
        end_index = CtxIndexW'(c);
      end
    end
  end

  // records
  logic push_valid;
  logic [CtxIndexW-1:0] push_ctx;
  filt_record_t record_in;
  filt_record_t done;
  logic done_cut;
  logic [Contexts-1:0] complete_open;
  filt_record_t intake_record;
  filt_record_t end_record;

  assign push_valid = intake_push || end_push;
  assign push_ctx   = decide_push ? cur : end_index;

  // both records are formed in full and the push only chooses one
  always_comb begin
    intake_record = '{
        is_status: !fits,
        desc: head[cur].desc,
        irq: head[cur].irq,
        residue: head[cur].count - fill[cur],
        complete: fill[cur] != '0,
        drop_before: drop_pending[cur]
    };
    end_record = '{
        is_status: 1'b1,
        desc: head[end_index].desc,
        irq: head[end_index].irq,
        residue: head[end_index].count - fill[end_index],
        complete: fill[end_index] != '0,
        drop_before: drop_pending[end_index]
    };
    record_in = decide_push ? intake_record : end_record;
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      complete_open[c] = (!status_valid || status_ready) && status_room[c];
    end
  end

  ysr_dma_records #(
      .Contexts(Contexts),
      .Depth   (RecordDepth),
      .record_t(filt_record_t),
      .FlagW   (1)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .dead          (dead),
      .kill          (kill),
      .push_valid    (push_valid),
      .push_ctx      (push_ctx),
      .push_record   (record_in),
      .push_closed   (!push_block),
      .push_slot     (record_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .room          (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count         (record_count),
      .close_valid   (close_valid),
      .close_ctx     (close_ctx[CtxIndexW-1:0]),
      .close_slot    (current_slot),
      .close_bursts  (close_bursts),
      .flag_valid    (cut || ((intake == IntakeWrite) && abort_hit)),
      .flag_ctx      (cur),
      .flag_slot     (current_slot),
      .flag_set      (1'b1),
      .b_valid       (b_valid),
      .b_ctx         (b_ctx),
      .skip_valid    (skip_valid),
      .skip_ctx      (skip_ctx),
      .complete_open (complete_open),
      .complete_valid(complete_valid),
      .complete_index(complete_index),
      .done          (done),
      .done_flags    (done_cut)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
      status_held <= '0;
      status <= '0;
    end else begin
      if (status_ready) begin
        status_valid <= 1'b0;
        status_held <= '0;
      end
      if (complete_valid && done.is_status) begin
        status_valid <= 1'b1;
        status_held <= Contexts'(1) << complete_index;
        status <= '{
            ctx: ctx_t'(complete_index),
            desc: done.desc,
            word: status_word(done.residue, done.complete, done.drop_before, 1'b0),
            irq: done.irq,
            image: 1'b0,
            filtered: 1'b1,
            skipped: 1'b0,
            record_skipped: 1'b0
        };
      end
    end
  end

  // per-context job state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        block_pages[c] <= '0;
        fill[c] <= '0;
      end
      dropping <= '0;
      used <= '0;
      end_due <= '0;
      drop_pending <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (start_valid && (start_ctx == ctx_t'(c))) begin
          block_pages[c] <= start_frames;
          dropping[c] <= 1'b0;
        end

        if (cur == CtxIndexW'(c)) begin
          if (decide_write) begin
            fill[c] <= fill_sum[CountW-1:0];
            used[c] <= 1'b1;
          end
          if (decide_drop || cut_live) begin
            drop_pending[c] <= 1'b1;
          end
          // the cut of a job's last block may come after the next job has started, which must not drop
          if (decide_drop || (cut_live && !current_end)) begin
            dropping[c] <= 1'b1;
          end
          if (cut_live) begin
            fill[c] <= current_fill;
          end
          if ((end_seen || drain_end) && used[c]) begin
            end_due[c] <= 1'b1;
          end
        end

        if (push_valid && !decide_write && (push_ctx == CtxIndexW'(c))) begin
          fill[c] <= '0;
          used[c] <= 1'b0;
          end_due[c] <= 1'b0;
          drop_pending[c] <= 1'b0;
        end

        // an abandoned job leaves its buffer current, and the next job writes it from its start. The buffer of
        // a finished job whose end is not yet marked belongs to that job and keeps its fill.
        if (abort_valid && (abort_ctx == ctx_t'(c))) begin
          dropping[c] <= 1'b0;
          if (!end_due[c] && !(end_draining && (cur == CtxIndexW'(c)))) begin
            fill[c] <= '0;
            used[c] <= 1'b0;
          end
        end

        if (kill[c] || run_set[c]) begin
          fill[c] <= '0;
          used[c] <= 1'b0;
          end_due[c] <= 1'b0;
          dropping[c] <= 1'b0;
        end
        if (run_set[c]) begin
          drop_pending[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_pop = '0;
    blocks_dropped = '0;
    blocks_written = '0;
    if (push_valid && !decide_write) begin
      head_pop[push_ctx] = 1'b1;
    end
    blocks_dropped[cur] = decide_drop || cut_live;
    blocks_written[complete_index] = complete_valid && !done.is_status && !done_cut;
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (record_count[c] != '0) || status_held[c] || burst_holding[c] || end_due[c] ||
          ((intake != IntakeIdle) && (cur == CtxIndexW'(c)));
    end
  end

`ifndef SYNTHESIS
  status_held_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_held == (status_valid ? Contexts'(1) << status.ctx[CtxIndexW-1:0] : '0))
  else $error("ysr_dma_filtered: held status word not counted for its context");

  one_context_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_valid && (intake != IntakeIdle) && (intake != IntakeDrain) && !abort_hit |->
      filt_beat.ctx == current)
  else $error("ysr_dma_filtered: context changed inside a block");

  stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_valid && !filt_ready |=> abort_valid || (filt_valid && $stable(
      filt_beat.ctx
  )))
  else $error("ysr_dma_filtered: beat withdrawn");

  block_inside_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_write |-> fill_sum <= {1'b0, head[cur].count})
  else $error("ysr_dma_filtered: block beyond its buffer");

  intake_push_decided :
  assert property (@(posedge clk) disable iff (!rst_n) intake_push == (decide_write || decide_retire))
  else $error("ysr_dma_filtered: record push differs from the block decision");

  one_push_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(intake_push && end_push))
  else $error("ysr_dma_filtered: two records pushed in one cycle");

  retire_current_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !decide_write |-> head_valid[push_ctx])
  else $error("ysr_dma_filtered: buffer retired without a current buffer");

  finished_block_not_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) end_draining |-> !abandoned)
  else $error("ysr_dma_filtered: last block of a finished job marked as abandoned");

  for (genvar c = 0; c < Contexts; c++) begin : g_jobs
    end_with_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) end_due[c] && !dead[c] |-> used[c])
    else $error("ysr_dma_filtered: end of job without a buffer on context %0d", c);

    end_marked_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_end && (cur == CtxIndexW'(c)) && used[c] |=> end_due[c])
    else
      $error("ysr_dma_filtered: job end lost after the drain of its last block on context %0d", c);
  end
`endif

endmodule
