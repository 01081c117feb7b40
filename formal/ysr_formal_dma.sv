module ysr_formal_dma
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input axi_rsp_t m_axi_rsp,
    input logic frame_valid,
    input frame_beat_t frame_beat,
    input logic image_valid,
    input image_beat_t image_beat,
    input logic image_start_valid,
    input ctx_t image_start_ctx,
    input logic image_start_velocity,
    input logic image_abort_valid,
    input ctx_t image_abort_ctx,
    input logic filt_valid,
    input filt_beat_t filt_beat,
    input logic filt_start_valid,
    input ctx_t filt_start_ctx,
    input logic [FrameCountW-1:0] filt_start_frames,
    input logic filt_abort_valid,
    input ctx_t filt_abort_ctx,
    input logic save_start_valid,
    input ctx_t save_start_ctx,
    input logic save_valid,
    input save_beat_t save_beat,
    input logic save_abort_valid,
    input ctx_t save_abort_ctx,
    input logic header_kill_valid,
    input ctx_t header_kill_ctx,
    input logic tile_req_valid,
    input tile_req_t tile_req,
    input logic [YsrFormalCfg.num_contexts-1:0] run,
    input logic [YsrFormalCfg.num_contexts-1:0] clear_dead,
    input logic [YsrFormalCfg.num_contexts-1:0] wake,
    input logic [AxiAddrW-1:0] ring_cmdptr[YsrFormalCfg.num_contexts],
    input logic [AxiAddrW-1:0] image_cmdptr[YsrFormalCfg.num_contexts],
    input logic [AxiAddrW-1:0] filter_cmdptr[YsrFormalCfg.num_contexts],
    input logic [AxiAddrW-1:0] window_base[YsrFormalCfg.num_contexts],
    input logic [AxiAddrW-1:0] window_limit[YsrFormalCfg.num_contexts],
    input logic [AxiAddrW-1:0] save_base[YsrFormalCfg.num_contexts],
    input logic [LimitW-1:0] read_limit[YsrFormalCfg.num_contexts],
    input logic [LimitW-1:0] write_limit[YsrFormalCfg.num_contexts],
    input logic [RingCountW-1:0] ring_frames[YsrFormalCfg.num_contexts],
    input logic [GridDimW-1:0] grid_cols[YsrFormalCfg.num_contexts],
    input logic [GridDimW-1:0] grid_rows[YsrFormalCfg.num_contexts]
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned Ids = 2 ** AxiIdW;
  localparam int unsigned WideW = AxiAddrW + 2;
  localparam int unsigned CountW = 8;

  // run, run set and dead as the context table drives them
  logic [Contexts-1:0] run_last;
  logic [Contexts-1:0] run_set;
  logic [Contexts-1:0] dead;

  assign run_set = run & ~run_last;

  axi_req_t m_axi_req;
  logic frame_ready;
  logic image_ready;
  logic filt_ready;
  logic save_ready;
  logic save_issued_valid;
  ctx_t save_issued_ctx;
  logic save_cut_valid;
  ctx_t save_cut_ctx;
  logic save_done_valid;
  ctx_t save_done_ctx;
  logic tile_req_ready;
  logic tile_rsp_valid;
  tile_rsp_t tile_rsp;
  logic frame_event_valid;
  frame_event_t frame_event;
  logic ring_release_valid;
  ring_release_t ring_release;
  logic kill_valid;
  ctx_t kill_ctx;
  event_e kill_event;
  logic [Contexts-1:0] frames_written;
  logic [Contexts-1:0] frames_dropped;
  logic [Contexts-1:0] images_written;
  logic [Contexts-1:0] images_dropped;
  logic [Contexts-1:0] velocities_skipped;
  logic [Contexts-1:0] blocks_written;
  logic [Contexts-1:0] blocks_dropped;
  logic [Contexts-1:0] irq_image_done;
  logic [Contexts-1:0] irq_frame_dropped;
  logic [Contexts-1:0] irq_image_dropped;
  logic [Contexts-1:0] irq_filter_done;
  logic [Contexts-1:0] irq_block_dropped;
  logic [Contexts-1:0] irq_velocity_skipped;
  logic [Contexts-1:0] irq_record_skipped;
  logic [Contexts-1:0] busy;
  logic [AxiAddrW-1:0] ring_cmdptr_rb[Contexts];
  logic [AxiAddrW-1:0] image_cmdptr_rb[Contexts];
  logic [AxiAddrW-1:0] filter_cmdptr_rb[Contexts];

  ysr_dma #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_req(m_axi_req),
      .m_axi_rsp(m_axi_rsp),
      .frame_valid(frame_valid),
      .frame_ready(frame_ready),
      .frame_beat(frame_beat),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(image_beat),
      .image_start_valid(image_start_valid),
      .image_start_ctx(image_start_ctx),
      .image_start_velocity(image_start_velocity),
      .image_start_record(1'b0),
      .image_start_record_beats('0),
      .image_abort_valid(image_abort_valid),
      .image_abort_ctx(image_abort_ctx),
      .filt_valid(filt_valid),
      .filt_ready(filt_ready),
      .filt_beat(filt_beat),
      .filt_start_valid(filt_start_valid),
      .filt_start_ctx(filt_start_ctx),
      .filt_start_frames(filt_start_frames),
      .filt_abort_valid(filt_abort_valid),
      .filt_abort_ctx(filt_abort_ctx),
      .save_start_valid(save_start_valid),
      .save_start_ctx(save_start_ctx),
      .save_valid(save_valid),
      .save_ready(save_ready),
      .save_beat(save_beat),
      .save_abort_valid(save_abort_valid),
      .save_abort_ctx(save_abort_ctx),
      .save_issued_valid(save_issued_valid),
      .save_issued_ctx(save_issued_ctx),
      .save_cut_valid(save_cut_valid),
      .save_cut_ctx(save_cut_ctx),
      .save_done_valid(save_done_valid),
      .save_done_ctx(save_done_ctx),
      .header_kill_valid(header_kill_valid),
      .header_kill_ctx(header_kill_ctx),
      .tile_req_valid(tile_req_valid),
      .tile_req_ready(tile_req_ready),
      .tile_req(tile_req),
      .tile_rsp_valid(tile_rsp_valid),
      .tile_rsp(tile_rsp),
      .frame_event_valid(frame_event_valid),
      .frame_event(frame_event),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .kill_event(kill_event),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .wake(wake),
      .ring_cmdptr(ring_cmdptr),
      .image_cmdptr(image_cmdptr),
      .filter_cmdptr(filter_cmdptr),
      .window_base(window_base),
      .window_limit(window_limit),
      .save_base(save_base),
      .read_limit(read_limit),
      .write_limit(write_limit),
      .ring_frames(ring_frames),
      .grid_cols(grid_cols),
      .grid_rows(grid_rows),
      .frames_written(frames_written),
      .frames_dropped(frames_dropped),
      .images_written(images_written),
      .images_dropped(images_dropped),
      .velocities_skipped(velocities_skipped),
      .blocks_written(blocks_written),
      .blocks_dropped(blocks_dropped),
      .irq_image_done(irq_image_done),
      .irq_frame_dropped(irq_frame_dropped),
      .irq_image_dropped(irq_image_dropped),
      .irq_filter_done(irq_filter_done),
      .irq_block_dropped(irq_block_dropped),
      .irq_velocity_skipped(irq_velocity_skipped),
      .irq_record_skipped(irq_record_skipped),
      .busy(busy),
      .ring_cmdptr_rb(ring_cmdptr_rb),
      .image_cmdptr_rb(image_cmdptr_rb),
      .filter_cmdptr_rb(filter_cmdptr_rb)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last <= '0;
      dead <= '0;
    end else begin
      run_last <= run;
      for (int c = 0; c < int'(Contexts); c++) begin
        if (kill_valid && 32'(kill_ctx) == 32'(c)) begin
          dead[c] <= 1'b1;
        end else if (clear_dead[c] && !run[c] && !busy[c]) begin
          dead[c] <= 1'b0;
        end
      end
    end
  end

  // bus transactions open per context, counted at the ports
  ctx_t ar_ctx;
  ctx_t aw_ctx;
  ctx_t r_ctx;
  ctx_t b_ctx;
  logic ar_take;
  logic aw_take;
  logic r_end;
  logic b_take;
  logic [Contexts-1:0][CountW-1:0] reads_open;
  logic [Contexts-1:0][CountW-1:0] writes_open;
  logic [Contexts-1:0][CountW-1:0] read_room;
  logic [Contexts-1:0][CountW-1:0] write_room;

  assign ar_ctx  = m_axi_req.ar.id[AxiIdW-1-:CtxW];
  assign aw_ctx  = m_axi_req.aw.id[AxiIdW-1-:CtxW];
  assign r_ctx   = m_axi_rsp.r.id[AxiIdW-1-:CtxW];
  assign b_ctx   = m_axi_rsp.b.id[AxiIdW-1-:CtxW];
  assign ar_take = m_axi_req.ar_valid && m_axi_rsp.ar_ready;
  assign aw_take = m_axi_req.aw_valid && m_axi_rsp.aw_ready;
  assign r_end   = m_axi_rsp.r_valid && m_axi_req.r_ready && m_axi_rsp.r.last;
  assign b_take  = m_axi_rsp.b_valid && m_axi_req.b_ready;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      read_room[c] = (read_limit[c] == '0) ? CountW'(1) :
          (32'(read_limit[c]) > ReadMax) ? CountW'(ReadMax) : CountW'(read_limit[c]);
      write_room[c] = (write_limit[c] == '0) ? CountW'(1) : CountW'(write_limit[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        reads_open[c] <= reads_open[c] + CountW'(ar_take && 32'(ar_ctx) == 32'(c)) -
            CountW'(r_end && 32'(r_ctx) == 32'(c));
        writes_open[c] <= writes_open[c] + CountW'(aw_take && 32'(aw_ctx) == 32'(c)) -
            CountW'(b_take && 32'(b_ctx) == 32'(c));
      end
    end
  end

  // per-ID open transactions, so that the memory answers only what was asked
  logic [Ids-1:0][CountW-1:0] id_reads;
  logic [Ids-1:0][CountW-1:0] id_writes;
  axi_rsp_t rsp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_reads  <= '0;
      id_writes <= '0;
    end else begin
      for (int i = 0; i < int'(Ids); i++) begin
        id_reads[i] <= id_reads[i] + CountW'(ar_take && 32'(m_axi_req.ar.id) == 32'(i)) -
            CountW'(r_end && 32'(m_axi_rsp.r.id) == 32'(i));
        id_writes[i] <= id_writes[i] + CountW'(aw_take && 32'(m_axi_req.aw.id) == 32'(i)) -
            CountW'(b_take && 32'(m_axi_rsp.b.id) == 32'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    rsp_last <= m_axi_rsp;
  end

  logic r_waiting;
  logic b_waiting;
  logic frame_waiting;
  logic image_waiting;
  logic filt_waiting;
  logic save_waiting;
  logic tile_waiting;
  frame_beat_t frame_last;
  image_beat_t image_last;
  filt_beat_t filt_last;
  save_beat_t save_last;
  tile_req_t tile_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_waiting <= 1'b0;
      image_waiting <= 1'b0;
      filt_waiting  <= 1'b0;
      save_waiting  <= 1'b0;
      tile_waiting  <= 1'b0;
    end else begin
      frame_waiting <= frame_valid && !frame_ready;
      image_waiting <= image_valid && !image_ready;
      filt_waiting  <= filt_valid && !filt_ready;
      save_waiting  <= save_valid && !save_ready;
      tile_waiting  <= tile_req_valid && !tile_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    frame_last <= frame_beat;
    image_last <= image_beat;
    filt_last  <= filt_beat;
    save_last  <= save_beat;
    tile_last  <= tile_req;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_waiting <= 1'b0;
      b_waiting <= 1'b0;
    end else begin
      r_waiting <= m_axi_rsp.r_valid && !m_axi_req.r_ready;
      b_waiting <= m_axi_rsp.b_valid && !m_axi_req.b_ready;
    end
  end

  // window and limit registers of the context table, held for the run
  logic [AxiAddrW-1:0] base_last[Contexts];
  logic [AxiAddrW-1:0] limit_last[Contexts];
  logic [AxiAddrW-1:0] save_base_last[Contexts];
  logic [LimitW-1:0] read_limit_last[Contexts];
  logic [LimitW-1:0] write_limit_last[Contexts];

  always_ff @(posedge clk) begin
    base_last <= window_base;
    limit_last <= window_limit;
    save_base_last <= save_base;
    read_limit_last <= read_limit;
    write_limit_last <= write_limit;
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && started) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        // run is set only on an inactive, live context
        assume (!run_set[c] || (!busy[c] && !dead[c]));
        assume (window_base[c] == base_last[c] && window_limit[c] == limit_last[c]);
        assume (save_base[c] == save_base_last[c]);
        assume (read_limit[c] == read_limit_last[c] && write_limit[c] == write_limit_last[c]);
      end
      // the memory answers only open transactions, and holds a response until it is taken, its data
      // excepted
      assume (!m_axi_rsp.r_valid || id_reads[m_axi_rsp.r.id] != '0);
      assume (!m_axi_rsp.b_valid || id_writes[m_axi_rsp.b.id] != '0);
      assume (!r_waiting || (m_axi_rsp.r_valid && m_axi_rsp.r.id == rsp_last.r.id &&
                             m_axi_rsp.r.resp == rsp_last.r.resp && m_axi_rsp.r.last == rsp_last.r.last));
      assume (!b_waiting || (m_axi_rsp.b_valid && m_axi_rsp.b == rsp_last.b));
      // the acquisition and SVD sides hold a beat or request until it is taken. The data of a waiting
      // beat is left free, which only widens the proof and spares the solver a 512-bit copy per stream.
      assume (!frame_waiting || (frame_valid && frame_beat.ctx == frame_last.ctx &&
                                 frame_beat.last == frame_last.last && frame_beat.drop == frame_last.drop));
      assume (!image_waiting || (image_valid && image_beat.ctx == image_last.ctx &&
                                 image_beat.last == image_last.last &&
                                 image_beat.velocity == image_last.velocity));
      // an abort ends the ensemble, so its beat may be withdrawn in the abort cycle
      assume (!filt_waiting || filt_abort_valid || (filt_valid && filt_beat.ctx == filt_last.ctx &&
                                filt_beat.block_last == filt_last.block_last &&
                                filt_beat.last == filt_last.last));
      assume (!filt_valid || 32'(filt_beat.ctx) < Contexts);
      assume (!save_waiting || save_abort_valid || (save_valid && save_beat.ctx == save_last.ctx &&
                                save_beat.last == save_last.last));
      assume (!save_valid || 32'(save_beat.ctx) < Contexts);
      assume (!tile_waiting || (tile_req_valid && tile_req == tile_last));
      assume (!frame_valid || 32'(frame_beat.ctx) < Contexts);
      assume (!image_valid || 32'(image_beat.ctx) < Contexts);
      // no image announces a cutoff record here
      assume (!image_valid || !image_beat.record);
      assume (!tile_req_valid || 32'(tile_req.ctx) < Contexts);
    end
  end

  // proof
  logic [WideW-1:0] ar_end;
  logic [WideW-1:0] aw_end;

  // burst bytes as a shift, because a multiplier in every unrolled step slows the solver
  assign ar_end = WideW'(m_axi_req.ar.addr) +
      ((WideW'(m_axi_req.ar.len) + WideW'(1)) << m_axi_req.ar.size);
  assign aw_end = WideW'(m_axi_req.aw.addr) +
      ((WideW'(m_axi_req.aw.len) + WideW'(1)) << m_axi_req.aw.size);

  always_comb begin
    if (rst_n) begin
      read_inside_own_window :
      assert (!m_axi_req.ar_valid ||
              (32'(ar_ctx) < Contexts && m_axi_req.ar.addr >= window_base[ar_ctx] &&
               ar_end <= WideW'(window_limit[ar_ctx])));
      write_inside_own_window :
      assert (!m_axi_req.aw_valid ||
              (32'(aw_ctx) < Contexts && m_axi_req.aw.addr >= window_base[aw_ctx] &&
               aw_end <= WideW'(window_limit[aw_ctx])));
      read_within_4k :
      assert (!m_axi_req.ar_valid || (ar_end[WideW-1:12] == WideW'(m_axi_req.ar.addr) >> 12) ||
              ar_end[11:0] == '0 && ar_end[WideW-1:12] == (WideW'(m_axi_req.ar.addr) >> 12) + 1'b1);
      write_within_4k :
      assert (!m_axi_req.aw_valid || (aw_end[WideW-1:12] == WideW'(m_axi_req.aw.addr) >> 12) ||
              aw_end[11:0] == '0 && aw_end[WideW-1:12] == (WideW'(m_axi_req.aw.addr) >> 12) + 1'b1);
      data_write_in_page :
      assert (!m_axi_req.aw_valid || !(m_axi_req.aw.id[2:0] inside {TcFrame, TcImage, TcFiltered, TcSave}) ||
              (m_axi_req.aw.addr[7:0] == '0 && m_axi_req.aw.size == BeatSize && m_axi_req.aw.len < 8'd4));
    end
  end

`ifdef BUS_COVER
  // reach of the bounded proof
  always_comb begin
    if (rst_n) begin
      read_accepted : cover (ar_take);
      write_burst_accepted : cover (aw_take && m_axi_req.aw.len != '0);
      write_burst_answered : cover (b_take && m_axi_rsp.b.id[2:0] == TcFrame);
      filtered_burst_accepted : cover (aw_take && m_axi_req.aw.id[2:0] == TcFiltered);
      save_burst_accepted : cover (aw_take && m_axi_req.aw.id[2:0] == TcSave);
      restore_read_accepted : cover (ar_take && m_axi_req.ar.id[2:0] == TcRestore);
    end
  end
`endif

  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        reads_within_limit : assert (reads_open[c] <= read_room[c]);
        writes_within_limit : assert (writes_open[c] <= write_room[c]);
      end
    end
  end

endmodule
