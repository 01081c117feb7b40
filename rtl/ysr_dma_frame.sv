module ysr_dma_frame
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned RingIndexW = clog2_min1(Cfg.ring_frames),
    localparam int unsigned TableAddrW = CtxIndexW + RingIndexW
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           frame_valid,
    output logic                           frame_ready,
    input  frame_beat_t                    frame_beat,
    input  logic          [  Contexts-1:0] run,
    input  logic          [  Contexts-1:0] dead,
    input  logic          [  Contexts-1:0] kill,
    input  logic          [  Contexts-1:0] run_set,
    input  logic          [RingCountW-1:0] ring_frames     [Contexts],
    input  logic          [    TilesW-1:0] frame_tiles     [Contexts],
    input  logic          [  Contexts-1:0] head_valid,
    input  buffer_t                        head            [Contexts],
    input  logic          [  Contexts-1:0] program_ended,
    input  logic          [  Contexts-1:0] write_full,
    input  logic          [  Contexts-1:0] status_room,
    output logic          [  Contexts-1:0] head_pop,
    output logic                           wr_valid,
    input  logic                           wr_ready,
    output dma_req_t                       wr_req,
    output logic                           data_valid,
    output axi_w_t                         data,
    input  logic                           data_pop,
    input  logic                           b_valid,
    input  ctx_t                           b_ctx,
    input  logic                           table_read,
    input  logic          [TableAddrW-1:0] table_read_addr,
    output frame_entry_t                   table_read_entry,
    output logic                           event_valid,
    output frame_event_t                   frame_event,
    output logic                           release_valid,
    output ring_release_t                  ring_release,
    output logic                           status_valid,
    input  logic                           status_ready,
    output status_req_t                    status,
    output logic          [  Contexts-1:0] program_error,
    output logic          [  Contexts-1:0] frames_written,
    output logic          [  Contexts-1:0] frames_dropped,
    output logic          [  Contexts-1:0] busy
);

  localparam int unsigned RecordDepth = 4;
  localparam int unsigned RecordPtrW = clog2_min1(RecordDepth);

  typedef struct packed {
    logic [RingW-1:0] ring_index;
    logic [PageW-1:0] page;
    logic gap;
    logic status_due;
    logic [DescAddrW-1:0] desc;
    logic irq;
    logic drop_before;
  } frame_record_t;

  intake_e intake;
  ctx_t current;
  logic current_flagged;
  logic [RecordPtrW-1:0] current_slot;
  logic [RingW-1:0] current_ring;
  logic [CountW-1:0] current_fill;
  logic current_last;
  logic [CtxIndexW-1:0] cur;
  logic current_dead;
  logic late;
  logic cut;

  logic [Contexts-1:0] record_room;
  logic [RecordPtrW:0] record_count[Contexts];
  logic [RecordPtrW-1:0] record_slot;
  logic [CtxIndexW-1:0] complete_index;
  logic complete_valid;
  logic [Contexts-1:0] status_held;
  logic [RingW-1:0] ring_next[Contexts];
  logic [CountW-1:0] fill[Contexts];
  logic [Contexts-1:0] gap_pending;
  logic [Contexts-1:0] drop_pending;
  logic [RingCountW-1:0] release_pending[Contexts];

  // intake and burst assembly
  logic [PageW-1:0] burst_page;
  logic close_valid;
  ctx_t close_ctx;
  logic [BurstCountW-1:0] close_bursts;
  logic burst_drained;
  logic skip_valid;
  ctx_t skip_ctx;
  logic [Contexts-1:0] burst_holding;

  // frame start decision
  logic [CountW:0] fill_sum;
  logic fits;
  logic room;
  logic decide_write;
  logic decide_error;
  logic decide_drop;
  logic decide_dead;
  logic decide_flagged;
  logic decide_wait;
  logic last_of_buffer;

  assign fill_sum = {1'b0, fill[cur]} + (CountW + 1)'(frame_tiles[cur]);
  assign fits = (frame_tiles[cur] != '0) && (fill_sum <= {1'b0, head[cur].count});
  assign last_of_buffer = (fill_sum == {1'b0, head[cur].count});
  assign room = record_room[cur] && burst_drained;

  always_comb begin
    decide_write = 1'b0;
    decide_error = 1'b0;
    decide_drop = 1'b0;
    decide_dead = 1'b0;
    decide_flagged = 1'b0;
    decide_wait = 1'b0;
    if (intake == IntakeDecide) begin
      if (current_flagged) begin
        decide_flagged = 1'b1;
      end else if (current_dead) begin
        decide_dead = 1'b1;
      end else if (head_valid[cur] && room) begin
        decide_write = fits;
        decide_error = !fits;
      end else if (!head_valid[cur] && (program_ended[cur] || !run[cur])) begin
        decide_drop = 1'b1;
      end else if (!head_valid[cur] || !record_room[cur]) begin
        decide_drop = late;
        decide_wait = !late;
      end
    end
  end

  assign burst_page = head[cur].page + PageW'(fill[cur]);

  ysr_dma_intake #(
      .Class   (TcFrame),
      .Contexts(Contexts),
      .HasAbort(1'b0)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_valid    (frame_valid),
      .stream_ready    (frame_ready),
      .stream_ctx      (frame_beat.ctx),
      .beat_data       (frame_beat.data),
      .beat_last       (frame_beat.last),
      .beat_second     (1'b0),
      .beat_skip       (1'b0),
      .abort_valid     (1'b0),
      .abort_ctx       ('0),
      .drain_abortable (1'b0),
      .dead            (dead),
      .write_full      (write_full),
      .decide_write    (decide_write),
      .decide_discard  (decide_drop || decide_error),
      .decide_wait     (decide_wait),
      .decide_take     (current_flagged || current_dead),
      .open_page       (burst_page),
      .open_second_page('0),
      .intake          (intake),
      .current         (current),
      .cur             (cur),
      .current_dead    (current_dead),
      .late            (late),
      .cut             (cut),
      /* verilator lint_off PINCONNECTEMPTY */
      .cut_live        (),
      .abandoned       (),
      .abort_hit       (),
      .abort_drain     (),
      .beat_take       (),
      /* verilator lint_on PINCONNECTEMPTY */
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

  // frame state beside the intake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_flagged <= 1'b0;
      current_slot <= '0;
      current_ring <= '0;
      current_fill <= '0;
      current_last <= 1'b0;
    end else begin
      if ((intake == IntakeIdle) && frame_valid) begin
        current_flagged <= frame_beat.drop;
      end
      if (decide_write) begin
        current_slot <= record_slot;
        current_ring <= ring_next[cur];
        current_fill <= fill[cur];
        current_last <= last_of_buffer;
      end
    end
  end

  // frame records
  logic outputs_free;
  logic [Contexts-1:0] complete_open;
  frame_record_t done;
  frame_record_t record_in;
  logic done_cut;

  assign outputs_free = !status_valid || status_ready;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      complete_open[c] = outputs_free && status_room[c];
    end
  end

  assign record_in = '{
          ring_index: ring_next[cur],
          page: burst_page,
          gap: gap_pending[cur],
          status_due: last_of_buffer,
          desc: head[cur].desc,
          irq: head[cur].irq,
          drop_before: drop_pending[cur]
      };

  ysr_dma_records #(
      .Contexts(Contexts),
      .Depth   (RecordDepth),
      .record_t(frame_record_t),
      .FlagW   (1)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .dead          (dead),
      .kill          (kill),
      .push_valid    (decide_write),
      .push_ctx      (cur),
      .push_record   (record_in),
      .push_closed   (1'b0),
      .push_slot     (record_slot),
      .room          (record_room),
      .count         (record_count),
      .close_valid   (close_valid),
      .close_ctx     (close_ctx[CtxIndexW-1:0]),
      .close_slot    (current_slot),
      .close_bursts  (close_bursts),
      .flag_valid    (cut),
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

  ysr_ram_1r1w #(
      .Depth(Contexts << RingIndexW),
      .Width($bits(frame_entry_t))
  ) u_table (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_read_entry),
      .we   (complete_valid && !done_cut),
      .waddr({complete_index, done.ring_index[RingIndexW-1:0]}),
      .wdata({done.gap, done.page})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      frame_event <= '0;
      status_valid <= 1'b0;
      status_held <= '0;
      status <= '0;
    end else begin
      event_valid <= 1'b0;
      if (status_ready) begin
        status_valid <= 1'b0;
        status_held <= '0;
      end
      if (complete_valid && !done_cut) begin
        event_valid <= 1'b1;
        frame_event <= '{ctx: ctx_t'(complete_index), ring_index: done.ring_index};
      end
      if (complete_valid && done.status_due && !done_cut) begin
        status_valid <= 1'b1;
        status_held <= Contexts'(1) << complete_index;
        status <= '{
            ctx: ctx_t'(complete_index),
            desc: done.desc,
            word: status_word('0, 1'b1, done.drop_before, 1'b0),
            irq: done.irq,
            image: 1'b0,
            filtered: 1'b0,
            skipped: 1'b0,
            record_skipped: 1'b0
        };
      end
    end
  end

  // per-context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        ring_next[c] <= '0;
        fill[c] <= '0;
      end
      gap_pending  <= '0;
      drop_pending <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (run_set[c]) begin
          ring_next[c] <= '0;
          fill[c] <= '0;
          gap_pending[c] <= 1'b0;
          drop_pending[c] <= 1'b0;
        end else if (cur == CtxIndexW'(c)) begin
          if (decide_write) begin
            ring_next[c] <= (RingCountW'(ring_next[c]) + 1'b1 >= ring_frames[c]) ? '0 :
                ring_next[c] + 1'b1;
            fill[c] <= last_of_buffer ? '0 : fill_sum[CountW-1:0];
            gap_pending[c] <= 1'b0;
            if (last_of_buffer) begin
              drop_pending[c] <= 1'b0;
            end
          end
          if (decide_drop || decide_flagged) begin
            gap_pending[c]  <= 1'b1;
            drop_pending[c] <= 1'b1;
          end
          if (cut) begin
            ring_next[c] <= current_ring;
            fill[c] <= current_fill;
            gap_pending[c] <= 1'b1;
            drop_pending[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    head_pop = '0;
    program_error = '0;
    frames_dropped = '0;
    frames_written = '0;
    head_pop[cur] = (intake == IntakeDrain) && burst_drained && !current_dead && current_last;
    program_error[cur] = decide_error;
    frames_dropped[cur] = decide_drop || cut;
    frames_written[complete_index] = complete_valid && !done_cut;
  end

  // ring frames handed back, one context per cycle
  logic [RingCountW-1:0] release_add[Contexts];
  logic [CtxIndexW-1:0] release_index;
  logic release_any;
  logic [Contexts-1:0] cut_done;
  logic [Contexts-1:0] decide_release;

  // a completed cut frame and a frame refused at its decision are counted a cycle later, because neither the
  // completion arbiter nor the decision leaves time for the sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_done <= '0;
      decide_release <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        cut_done[c] <= complete_valid && done_cut && (complete_index == CtxIndexW'(c));
        decide_release[c] <= (cur == CtxIndexW'(c)) && (decide_drop || decide_dead || decide_error);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      release_add[c] = '0;
      if (kill[c]) begin
        release_add[c] = RingCountW'(record_count[c]);
      end
      if (decide_release[c]) begin
        release_add[c] = release_add[c] + 1'b1;
      end
      if (cut_done[c]) begin
        release_add[c] = release_add[c] + 1'b1;
      end
    end
    release_any   = 1'b0;
    release_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (release_pending[c] != '0) begin
        release_any   = 1'b1;
        release_index = CtxIndexW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        release_pending[c] <= '0;
      end
      release_valid <= 1'b0;
      ring_release  <= '0;
    end else begin
      release_valid <= release_any;
      if (release_any) begin
        ring_release <= '{ctx: ctx_t'(release_index), count: release_pending[release_index]};
      end
      for (int c = 0; c < Contexts; c++) begin
        if (release_any && (release_index == CtxIndexW'(c))) begin
          release_pending[c] <= release_add[c];
        end else begin
          release_pending[c] <= release_pending[c] + release_add[c];
        end
      end
    end
  end

  // frame events and releases on the output registers
  logic [Contexts-1:0] presented;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        presented[c] <= (complete_valid && !done_cut && (complete_index == CtxIndexW'(c))) ||
            (release_any && (release_index == CtxIndexW'(c)));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (record_count[c] != '0) || status_held[c] || presented[c] || (release_pending[c] != '0) ||
          cut_done[c] || decide_release[c] || burst_holding[c] ||
          ((intake != IntakeIdle) && (cur == CtxIndexW'(c)));
    end
  end

`ifndef SYNTHESIS
  one_context_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && (intake != IntakeIdle) && (intake != IntakeDrain) |-> frame_beat.ctx == current)
  else $error("ysr_dma_frame: context changed inside a frame");

  stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_beat
  ))
  else $error("ysr_dma_frame: beat withdrawn");

  status_held_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_held == (status_valid ? Contexts'(1) << status.ctx[CtxIndexW-1:0] : '0))
  else $error("ysr_dma_frame: held status word not counted for its context");

  ring_index_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> RingCountW'(frame_event.ring_index) < ring_frames[frame_event.ctx[CtxIndexW-1:0]])
  else $error("ysr_dma_frame: ring index beyond the ring");

  // a cut frame can close after the next frame has reached the decide stage
  ctx_t opened;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= '0;
    end else if (decide_write) begin
      opened <= current;
    end
  end

  close_matches_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !dead[close_ctx[CtxIndexW-1:0]] |-> close_ctx == opened)
  else $error("ysr_dma_frame: burst closed for another context");
`endif

endmodule
