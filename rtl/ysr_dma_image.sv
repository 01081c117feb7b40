module ysr_dma_image
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           image_valid,
    output logic                           image_ready,
    input  image_beat_t                    image_beat,
    input  logic                           start_valid,
    input  ctx_t                           start_ctx,
    input  logic                           start_velocity,
    input  logic                           start_record,
    input  logic        [RecordBeatsW-1:0] start_record_beats,
    input  logic                           abort_valid,
    input  ctx_t                           abort_ctx,
    input  logic        [    Contexts-1:0] run,
    input  logic        [    Contexts-1:0] dead,
    input  logic        [    Contexts-1:0] kill,
    input  logic        [    Contexts-1:0] run_set,
    input  logic        [      TilesW-1:0] frame_tiles       [Contexts],
    input  logic        [    Contexts-1:0] gap_seen,
    input  logic        [    Contexts-1:0] head_valid,
    input  buffer_t                        head              [Contexts],
    input  logic        [    Contexts-1:0] program_ended,
    input  logic        [    Contexts-1:0] write_full,
    input  logic        [    Contexts-1:0] status_room,
    output logic        [    Contexts-1:0] head_pop,
    output logic                           wr_valid,
    input  logic                           wr_ready,
    output dma_req_t                       wr_req,
    output logic                           data_valid,
    output axi_w_t                         data,
    input  logic                           data_pop,
    input  logic                           b_valid,
    input  ctx_t                           b_ctx,
    output logic                           status_valid,
    input  logic                           status_ready,
    output status_req_t                    status,
    output logic        [    Contexts-1:0] images_dropped,
    output logic        [    Contexts-1:0] busy
);

  localparam int unsigned RecordDepth = 2;
  localparam int unsigned RecordPtrW = clog2_min1(RecordDepth);
  localparam int unsigned FlagGap = 0;
  localparam int unsigned FlagAborted = 1;

  typedef struct packed {
    logic [DescAddrW-1:0] desc;
    logic irq;
    logic [CountW-1:0] residue;
    logic drop_before;
    logic undersized;
    logic skipped;
    logic record_skipped;
  } image_record_t;

  intake_e intake;
  ctx_t current;
  logic [RecordPtrW-1:0] current_slot;
  logic [CtxIndexW-1:0] cur;
  logic [Contexts-1:0] velocity_on;
  logic current_velocity;
  logic current_skip;
  logic current_record_skip;
  logic skip_beat;
  logic current_dead;
  logic late;
  logic cut;
  logic cut_live;
  logic abandoned;

  logic [Contexts-1:0] record_room;
  logic [RecordPtrW:0] record_count[Contexts];
  logic [RecordPtrW-1:0] record_slot;
  logic [CtxIndexW-1:0] complete_index;
  logic complete_valid;
  logic [Contexts-1:0] status_held;
  logic [Contexts-1:0] drop_pending;
  logic [Contexts-1:0] record_on;
  logic [RecordBeatsW-3:0] record_pages[Contexts];
  logic [CountW-1:0] record_end[Contexts];

  // intake and burst assembly
  logic close_valid;
  ctx_t close_ctx;
  logic [BurstCountW-1:0] close_bursts;
  logic burst_drained;
  logic [Contexts-1:0] burst_holding;
  logic skip_valid;
  ctx_t skip_ctx;
  logic beat_take;

  // image start decision
  logic room;
  logic undersized;
  logic abort_hit;
  logic decide_write;
  logic decide_small;
  logic decide_drop;
  logic decide_dead;
  logic decide_wait;
  logic [CountW-1:0] residue;
  logic [TilesW-1:0] velocity_tiles;
  logic [CountW:0] both_tiles;
  logic skip_velocity;
  logic record_fits;
  logic skip_record;

  assign room = record_room[cur] && burst_drained;
  assign undersized = (frame_tiles[cur] == '0) || ({4'd0, frame_tiles[cur]} > head[cur].count);
  assign velocity_tiles = (frame_tiles[cur] + 1'b1) >> 1;
  assign both_tiles = (CountW + 1)'(frame_tiles[cur]) + (CountW + 1)'(velocity_tiles);
  assign skip_velocity = velocity_on[cur] && (both_tiles > {1'b0, head[cur].count});
  assign record_fits = {1'b0, record_end[cur]} <= {1'b0, head[cur].count};
  // a record goes only behind the images in full, so a skipped velocity image takes it along
  assign skip_record = record_on[cur] && (skip_velocity || !record_fits);
  assign residue = (record_on[cur] && !skip_record) ? head[cur].count - record_end[cur] :
      head[cur].count - CountW'(frame_tiles[cur]) -
      ((velocity_on[cur] && !skip_velocity) ? CountW'(velocity_tiles) : '0);

  always_comb begin
    decide_write = 1'b0;
    decide_small = 1'b0;
    decide_drop  = 1'b0;
    decide_dead  = 1'b0;
    decide_wait  = 1'b0;
    if ((intake == IntakeDecide) && !abort_hit) begin
      if (current_dead) begin
        decide_dead = 1'b1;
      end else if (head_valid[cur] && room) begin
        decide_write = !undersized;
        decide_small = undersized;
      end else if (!head_valid[cur] && (program_ended[cur] || !run[cur])) begin
        decide_drop = 1'b1;
      end else if (!head_valid[cur] || !record_room[cur]) begin
        decide_drop = late;
        decide_wait = !late;
      end
    end
  end

  // velocity beats of a power-only buffer, and record beats of a buffer without room, are taken and not written
  assign skip_beat = (current_skip && image_beat.velocity) || (current_record_skip && image_beat.record);

  // an abort after the image's last beat belongs to the next image and leaves the drain alone
  ysr_dma_intake #(
      .Class   (TcImage),
      .Contexts(Contexts),
      .HasAbort(1'b1)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_valid    (image_valid),
      .stream_ready    (image_ready),
      .stream_ctx      (image_beat.ctx),
      .beat_data       (image_beat.data),
      .beat_last       (image_beat.last),
      .beat_second     ((image_beat.velocity || image_beat.record) && current_velocity),
      .beat_skip       (skip_beat),
      .abort_valid     (abort_valid),
      .abort_ctx       (abort_ctx),
      .drain_abortable (1'b0),
      .dead            (dead),
      .write_full      (write_full),
      .decide_write    (decide_write),
      .decide_discard  (decide_small || decide_drop),
      .decide_wait     (decide_wait),
      .decide_take     (decide_dead),
      .open_page       (head[cur].page),
      .open_second_page(head[cur].page + PageW'(frame_tiles[cur])),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_slot <= '0;
      current_velocity <= 1'b0;
      current_skip <= 1'b0;
      current_record_skip <= 1'b0;
    end else if (decide_write) begin
      current_slot <= record_slot;
      current_velocity <= velocity_on[cur];
      current_skip <= skip_velocity;
      current_record_skip <= skip_record;
    end
  end

  // image records
  image_record_t done;
  image_record_t record_in;
  logic [1:0] done_flags;
  logic done_gap;
  logic done_aborted;
  logic [StatusWordW-1:0] done_word;
  logic flag_valid;
  logic [Contexts-1:0] complete_open;
  logic [1:0] flag_set;

  assign record_in = '{
          desc: head[cur].desc,
          irq: head[cur].irq,
          residue: decide_small ? head[cur].count : residue,
          drop_before: drop_pending[cur],
          undersized: decide_small,
          skipped: skip_velocity && !decide_small,
          record_skipped: skip_record && !decide_small
      };

  assign done_gap = done_flags[FlagGap];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      complete_open[c] = (!status_valid || status_ready) && status_room[c];
    end
  end

  assign done_aborted = done_flags[FlagAborted];
  assign done_word = status_word(
      done.residue, !done.undersized, done.drop_before, done_gap
  ) | (StatusWordW'(done.skipped) << StatusVelocitySkipped) |
      (StatusWordW'(done.record_skipped) << StatusRecordSkipped);
  assign flag_valid = ((intake == IntakeWrite) && ((beat_take && image_beat.last) || abort_hit)) || cut;

  always_comb begin
    flag_set = '0;
    flag_set[FlagGap] = beat_take && gap_seen[cur];
    flag_set[FlagAborted] = abort_hit || cut;
  end

  ysr_dma_records #(
      .Contexts(Contexts),
      .Depth   (RecordDepth),
      .record_t(image_record_t),
      .FlagW   (2)
  ) u_records (
      .clk           (clk),
      .rst_n         (rst_n),
      .dead          (dead),
      .kill          (kill),
      .push_valid    (decide_write || decide_small),
      .push_ctx      (cur),
      .push_record   (record_in),
      .push_closed   (decide_small),
      .push_slot     (record_slot),
      .room          (record_room),
      .count         (record_count),
      .close_valid   (close_valid),
      .close_ctx     (close_ctx[CtxIndexW-1:0]),
      .close_slot    (current_slot),
      .close_bursts  (close_bursts),
      .flag_valid    (flag_valid),
      .flag_ctx      (cur),
      .flag_slot     (current_slot),
      .flag_set      (flag_set),
      .b_valid       (b_valid),
      .b_ctx         (b_ctx),
      .skip_valid    (skip_valid),
      .skip_ctx      (skip_ctx),
      .complete_open (complete_open),
      .complete_valid(complete_valid),
      .complete_index(complete_index),
      .done          (done),
      .done_flags    (done_flags)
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
      if (complete_valid && !done_aborted) begin
        status_valid <= 1'b1;
        status_held <= Contexts'(1) << complete_index;
        status <= '{
            ctx: ctx_t'(complete_index),
            desc: done.desc,
            word: done_word,
            irq: done.irq && !done.undersized,
            image: !done.undersized,
            filtered: 1'b0,
            skipped: done.skipped,
            record_skipped: done.record_skipped
        };
      end
    end
  end

  // velocity and record settings of the context's next image
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      velocity_on <= '0;
      record_on   <= '0;
      for (int c = 0; c < Contexts; c++) begin
        record_pages[c] <= '0;
      end
    end else if (start_valid) begin
      velocity_on[start_ctx[CtxIndexW-1:0]] <= start_velocity;
      record_on[start_ctx[CtxIndexW-1:0]] <= start_record;
      record_pages[start_ctx[CtxIndexW-1:0]] <= start_record_beats[RecordBeatsW-1:2];
    end
  end

  // The end of a context's record is summed from registers a cycle after the start, long before the
  // image's first beat, so that the decision compares it alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        record_end[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        record_end[c] <= CountW'(frame_tiles[c]) +
            (velocity_on[c] ? CountW'((TilesW'(frame_tiles[c] + 1'b1)) >> 1) : '0) + CountW'(record_pages[c]);
      end
    end
  end

  // drop-before per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (run_set[c]) begin
          drop_pending[c] <= 1'b0;
        end else if (cur == CtxIndexW'(c)) begin
          if (decide_write) begin
            drop_pending[c] <= 1'b0;
          end
          if (decide_small || decide_drop || cut_live) begin
            drop_pending[c] <= 1'b1;
          end
        end
      end
    end
  end

  // the buffer of an aborted image is kept for the next image
  always_comb begin
    head_pop = '0;
    images_dropped = '0;
    head_pop[cur] = decide_small ||
        ((intake == IntakeDrain) && burst_drained && !current_dead && !abandoned);
    images_dropped[cur] = decide_small || decide_drop || cut_live;
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (record_count[c] != '0) || status_held[c] || burst_holding[c] ||
          ((intake != IntakeIdle) && (cur == CtxIndexW'(c)));
    end
  end

`ifndef SYNTHESIS
  status_held_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_held == (status_valid ? Contexts'(1) << status.ctx[CtxIndexW-1:0] : '0))
  else $error("ysr_dma_image: held status word not counted for its context");

  one_context_per_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid && (intake != IntakeIdle) && (intake != IntakeDrain) && !abort_hit |->
      image_beat.ctx == current)
  else $error("ysr_dma_image: context changed inside an image");

  record_beat_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid && image_beat.record |-> record_on[image_beat.ctx[CtxIndexW-1:0]])
  else $error("ysr_dma_image: record beat of an image without a record");

  record_inside_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_write && record_on[cur] && !skip_record |-> record_end[cur] <= head[cur].count)
  else $error("ysr_dma_image: record placed beyond its buffer");

  record_follows_velocity :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_write && record_on[cur] && skip_velocity |-> skip_record)
  else $error("ysr_dma_image: record written without its velocity image");

  record_beats_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && start_record |-> start_record_beats[1:0] == 2'b00 && start_record_beats != '0)
  else $error("ysr_dma_image: record of a part page");
`endif

endmodule
