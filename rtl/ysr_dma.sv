module ysr_dma
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type axi_req_t = ysr_pkg::axi_req_t,
    parameter type axi_rsp_t = ysr_pkg::axi_rsp_t,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned Programs = ProgramKinds * Contexts,
    localparam int unsigned RingIndexW = clog2_min1(Cfg.ring_frames),
    localparam int unsigned TableAddrW = CtxIndexW + RingIndexW
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output axi_req_t                         m_axi_req,
    input  axi_rsp_t                         m_axi_rsp,
    input  logic                             frame_valid,
    output logic                             frame_ready,
    input  frame_beat_t                      frame_beat,
    input  logic                             image_valid,
    output logic                             image_ready,
    input  image_beat_t                      image_beat,
    input  logic                             image_start_valid,
    input  ctx_t                             image_start_ctx,
    input  logic                             image_start_velocity,
    input  logic                             image_start_record,
    input  logic          [RecordBeatsW-1:0] image_start_record_beats,
    input  logic                             image_abort_valid,
    input  ctx_t                             image_abort_ctx,
    input  logic                             filt_valid,
    output logic                             filt_ready,
    input  filt_beat_t                       filt_beat,
    input  logic                             filt_start_valid,
    input  ctx_t                             filt_start_ctx,
    input  logic          [ FrameCountW-1:0] filt_start_frames,
    input  logic                             filt_abort_valid,
    input  ctx_t                             filt_abort_ctx,
    input  logic                             save_start_valid,
    input  ctx_t                             save_start_ctx,
    input  logic                             save_valid,
    output logic                             save_ready,
    input  save_beat_t                       save_beat,
    input  logic                             save_abort_valid,
    input  ctx_t                             save_abort_ctx,
    output logic                             save_issued_valid,
    output ctx_t                             save_issued_ctx,
    output logic                             save_cut_valid,
    output ctx_t                             save_cut_ctx,
    output logic                             save_done_valid,
    output ctx_t                             save_done_ctx,
    input  logic                             header_kill_valid,
    input  ctx_t                             header_kill_ctx,
    input  logic                             tile_req_valid,
    output logic                             tile_req_ready,
    input  tile_req_t                        tile_req,
    output logic                             tile_rsp_valid,
    output tile_rsp_t                        tile_rsp,
    output logic                             frame_event_valid,
    output frame_event_t                     frame_event,
    output logic                             ring_release_valid,
    output ring_release_t                    ring_release,
    output logic                             kill_valid,
    output ctx_t                             kill_ctx,
    output event_e                           kill_event,
    input  logic          [    Contexts-1:0] run,
    input  logic          [    Contexts-1:0] dead,
    input  logic          [    Contexts-1:0] run_set,
    input  logic          [    Contexts-1:0] wake,
    input  logic          [    AxiAddrW-1:0] ring_cmdptr             [Contexts],
    input  logic          [    AxiAddrW-1:0] image_cmdptr            [Contexts],
    input  logic          [    AxiAddrW-1:0] filter_cmdptr           [Contexts],
    input  logic          [    AxiAddrW-1:0] window_base             [Contexts],
    input  logic          [    AxiAddrW-1:0] window_limit            [Contexts],
    input  logic          [    AxiAddrW-1:0] save_base               [Contexts],
    input  logic          [      LimitW-1:0] read_limit              [Contexts],
    input  logic          [      LimitW-1:0] write_limit             [Contexts],
    input  logic          [  RingCountW-1:0] ring_frames             [Contexts],
    input  logic          [    GridDimW-1:0] grid_cols               [Contexts],
    input  logic          [    GridDimW-1:0] grid_rows               [Contexts],
    output logic          [    Contexts-1:0] frames_written,
    output logic          [    Contexts-1:0] frames_dropped,
    output logic          [    Contexts-1:0] images_written,
    output logic          [    Contexts-1:0] images_dropped,
    output logic          [    Contexts-1:0] velocities_skipped,
    output logic          [    Contexts-1:0] blocks_written,
    output logic          [    Contexts-1:0] blocks_dropped,
    output logic          [    Contexts-1:0] irq_image_done,
    output logic          [    Contexts-1:0] irq_frame_dropped,
    output logic          [    Contexts-1:0] irq_image_dropped,
    output logic          [    Contexts-1:0] irq_filter_done,
    output logic          [    Contexts-1:0] irq_block_dropped,
    output logic          [    Contexts-1:0] irq_velocity_skipped,
    output logic          [    Contexts-1:0] irq_record_skipped,
    output logic          [    Contexts-1:0] busy,
    output logic          [    AxiAddrW-1:0] ring_cmdptr_rb          [Contexts],
    output logic          [    AxiAddrW-1:0] image_cmdptr_rb         [Contexts],
    output logic          [    AxiAddrW-1:0] filter_cmdptr_rb        [Contexts]
);

  localparam int unsigned ReadSources = 2 * Contexts;
  localparam int unsigned WriteSources = Contexts + 4;
  localparam int unsigned ReadProgram = 0;
  localparam int unsigned ReadTile = Contexts;
  localparam int unsigned WriteStatus = 0;
  localparam int unsigned WriteFrame = Contexts;
  localparam int unsigned WriteImage = Contexts + 1;
  localparam int unsigned WriteFiltered = Contexts + 2;
  localparam int unsigned WriteSave = Contexts + 3;

  // frame size in 256-byte tiles
  logic [GridDimW-1:0] cols_q[Contexts];
  logic [GridDimW-1:0] rows_q[Contexts];
  logic [2*GridDimW-1:0] pixels[Contexts];
  logic [TilesW-1:0] frame_tiles[Contexts];

  // the grid is registered at the port, because the port delay and the product do not fit one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        cols_q[c] <= '0;
        rows_q[c] <= '0;
        pixels[c] <= '0;
        frame_tiles[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        cols_q[c] <= grid_cols[c];
        rows_q[c] <= grid_rows[c];
        pixels[c] <= cols_q[c] * rows_q[c];
        frame_tiles[c] <= TilesW'(({1'b0, pixels[c]} + (2 * GridDimW + 1)'(Cfg.tile_pixels - 1)) >>
                                  $clog2(
            Cfg.tile_pixels
        ));
      end
    end
  end

  // save area pages, registered at the port like the grid
  logic [PageW-1:0] save_page[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        save_page[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        save_page[c] <= save_base[c][AxiAddrW-1:8];
      end
    end
  end

  // a header mismatch found by the SVD engine kills the context as the engine's own events do
  logic header_kill_q;
  ctx_t header_kill_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_kill_q <= 1'b0;
      header_kill_ctx_q <= '0;
    end else begin
      header_kill_q <= header_kill_valid;
      header_kill_ctx_q <= header_kill_ctx;
    end
  end

  // dead state and kill events
  logic [Contexts-1:0] killed;
  logic [Contexts-1:0] dead_q;
  logic [Contexts-1:0] dead_seen;
  logic [Contexts-1:0] kill_pulse;
  logic [Contexts-1:0] kill_pending;
  event_e kill_code[Contexts];
  logic [Contexts-1:0] kill_hit;
  event_e kill_hit_code[Contexts];
  logic [KillPorts-1:0] bus_kill_valid;
  kill_t bus_kill[KillPorts];
  logic [Contexts-1:0] program_error;
  logic [Contexts-1:0] ring_error;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      kill_hit[c] = program_error[c] || ring_error[c] || (header_kill_q && (header_kill_ctx_q == ctx_t'(c)));
      kill_hit_code[c] = (program_error[c] || ring_error[c]) ? EvtProgram : EvtSaveHeader;
      for (int k = KillPorts - 1; k >= 0; k--) begin
        if (bus_kill_valid[k] && (bus_kill[k].ctx == ctx_t'(c))) begin
          kill_hit[c] = 1'b1;
          kill_hit_code[c] = bus_kill[k].code;
        end
      end
    end
  end

  logic kill_any;
  logic [CtxIndexW-1:0] kill_index;

  always_comb begin
    kill_any   = 1'b0;
    kill_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (kill_pending[c]) begin
        kill_any   = 1'b1;
        kill_index = CtxIndexW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed <= '0;
      dead_q <= '0;
      dead_seen <= '0;
      kill_pending <= '0;
      for (int c = 0; c < Contexts; c++) begin
        kill_code[c] <= EvtNone;
      end
      kill_valid <= 1'b0;
      kill_ctx   <= '0;
      kill_event <= EvtNone;
    end else begin
      dead_seen  <= dead_q;
      kill_valid <= kill_any;
      if (kill_any) begin
        kill_ctx   <= ctx_t'(kill_index);
        kill_event <= kill_code[kill_index];
      end
      for (int c = 0; c < Contexts; c++) begin
        if (kill_any && (kill_index == CtxIndexW'(c))) begin
          kill_pending[c] <= 1'b0;
        end
        if (kill_hit[c] && !dead_q[c]) begin
          killed[c] <= 1'b1;
          kill_pending[c] <= 1'b1;
          kill_code[c] <= kill_hit_code[c];
          dead_q[c] <= 1'b1;
        end else if (run_set[c] && !dead[c]) begin
          killed[c] <= 1'b0;
          dead_q[c] <= 1'b0;
        end else begin
          dead_q[c] <= dead[c] || killed[c];
        end
      end
    end
  end

  assign kill_pulse = dead_q & ~dead_seen;

  // units
  logic [Contexts-1:0] program_busy;
  logic [Contexts-1:0] frame_busy;
  logic [Contexts-1:0] image_busy;
  logic [Contexts-1:0] filtered_busy;
  logic [Contexts-1:0] tile_busy;
  logic [Contexts-1:0] status_busy;
  logic [Contexts-1:0] save_busy;
  logic [Contexts-1:0] bus_busy;
  logic [Programs-1:0] head_valid;
  buffer_t head[Programs];
  logic [Programs-1:0] head_pop;
  logic [Programs-1:0] ended;
  logic [Contexts-1:0] ring_head_valid;
  logic [Contexts-1:0] image_head_valid;
  logic [Contexts-1:0] filtered_head_valid;
  buffer_t ring_head[Contexts];
  buffer_t image_head[Contexts];
  buffer_t filtered_head[Contexts];
  logic [Contexts-1:0] ring_ended;
  logic [Contexts-1:0] image_ended;
  logic [Contexts-1:0] filtered_ended;
  logic [Contexts-1:0] ring_pop;
  logic [Contexts-1:0] image_pop;
  logic [Contexts-1:0] filtered_pop;
  logic [Contexts-1:0] gap_seen;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      ring_head_valid[c] = head_valid[ProgramKinds*c+ProgramRing];
      image_head_valid[c] = head_valid[ProgramKinds*c+ProgramImage];
      filtered_head_valid[c] = head_valid[ProgramKinds*c+ProgramFiltered];
      ring_head[c] = head[ProgramKinds*c+ProgramRing];
      image_head[c] = head[ProgramKinds*c+ProgramImage];
      filtered_head[c] = head[ProgramKinds*c+ProgramFiltered];
      ring_ended[c] = ended[ProgramKinds*c+ProgramRing];
      image_ended[c] = ended[ProgramKinds*c+ProgramImage];
      filtered_ended[c] = ended[ProgramKinds*c+ProgramFiltered];
      head_pop[ProgramKinds*c+ProgramRing] = ring_pop[c];
      head_pop[ProgramKinds*c+ProgramImage] = image_pop[c];
      head_pop[ProgramKinds*c+ProgramFiltered] = filtered_pop[c];
    end
  end

  logic [ReadSources-1:0] rd_valid;
  logic [ReadSources-1:0] rd_ready;
  dma_req_t rd_req[ReadSources];
  logic [WriteSources-1:0] wr_valid;
  logic [WriteSources-1:0] wr_ready;
  dma_req_t wr_req[WriteSources];
  logic [WriteSources-1:0] wr_data_valid;
  axi_w_t wr_data[WriteSources];
  logic [WriteSources-1:0] wr_pop;
  logic [Contexts-1:0] status_room;
  logic [Contexts-1:0] filtered_status_room;
  logic [Contexts-1:0] status_wr_valid;
  logic [Contexts-1:0] status_wr_ready;
  dma_req_t status_wr_req[Contexts];
  logic status_data_valid;
  axi_w_t status_data;
  logic [Contexts-1:0] status_pop;
  logic [Contexts-1:0] program_rd_valid;
  logic [Contexts-1:0] program_rd_ready;
  dma_req_t program_rd_req[Contexts];
  logic [Contexts-1:0] tile_rd_valid;
  logic [Contexts-1:0] tile_rd_ready;
  dma_req_t tile_rd_req[Contexts];
  logic r_valid;
  dma_rsp_t r_info;
  logic [AxiDataW-1:0] r_data;
  logic r_hold;
  logic b_valid;
  dma_rsp_t b_info;
  logic save_aw_taken;
  ctx_t save_aw_ctx;
  logic [Contexts-1:0] write_full;

  // descriptor reads, tile reads and status writes enter as one source per context, and the status words
  // share one W data queue
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      rd_valid[ReadProgram+c] = program_rd_valid[c];
      rd_req[ReadProgram+c] = program_rd_req[c];
      program_rd_ready[c] = rd_ready[ReadProgram+c];
      rd_valid[ReadTile+c] = tile_rd_valid[c];
      rd_req[ReadTile+c] = tile_rd_req[c];
      tile_rd_ready[c] = rd_ready[ReadTile+c];
      wr_valid[WriteStatus+c] = status_wr_valid[c];
      wr_req[WriteStatus+c] = status_wr_req[c];
      status_wr_ready[c] = wr_ready[WriteStatus+c];
      wr_data_valid[WriteStatus+c] = status_data_valid;
      wr_data[WriteStatus+c] = status_data;
      status_pop[c] = wr_pop[WriteStatus+c];
    end
  end

  ysr_dma_axi #(
      .Cfg         (Cfg),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .ReadSources (ReadSources),
      .WriteSources(WriteSources)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_req       (rd_req),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data      (wr_data),
      .wr_pop       (wr_pop),
      .dead         (dead_q),
      .window_base  (window_base),
      .window_limit (window_limit),
      .read_limit   (read_limit),
      .write_limit  (write_limit),
      .r_hold       (r_hold),
      .r_valid      (r_valid),
      .r_info       (r_info),
      .r_data       (r_data),
      .b_valid      (b_valid),
      .b_info       (b_info),
      .save_aw_taken(save_aw_taken),
      .save_aw_ctx  (save_aw_ctx),
      .kill_valid   (bus_kill_valid),
      .kill         (bus_kill),
      .write_full   (write_full),
      .outstanding  (bus_busy)
  );

  ysr_dma_program #(
      .Cfg(Cfg)
  ) u_program (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .dead            (dead_q),
      .kill            (kill_pulse),
      .run_set         (run_set),
      .wake            (wake),
      .ring_cmdptr     (ring_cmdptr),
      .image_cmdptr    (image_cmdptr),
      .filter_cmdptr   (filter_cmdptr),
      .rd_valid        (program_rd_valid),
      .rd_ready        (program_rd_ready),
      .rd_req          (program_rd_req),
      .r_valid         (r_valid && (r_info.cls == TcDescriptor) && !r_info.error),
      .r_ctx           (r_info.ctx),
      .r_data          (r_data),
      .head_valid      (head_valid),
      .head            (head),
      .head_pop        (head_pop),
      .ended           (ended),
      .program_error   (program_error),
      .ring_cmdptr_rb  (ring_cmdptr_rb),
      .image_cmdptr_rb (image_cmdptr_rb),
      .filter_cmdptr_rb(filter_cmdptr_rb),
      .busy            (program_busy)
  );

  logic [Contexts-1:0] frame_written_now;
  logic [Contexts-1:0] frame_dropped_now;
  logic [Contexts-1:0] image_dropped_now;
  logic [Contexts-1:0] block_written_now;
  logic [Contexts-1:0] block_dropped_now;
  logic table_read;
  logic [TableAddrW-1:0] table_read_addr;
  frame_entry_t table_read_entry;
  logic frame_status_valid;
  logic frame_status_ready;
  status_req_t frame_status;
  logic image_status_valid;
  logic image_status_ready;
  status_req_t image_status;
  logic filtered_status_valid;
  logic filtered_status_ready;
  status_req_t filtered_status;
  logic [Contexts-1:0] status_handover;

  ysr_dma_frame #(
      .Cfg(Cfg)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_valid     (frame_valid),
      .frame_ready     (frame_ready),
      .frame_beat      (frame_beat),
      .run             (run),
      .dead            (dead_q),
      .kill            (kill_pulse),
      .run_set         (run_set),
      .ring_frames     (ring_frames),
      .frame_tiles     (frame_tiles),
      .head_valid      (ring_head_valid),
      .head            (ring_head),
      .program_ended   (ring_ended),
      .write_full      (write_full),
      .status_room     (status_room),
      .head_pop        (ring_pop),
      .wr_valid        (wr_valid[WriteFrame]),
      .wr_ready        (wr_ready[WriteFrame]),
      .wr_req          (wr_req[WriteFrame]),
      .data_valid      (wr_data_valid[WriteFrame]),
      .data            (wr_data[WriteFrame]),
      .data_pop        (wr_pop[WriteFrame]),
      .b_valid         (b_valid && (b_info.cls == TcFrame)),
      .b_ctx           (b_info.ctx),
      .table_read      (table_read),
      .table_read_addr (table_read_addr),
      .table_read_entry(table_read_entry),
      .event_valid     (frame_event_valid),
      .frame_event     (frame_event),
      .release_valid   (ring_release_valid),
      .ring_release    (ring_release),
      .status_valid    (frame_status_valid),
      .status_ready    (frame_status_ready),
      .status          (frame_status),
      .program_error   (ring_error),
      .frames_written  (frame_written_now),
      .frames_dropped  (frame_dropped_now),
      .busy            (frame_busy)
  );

  ysr_dma_image #(
      .Cfg(Cfg)
  ) u_image (
      .clk               (clk),
      .rst_n             (rst_n),
      .image_valid       (image_valid),
      .image_ready       (image_ready),
      .image_beat        (image_beat),
      .start_valid       (image_start_valid),
      .start_ctx         (image_start_ctx),
      .start_velocity    (image_start_velocity),
      .start_record      (image_start_record),
      .start_record_beats(image_start_record_beats),
      .abort_valid       (image_abort_valid),
      .abort_ctx         (image_abort_ctx),
      .run               (run),
      .dead              (dead_q),
      .kill              (kill_pulse),
      .run_set           (run_set),
      .frame_tiles       (frame_tiles),
      .gap_seen          (gap_seen),
      .head_valid        (image_head_valid),
      .head              (image_head),
      .program_ended     (image_ended),
      .write_full        (write_full),
      .status_room       (status_room),
      .head_pop          (image_pop),
      .wr_valid          (wr_valid[WriteImage]),
      .wr_ready          (wr_ready[WriteImage]),
      .wr_req            (wr_req[WriteImage]),
      .data_valid        (wr_data_valid[WriteImage]),
      .data              (wr_data[WriteImage]),
      .data_pop          (wr_pop[WriteImage]),
      .b_valid           (b_valid && (b_info.cls == TcImage)),
      .b_ctx             (b_info.ctx),
      .status_valid      (image_status_valid),
      .status_ready      (image_status_ready),
      .status            (image_status),
      .images_dropped    (image_dropped_now),
      .busy              (image_busy)
  );

  ysr_dma_filtered #(
      .Cfg(Cfg)
  ) u_filtered (
      .clk           (clk),
      .rst_n         (rst_n),
      .filt_valid    (filt_valid),
      .filt_ready    (filt_ready),
      .filt_beat     (filt_beat),
      .start_valid   (filt_start_valid),
      .start_ctx     (filt_start_ctx),
      .start_frames  (filt_start_frames),
      .abort_valid   (filt_abort_valid),
      .abort_ctx     (filt_abort_ctx),
      .run           (run),
      .dead          (dead_q),
      .kill          (kill_pulse),
      .run_set       (run_set),
      .head_valid    (filtered_head_valid),
      .head          (filtered_head),
      .program_ended (filtered_ended),
      .write_full    (write_full),
      .status_room   (filtered_status_room),
      .head_pop      (filtered_pop),
      .wr_valid      (wr_valid[WriteFiltered]),
      .wr_ready      (wr_ready[WriteFiltered]),
      .wr_req        (wr_req[WriteFiltered]),
      .data_valid    (wr_data_valid[WriteFiltered]),
      .data          (wr_data[WriteFiltered]),
      .data_pop      (wr_pop[WriteFiltered]),
      .b_valid       (b_valid && (b_info.cls == TcFiltered)),
      .b_ctx         (b_info.ctx),
      .status_valid  (filtered_status_valid),
      .status_ready  (filtered_status_ready),
      .status        (filtered_status),
      .blocks_written(block_written_now),
      .blocks_dropped(block_dropped_now),
      .busy          (filtered_busy)
  );

  ysr_dma_save #(
      .Contexts(Contexts)
  ) u_save (
      .clk         (clk),
      .rst_n       (rst_n),
      .save_valid  (save_valid),
      .save_ready  (save_ready),
      .save_beat   (save_beat),
      .start_valid (save_start_valid),
      .start_ctx   (save_start_ctx),
      .abort_valid (save_abort_valid),
      .abort_ctx   (save_abort_ctx),
      .save_page   (save_page),
      .dead        (dead_q),
      .write_full  (write_full),
      .wr_valid    (wr_valid[WriteSave]),
      .wr_ready    (wr_ready[WriteSave]),
      .wr_req      (wr_req[WriteSave]),
      .data_valid  (wr_data_valid[WriteSave]),
      .data        (wr_data[WriteSave]),
      .data_pop    (wr_pop[WriteSave]),
      .aw_valid    (save_aw_taken),
      .aw_ctx      (save_aw_ctx),
      .b_valid     (b_valid && (b_info.cls == TcSave)),
      .b_ctx       (b_info.ctx),
      .b_error     (b_info.error),
      .issued_valid(save_issued_valid),
      .issued_ctx  (save_issued_ctx),
      .cut_valid   (save_cut_valid),
      .cut_ctx     (save_cut_ctx),
      .done_valid  (save_done_valid),
      .done_ctx    (save_done_ctx),
      .busy        (save_busy)
  );

  ysr_dma_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_valid       (frame_status_valid),
      .frame_ready       (frame_status_ready),
      .frame_status      (frame_status),
      .image_valid       (image_status_valid),
      .image_ready       (image_status_ready),
      .image_status      (image_status),
      .filtered_valid    (filtered_status_valid),
      .filtered_ready    (filtered_status_ready),
      .filtered_status   (filtered_status),
      .dead              (dead_q),
      .kill              (kill_pulse),
      .room              (status_room),
      .filtered_room     (filtered_status_room),
      .wr_valid          (status_wr_valid),
      .wr_ready          (status_wr_ready),
      .wr_req            (status_wr_req),
      .data_valid        (status_data_valid),
      .data              (status_data),
      .data_pop          (|status_pop),
      .b_valid           (b_valid),
      .b_info            (b_info),
      .image_done        (irq_image_done),
      .images_written    (images_written),
      .velocities_skipped(velocities_skipped),
      .records_skipped   (irq_record_skipped),
      .filter_done       (irq_filter_done),
      .busy              (status_busy)
  );

  ysr_dma_tile #(
      .Cfg(Cfg)
  ) u_tile (
      .clk             (clk),
      .rst_n           (rst_n),
      .tile_req_valid  (tile_req_valid),
      .tile_req_ready  (tile_req_ready),
      .tile_req        (tile_req),
      .start_valid     (image_start_valid),
      .start_ctx       (image_start_ctx),
      .dead            (dead_q),
      .kill            (kill_pulse),
      .save_page       (save_page),
      .table_read      (table_read),
      .table_read_addr (table_read_addr),
      .table_read_entry(table_read_entry),
      .rd_valid        (tile_rd_valid),
      .rd_ready        (tile_rd_ready),
      .rd_req          (tile_rd_req),
      .r_valid         (r_valid && ((r_info.cls == TcTile) || (r_info.cls == TcRestore))),
      .r_info          (r_info),
      .r_data          (r_data),
      .r_hold          (r_hold),
      .tile_rsp_valid  (tile_rsp_valid),
      .tile_rsp        (tile_rsp),
      .gap_seen        (gap_seen),
      .busy            (tile_busy)
  );

  // counter and cause pulses leave from registers, one cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_written <= '0;
      frames_dropped <= '0;
      images_dropped <= '0;
      blocks_written <= '0;
      blocks_dropped <= '0;
    end else begin
      frames_written <= frame_written_now;
      frames_dropped <= frame_dropped_now;
      images_dropped <= image_dropped_now;
      blocks_written <= block_written_now;
      blocks_dropped <= block_dropped_now;
    end
  end

  assign irq_frame_dropped = frames_dropped;
  assign irq_image_dropped = images_dropped;
  assign irq_block_dropped = blocks_dropped;
  assign irq_velocity_skipped = velocities_skipped;
  // a status word on its way to the status unit is counted here, because the path that sends it is idle
  // from the cycle it is offered and the status unit counts it only once it is queued
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      status_handover[c] = (frame_status_valid && (frame_status.ctx == ctx_t'(c))) ||
          (image_status_valid && (image_status.ctx == ctx_t'(c))) ||
          (filtered_status_valid && (filtered_status.ctx == ctx_t'(c)));
    end
  end

  assign busy = program_busy | frame_busy | image_busy | filtered_busy | tile_busy | status_busy |
      save_busy | bus_busy | kill_pending | status_handover;

`ifndef SYNTHESIS
  kill_once :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> kill_event != EvtNone)
  else $error("ysr_dma: kill without an event code");

  // checked only after a reset edge, because the flops hold random values before it
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n) begin
    reset_seen <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !frame_ready && !image_ready && !filt_ready &&
                   !save_ready && !save_issued_valid && !save_cut_valid && !save_done_valid && !tile_req_ready &&
                   !tile_rsp_valid && !frame_event_valid && !ring_release_valid && !kill_valid &&
                   !m_axi_req.ar_valid && !m_axi_req.aw_valid && !m_axi_req.w_valid &&
                   !m_axi_req.r_ready && !m_axi_req.b_ready)
  else $error("ysr_dma: handshake active in reset");

  // bus requests at the port, against the window and limits of the context named in their ID
  localparam int unsigned PortEndW = AxiAddrW + 2;
  localparam int unsigned PortCountW = 8;

  ctx_t port_ar_ctx;
  ctx_t port_aw_ctx;
  logic [PortEndW-1:0] port_ar_end;
  logic [PortEndW-1:0] port_aw_end;
  logic [Contexts-1:0][PortCountW-1:0] port_reads;
  logic [Contexts-1:0][PortCountW-1:0] port_writes;
  logic [Contexts-1:0] limits_rewritten;
  logic [LimitW-1:0] read_limit_seen[Contexts];
  logic [LimitW-1:0] write_limit_seen[Contexts];

  assign port_ar_ctx = m_axi_req.ar.id[AxiIdW-1-:CtxW];
  assign port_aw_ctx = m_axi_req.aw.id[AxiIdW-1-:CtxW];
  assign port_ar_end = PortEndW'(m_axi_req.ar.addr) +
      (PortEndW'(m_axi_req.ar.len) + 1'b1) * (PortEndW'(1) << m_axi_req.ar.size);
  assign port_aw_end = PortEndW'(m_axi_req.aw.addr) +
      (PortEndW'(m_axi_req.aw.len) + 1'b1) * (PortEndW'(1) << m_axi_req.aw.size);

  // a limit rewritten under open transactions is not checked until they close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_reads <= '0;
      port_writes <= '0;
      limits_rewritten <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        port_reads[c] <= port_reads[c]
            + PortCountW'(m_axi_req.ar_valid && m_axi_rsp.ar_ready && (port_ar_ctx == ctx_t'(c)))
            - PortCountW'(m_axi_rsp.r_valid && m_axi_req.r_ready && m_axi_rsp.r.last &&
                          (m_axi_rsp.r.id[AxiIdW-1-:CtxW] == ctx_t'(c)));
        port_writes[c] <= port_writes[c]
            + PortCountW'(m_axi_req.aw_valid && m_axi_rsp.aw_ready && (port_aw_ctx == ctx_t'(c)))
            - PortCountW'(m_axi_rsp.b_valid && m_axi_req.b_ready &&
                          (m_axi_rsp.b.id[AxiIdW-1-:CtxW] == ctx_t'(c)));
        limits_rewritten[c] <= (limits_rewritten[c] &&
                                (port_reads[c] != '0 || port_writes[c] != '0)) ||
            read_limit[c] != read_limit_seen[c] || write_limit[c] != write_limit_seen[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    read_limit_seen  <= read_limit;
    write_limit_seen <= write_limit;
  end

  read_inside_own_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.ar_valid |-> 32'(port_ar_ctx) < Contexts &&
      m_axi_req.ar.addr >= window_base[port_ar_ctx] &&
      port_ar_end <= PortEndW'(window_limit[port_ar_ctx]))
  else $error("ysr_dma: read request outside the window of its ID's context");

  write_inside_own_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid |-> 32'(port_aw_ctx) < Contexts &&
      m_axi_req.aw.addr >= window_base[port_aw_ctx] &&
      port_aw_end <= PortEndW'(window_limit[port_aw_ctx]))
  else $error("ysr_dma: write request outside the window of its ID's context");

  // frames, images, filtered blocks and saves, whole or cut, stay inside one 256-byte page
  data_write_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid && (m_axi_req.aw.id[2:0] inside {TcFrame, TcImage, TcFiltered, TcSave}) |->
      m_axi_req.aw.addr[7:0] == '0 && m_axi_req.aw.size == BeatSize && m_axi_req.aw.len < 8'd4)
  else $error("ysr_dma: data burst outside its 256-byte page");

  for (genvar c = 0; c < Contexts; c++) begin : g_port_limits
    reads_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !limits_rewritten[c] |-> port_reads[c] <= ((read_limit[c] == '0) ? PortCountW'(1) :
        (32'(read_limit[c]) > ReadMax) ? PortCountW'(ReadMax) : PortCountW'(read_limit[c])))
    else $error("ysr_dma: context %0d has more reads open than its limit", c);

    writes_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !limits_rewritten[c] |-> port_writes[c] <=
        ((write_limit[c] == '0) ? PortCountW'(1) : PortCountW'(write_limit[c])))
    else $error("ysr_dma: context %0d has more writes open than its limit", c);
  end
`endif

endmodule
