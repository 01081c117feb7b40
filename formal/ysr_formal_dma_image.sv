module ysr_formal_dma_image
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    localparam int unsigned Contexts = YsrFormalCfg.num_contexts
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       image_valid,
    input image_beat_t                image_beat,
    input logic                       start_valid,
    input ctx_t                       start_ctx,
    input logic                       start_velocity,
    input logic                       start_record,
    input logic        [RecordBeatsW-1:0] start_record_beats,
    input logic                       abort_valid,
    input ctx_t                       abort_ctx,
    input logic        [Contexts-1:0] run,
    input logic        [Contexts-1:0] kill_now,
    input logic        [Contexts-1:0] clear_dead,
    input logic        [  TilesW-1:0] frame_tiles   [Contexts],
    input logic        [Contexts-1:0] gap_seen,
    input logic        [Contexts-1:0] head_valid,
    input buffer_t                    head          [Contexts],
    input logic        [Contexts-1:0] program_ended,
    input logic        [Contexts-1:0] write_full,
    input logic        [Contexts-1:0] status_room,
    input logic                       wr_ready,
    input logic                       data_pop,
    input logic                       b_valid,
    input ctx_t                       b_ctx,
    input logic                       status_ready
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned CtxIndexW = clog2_min1(Contexts);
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
  logic image_ready;
  logic [Contexts-1:0] head_pop;
  logic wr_valid;
  dma_req_t wr_req;
  logic data_valid;
  axi_w_t data;
  logic status_valid;
  status_req_t status;
  logic [Contexts-1:0] images_dropped;
  logic [Contexts-1:0] busy;

  assign run_set = run & ~run_last;
  assign kill = kill_now & ~dead;

  ysr_dma_image #(
      .Cfg(Cfg)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .image_valid   (image_valid),
      .image_ready   (image_ready),
      .image_beat    (image_beat),
      .start_valid   (start_valid),
      .start_ctx     (start_ctx),
      .start_velocity(start_velocity),
      .start_record  (start_record),
      .start_record_beats(start_record_beats),
      .abort_valid   (abort_valid),
      .abort_ctx     (abort_ctx),
      .run           (run),
      .dead          (dead),
      .kill          (kill),
      .run_set       (run_set),
      .frame_tiles   (frame_tiles),
      .gap_seen      (gap_seen),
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
      .images_dropped(images_dropped),
      .busy          (busy)
  );

  ysr_dma_hold_check #(
      .Contexts (Contexts),
      .HoldSlack(6)
  ) hold_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .stream_valid(image_valid),
      .stream_ready(image_ready),
      .stream_ctx  (image_beat.ctx),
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

  // images as the SVD engine sends them
  logic in_image;
  ctx_t image_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_image  <= 1'b0;
      image_ctx <= '0;
    end else if (abort_valid && in_image && abort_ctx == image_ctx) begin
      in_image <= 1'b0;
    end else if (image_valid && image_ready) begin
      in_image  <= !image_beat.last;
      image_ctx <= image_beat.ctx;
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

  logic image_waiting;
  ctx_t last_ctx;
  logic last_last;
  logic last_velocity;
  logic last_record;
  logic [Contexts-1:0] head_kept;
  buffer_t head_last[Contexts];
  logic [TilesW-1:0] tiles_last[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_waiting <= 1'b0;
      head_kept <= '0;
    end else begin
      image_waiting <= image_valid && !image_ready;
      head_kept <= head_valid & ~head_pop & ~kill & ~run_set;
    end
  end

  always_ff @(posedge clk) begin
    last_ctx <= image_beat.ctx;
    last_last <= image_beat.last;
    last_velocity <= image_beat.velocity;
    last_record <= image_beat.record;
    head_last <= head;
    tiles_last <= frame_tiles;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && started) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        // run is set only on an inactive, live context, whose grid stays for the run
        assume (!run_set[c] || (!busy[c] && !dead[c]));
        assume (frame_tiles[c] == tiles_last[c]);
        // the current buffer stays until the unit retires it, and holds at least one page
        assume (!head_kept[c] || (head_valid[c] && head[c] == head_last[c]));
        assume (!head_valid[c] || head[c].count != '0);
        // the bus unit takes the requests of a dead context at once
        assume (!(write_full[c] && dead[c]));
      end
      // an image keeps its context, and a refused beat is held until it is taken or its image is aborted
      assume (!image_valid || 32'(image_beat.ctx) < Contexts);
      assume (!image_valid || !in_image || image_beat.ctx == image_ctx);
      assume (!image_waiting || (abort_valid && abort_ctx == last_ctx) ||
              (image_valid && image_beat.ctx == last_ctx && image_beat.last == last_last &&
               image_beat.velocity == last_velocity && image_beat.record == last_record));
      assume (!image_valid || !(abort_valid && abort_ctx == image_beat.ctx));
      // record beats come only for an image that announced a record of whole pages
      assume (!image_valid || !image_beat.record ||
              (dut.record_on[image_beat.ctx[CtxIndexW-1:0]] && !image_beat.velocity));
      assume (!start_valid || !start_record ||
              (start_record_beats[1:0] == 2'b00 && start_record_beats != '0));
      assume (!start_valid || 32'(start_ctx) < Contexts);
      assume (!abort_valid || 32'(abort_ctx) < Contexts);
      // the bus answers only open writes, and pops a W beat or takes a request only when offered
      assume (!b_valid || (32'(b_ctx) < Contexts && writes_open[b_ctx[CtxIndexW-1:0]] != '0));
      assume (!data_pop || data_valid);
      assume (!wr_ready || wr_valid);
      // a bus that takes every request of a context below its write limit at once, and every W beat
      assume (wr_ready == (wr_valid && (wr_req.discard || !write_full[wr_req.ctx[CtxIndexW-1:0]])));
      assume (data_pop == data_valid);
    end
  end

  // induction helpers
  logic [31:0] hold_plus;

  assign hold_plus = 32'(dut.u_intake.hold);

  always_comb begin
    if (rst_n) begin
      intake_state :
      assert (32'(dut.current) < Contexts && dut.intake <= StateDiscard &&
              (dut.intake == StateIdle || dut.u_intake.current_hot == Contexts'(1) << dut.current) &&
              (dut.intake != StateDecide || (image_waiting && last_ctx == dut.current)) &&
              (!in_image || image_ctx == dut.current) &&
              ((dut.intake != StateWrite && dut.intake != StateDiscard) || in_image ||
               (image_waiting && last_ctx == dut.current)) &&
              (dut.intake == StateWrite || dut.intake == StateDiscard || !in_image));
      burst_unit_state :
      assert ((dut.intake != StateDrain ||
               ((!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending) && !dut.u_intake.u_burst.discarding)) &&
              (!dut.u_intake.u_burst.abort_pending || dut.u_intake.u_burst.active) &&
              (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending || dut.intake == StateWrite) &&
              (dut.intake != StateWrite || (dut.u_intake.u_burst.active && !dut.u_intake.u_burst.abort_pending)) &&
              ((dut.intake != StateWrite && dut.intake != StateDrain) ||
               dut.u_intake.u_burst.active_ctx == dut.current) &&
              (!dut.u_intake.u_burst.discarding || (dut.u_intake.u_burst.discard_ctx == dut.u_intake.u_burst.active_ctx &&
                                           (!dut.u_intake.u_burst.active || dut.u_intake.u_burst.abort_pending))) &&
              32'(dut.u_intake.u_burst.active_ctx) < Contexts &&
              (dut.intake == StateWrite || dut.intake == StateDrain ||
               dut.u_intake.u_burst.u_requests.count == '0 || dut.u_intake.u_burst.discarding ||
               dead[dut.u_intake.u_burst.active_ctx[CtxIndexW-1:0]]) &&
              dut.u_intake.u_burst.u_requests.count ==
              dut.u_intake.u_burst.queued[dut.u_intake.u_burst.active_ctx[CtxIndexW-1:0]] &&
              dut.u_intake.u_burst.queued[!dut.u_intake.u_burst.active_ctx[CtxIndexW-1:0]] == '0 &&
              dut.u_intake.u_burst.u_requests.count != 2'd3 &&
              dut.u_intake.u_burst.u_requests.write_ptr ==
              (dut.u_intake.u_burst.u_requests.read_ptr ^ dut.u_intake.u_burst.u_requests.count[0]) &&
              (dut.u_intake.u_burst.u_requests.count == '0 ||
               dut.u_intake.u_burst.u_requests.storage[dut.u_intake.u_burst.u_requests.read_ptr].ctx ==
               dut.u_intake.u_burst.active_ctx) &&
              (dut.u_intake.u_burst.u_requests.count != 2'd2 ||
               dut.u_intake.u_burst.u_requests.storage[!dut.u_intake.u_burst.u_requests.read_ptr].ctx ==
               dut.u_intake.u_burst.active_ctx));
      charge_follows_hold :
      assert (32'(dut.u_intake.hold) <= StreamHoldMax &&
              (dut.intake != StateDecide || dut.burst_drained ||
               (32'(dut.u_intake.hold) <= 8 && 32'(hold_check.charge) <= 8)) &&
              (dut.intake != StateDecide ||
               32'(hold_check.charge) <= hold_plus + 1 + 32'(dut.burst_drained)) &&
              (dut.intake != StateWrite || 32'(hold_check.charge) <= hold_plus + 3) &&
              (dut.intake != StateDrain || 32'(hold_check.charge) <=
               hold_plus + 3 + 32'(!dut.u_intake.u_burst.abort_pending) + 32'(dut.abandoned)) &&
              (dut.intake != StateDiscard || 32'(hold_check.charge) <= hold_plus + 4) &&
              (dut.intake != StateIdle || 32'(hold_check.charge) <= hold_plus + 5 + 32'(dut.abandoned)));
    end
  end

`ifdef IMAGE_COVER
  always_comb begin
    if (rst_n) begin
      image_held_in_write : cover (dut.intake == StateWrite && 32'(hold_check.charge) >= 4);
      image_drained : cover (dut.intake == StateDrain && dut.burst_drained);
      record_beat_written :
      cover (image_valid && image_ready && image_beat.record && dut.intake == StateWrite && !dut.skip_beat);
      record_beat_skipped :
      cover (image_valid && image_ready && image_beat.record && dut.intake == StateWrite && dut.skip_beat);
    end
  end
`endif

endmodule
