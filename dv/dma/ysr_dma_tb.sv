module ysr_dma_tb
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    localparam int unsigned Contexts = YsrDefaultCfg.num_contexts
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic [             AxiIdW-1:0] m_axi_awid,
    output logic [           AxiAddrW-1:0] m_axi_awaddr,
    output logic [                    7:0] m_axi_awlen,
    output logic [                    2:0] m_axi_awsize,
    output logic [                    1:0] m_axi_awburst,
    output logic [                    3:0] m_axi_awcache,
    output logic [                    2:0] m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic [           AxiDataW-1:0] m_axi_wdata,
    output logic [           AxiStrbW-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic [             AxiIdW-1:0] m_axi_bid,
    input  logic [                    1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    output logic [             AxiIdW-1:0] m_axi_arid,
    output logic [           AxiAddrW-1:0] m_axi_araddr,
    output logic [                    7:0] m_axi_arlen,
    output logic [                    2:0] m_axi_arsize,
    output logic [                    1:0] m_axi_arburst,
    output logic [                    3:0] m_axi_arcache,
    output logic [                    2:0] m_axi_arprot,
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    input  logic [             AxiIdW-1:0] m_axi_rid,
    input  logic [           AxiDataW-1:0] m_axi_rdata,
    input  logic [                    1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic                           frame_valid,
    output logic                           frame_ready,
    input  logic [               CtxW-1:0] frame_ctx,
    input  logic [           AxiDataW-1:0] frame_data,
    input  logic                           frame_last,
    input  logic                           frame_drop,
    input  logic                           image_valid,
    output logic                           image_ready,
    input  logic [               CtxW-1:0] image_ctx,
    input  logic [           AxiDataW-1:0] image_data,
    input  logic                           image_last,
    input  logic                           image_velocity,
    input  logic                           image_record,
    input  logic                           image_start_valid,
    input  logic [               CtxW-1:0] image_start_ctx,
    input  logic                           image_start_velocity,
    input  logic                           image_start_record,
    input  logic [RecordBeatsW-1:0] image_start_record_beats,
    input  logic                           image_abort_valid,
    input  logic [               CtxW-1:0] image_abort_ctx,
    input  logic                           filt_valid,
    output logic                           filt_ready,
    input  logic [               CtxW-1:0] filt_ctx,
    input  logic [           AxiDataW-1:0] filt_data,
    input  logic                           filt_block_last,
    input  logic                           filt_last,
    input  logic                           filt_start_valid,
    input  logic [               CtxW-1:0] filt_start_ctx,
    input  logic [        FrameCountW-1:0] filt_start_frames,
    input  logic                           filt_abort_valid,
    input  logic [               CtxW-1:0] filt_abort_ctx,
    input  logic                           save_start_valid,
    input  logic [               CtxW-1:0] save_start_ctx,
    input  logic                           save_valid,
    output logic                           save_ready,
    input  logic [               CtxW-1:0] save_ctx,
    input  logic [           AxiDataW-1:0] save_data,
    input  logic                           save_last,
    input  logic                           save_abort_valid,
    input  logic [               CtxW-1:0] save_abort_ctx,
    output logic                           save_issued_valid,
    output logic [               CtxW-1:0] save_issued_ctx,
    output logic                           save_cut_valid,
    output logic [               CtxW-1:0] save_cut_ctx,
    output logic                           save_done_valid,
    output logic [               CtxW-1:0] save_done_ctx,
    input  logic                           header_kill_valid,
    input  logic [               CtxW-1:0] header_kill_ctx,
    input  logic                           tile_req_valid,
    output logic                           tile_req_ready,
    input  logic                           tile_restore,
    input  logic [               CtxW-1:0] tile_ctx,
    input  logic [            JobTagW-1:0] tile_tag,
    input  logic [              RingW-1:0] tile_ring_index,
    input  logic [             FrameW-1:0] tile_row,
    input  logic [              TileW-1:0] tile_index,
    output logic                           tile_rsp_valid,
    output logic [            JobTagW-1:0] tile_rsp_tag,
    output logic [             FrameW-1:0] tile_rsp_row,
    output logic [                    1:0] tile_rsp_beat,
    output logic                           tile_rsp_flushed,
    output logic [           AxiDataW-1:0] tile_rsp_data,
    output logic                           frame_event_valid,
    output logic [               CtxW-1:0] frame_event_ctx,
    output logic [              RingW-1:0] frame_event_index,
    output logic                           ring_release_valid,
    output logic [               CtxW-1:0] ring_release_ctx,
    output logic [         RingCountW-1:0] ring_release_count,
    output logic                           kill_valid,
    output logic [               CtxW-1:0] kill_ctx,
    output logic [                    4:0] kill_event,
    input  logic [           Contexts-1:0] run,
    input  logic [           Contexts-1:0] dead,
    input  logic [           Contexts-1:0] run_set,
    input  logic [           Contexts-1:0] wake,
    input  logic [  Contexts*AxiAddrW-1:0] ring_cmdptr,
    input  logic [  Contexts*AxiAddrW-1:0] image_cmdptr,
    input  logic [  Contexts*AxiAddrW-1:0] filter_cmdptr,
    input  logic [  Contexts*AxiAddrW-1:0] window_base,
    input  logic [  Contexts*AxiAddrW-1:0] window_limit,
    input  logic [  Contexts*AxiAddrW-1:0] save_base,
    input  logic [    Contexts*LimitW-1:0] read_limit,
    input  logic [    Contexts*LimitW-1:0] write_limit,
    input  logic [Contexts*RingCountW-1:0] ring_frames,
    input  logic [  Contexts*GridDimW-1:0] grid_cols,
    input  logic [  Contexts*GridDimW-1:0] grid_rows,
    output logic [           Contexts-1:0] frames_written,
    output logic [           Contexts-1:0] frames_dropped,
    output logic [           Contexts-1:0] images_written,
    output logic [           Contexts-1:0] images_dropped,
    output logic [           Contexts-1:0] velocities_skipped,
    output logic [           Contexts-1:0] blocks_written,
    output logic [           Contexts-1:0] blocks_dropped,
    output logic [           Contexts-1:0] irq_image_done,
    output logic [           Contexts-1:0] irq_frame_dropped,
    output logic [           Contexts-1:0] irq_image_dropped,
    output logic [           Contexts-1:0] irq_filter_done,
    output logic [           Contexts-1:0] irq_block_dropped,
    output logic [           Contexts-1:0] irq_velocity_skipped,
    output logic [           Contexts-1:0] irq_record_skipped,
    output logic [           Contexts-1:0] busy,
    output logic [  Contexts*AxiAddrW-1:0] ring_cmdptr_rb,
    output logic [  Contexts*AxiAddrW-1:0] image_cmdptr_rb,
    output logic [  Contexts*AxiAddrW-1:0] filter_cmdptr_rb
);

  // the clock reaches the block only after the first reset edge, so that no edge samples random state
  logic clock_enable;
  logic block_clk;

  initial clock_enable = 1'b0;

  always @(negedge rst_n) begin
    clock_enable <= 1'b1;
  end

  assign block_clk = clk && clock_enable;

  axi_req_t m_axi_req;
  axi_rsp_t m_axi_rsp;
  tile_req_t tile_req;
  tile_rsp_t tile_rsp;
  frame_event_t frame_event;
  ring_release_t ring_release;
  event_e kill_code;
  logic [AxiAddrW-1:0] ring_cmdptr_array[Contexts];
  logic [AxiAddrW-1:0] image_cmdptr_array[Contexts];
  logic [AxiAddrW-1:0] filter_cmdptr_array[Contexts];
  logic [AxiAddrW-1:0] window_base_array[Contexts];
  logic [AxiAddrW-1:0] window_limit_array[Contexts];
  logic [AxiAddrW-1:0] save_base_array[Contexts];
  logic [LimitW-1:0] read_limit_array[Contexts];
  logic [LimitW-1:0] write_limit_array[Contexts];
  logic [RingCountW-1:0] ring_frames_array[Contexts];
  logic [GridDimW-1:0] grid_cols_array[Contexts];
  logic [GridDimW-1:0] grid_rows_array[Contexts];
  logic [AxiAddrW-1:0] ring_cmdptr_rb_array[Contexts];
  logic [AxiAddrW-1:0] image_cmdptr_rb_array[Contexts];
  logic [AxiAddrW-1:0] filter_cmdptr_rb_array[Contexts];

  for (genvar c = 0; c < Contexts; c++) begin : g_context
    assign ring_cmdptr_array[c] = ring_cmdptr[c*AxiAddrW+:AxiAddrW];
    assign image_cmdptr_array[c] = image_cmdptr[c*AxiAddrW+:AxiAddrW];
    assign filter_cmdptr_array[c] = filter_cmdptr[c*AxiAddrW+:AxiAddrW];
    assign window_base_array[c] = window_base[c*AxiAddrW+:AxiAddrW];
    assign window_limit_array[c] = window_limit[c*AxiAddrW+:AxiAddrW];
    assign save_base_array[c] = save_base[c*AxiAddrW+:AxiAddrW];
    assign read_limit_array[c] = read_limit[c*LimitW+:LimitW];
    assign write_limit_array[c] = write_limit[c*LimitW+:LimitW];
    assign ring_frames_array[c] = ring_frames[c*RingCountW+:RingCountW];
    assign grid_cols_array[c] = grid_cols[c*GridDimW+:GridDimW];
    assign grid_rows_array[c] = grid_rows[c*GridDimW+:GridDimW];
    assign ring_cmdptr_rb[c*AxiAddrW+:AxiAddrW] = ring_cmdptr_rb_array[c];
    assign image_cmdptr_rb[c*AxiAddrW+:AxiAddrW] = image_cmdptr_rb_array[c];
    assign filter_cmdptr_rb[c*AxiAddrW+:AxiAddrW] = filter_cmdptr_rb_array[c];
  end

  assign tile_req = '{
          restore: tile_restore,
          ctx: tile_ctx,
          tag: tile_tag,
          ring_index: tile_ring_index,
          row: tile_row,
          tile: tile_index
      };
  assign tile_rsp_tag = tile_rsp.tag;
  assign tile_rsp_row = tile_rsp.row;
  assign tile_rsp_beat = tile_rsp.beat;
  assign tile_rsp_flushed = tile_rsp.flushed;
  assign tile_rsp_data = tile_rsp.data;
  assign frame_event_ctx = frame_event.ctx;
  assign frame_event_index = frame_event.ring_index;
  assign ring_release_ctx = ring_release.ctx;
  assign ring_release_count = ring_release.count;
  assign kill_event = kill_code;

  assign m_axi_awid = m_axi_req.aw.id;
  assign m_axi_awaddr = m_axi_req.aw.addr;
  assign m_axi_awlen = m_axi_req.aw.len;
  assign m_axi_awsize = m_axi_req.aw.size;
  assign m_axi_awburst = m_axi_req.aw.burst;
  assign m_axi_awcache = m_axi_req.aw.cache;
  assign m_axi_awprot = m_axi_req.aw.prot;
  assign m_axi_awvalid = m_axi_req.aw_valid;
  assign m_axi_wdata = m_axi_req.w.data;
  assign m_axi_wstrb = m_axi_req.w.strb;
  assign m_axi_wlast = m_axi_req.w.last;
  assign m_axi_wvalid = m_axi_req.w_valid;
  assign m_axi_bready = m_axi_req.b_ready;
  assign m_axi_arid = m_axi_req.ar.id;
  assign m_axi_araddr = m_axi_req.ar.addr;
  assign m_axi_arlen = m_axi_req.ar.len;
  assign m_axi_arsize = m_axi_req.ar.size;
  assign m_axi_arburst = m_axi_req.ar.burst;
  assign m_axi_arcache = m_axi_req.ar.cache;
  assign m_axi_arprot = m_axi_req.ar.prot;
  assign m_axi_arvalid = m_axi_req.ar_valid;
  assign m_axi_rready = m_axi_req.r_ready;

  always_comb begin
    m_axi_rsp = '0;
    m_axi_rsp.aw_ready = m_axi_awready;
    m_axi_rsp.w_ready = m_axi_wready;
    m_axi_rsp.b = '{id: m_axi_bid, resp: m_axi_bresp};
    m_axi_rsp.b_valid = m_axi_bvalid;
    m_axi_rsp.ar_ready = m_axi_arready;
    m_axi_rsp.r = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};
    m_axi_rsp.r_valid = m_axi_rvalid;
  end

  ysr_dma #(
      .Cfg(YsrDefaultCfg)
  ) u_dma (
      .clk(block_clk),
      .rst_n(rst_n),
      .m_axi_req(m_axi_req),
      .m_axi_rsp(m_axi_rsp),
      .frame_valid(frame_valid),
      .frame_ready(frame_ready),
      .frame_beat('{ctx: frame_ctx, data: frame_data, last: frame_last, drop: frame_drop}),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(
      '{ctx: image_ctx, data: image_data, record: image_record, velocity: image_velocity, last: image_last}
      ),
      .image_start_valid(image_start_valid),
      .image_start_ctx(image_start_ctx),
      .image_start_velocity(image_start_velocity),
      .image_start_record(image_start_record),
      .image_start_record_beats(image_start_record_beats),
      .image_abort_valid(image_abort_valid),
      .image_abort_ctx(image_abort_ctx),
      .filt_valid(filt_valid),
      .filt_ready(filt_ready),
      .filt_beat(
      '{ctx: filt_ctx, data: filt_data, block_last: filt_block_last, last: filt_last}
      ),
      .filt_start_valid(filt_start_valid),
      .filt_start_ctx(filt_start_ctx),
      .filt_start_frames(filt_start_frames),
      .filt_abort_valid(filt_abort_valid),
      .filt_abort_ctx(filt_abort_ctx),
      .save_start_valid(save_start_valid),
      .save_start_ctx(save_start_ctx),
      .save_valid(save_valid),
      .save_ready(save_ready),
      .save_beat('{ctx: save_ctx, data: save_data, last: save_last}),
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
      .kill_event(kill_code),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .wake(wake),
      .ring_cmdptr(ring_cmdptr_array),
      .image_cmdptr(image_cmdptr_array),
      .filter_cmdptr(filter_cmdptr_array),
      .window_base(window_base_array),
      .window_limit(window_limit_array),
      .save_base(save_base_array),
      .read_limit(read_limit_array),
      .write_limit(write_limit_array),
      .ring_frames(ring_frames_array),
      .grid_cols(grid_cols_array),
      .grid_rows(grid_rows_array),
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
      .ring_cmdptr_rb(ring_cmdptr_rb_array),
      .image_cmdptr_rb(image_cmdptr_rb_array),
      .filter_cmdptr_rb(filter_cmdptr_rb_array)
  );

endmodule
