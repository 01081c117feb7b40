module ysr_top
  import ysr_pkg::*;
  import ysr_regs_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg,
    parameter type axi_req_t = ysr_pkg::axi_req_t,
    parameter type axi_rsp_t = ysr_pkg::axi_rsp_t,
    parameter type axil_req_t = ysr_pkg::axil_req_t,
    parameter type axil_rsp_t = ysr_pkg::axil_rsp_t,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Lanes = Cfg.num_channels,
    localparam int unsigned Slots = Cfg.rf_slots
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 irq,

    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    output logic [          1:0] s_axil_bresp,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,

    input  logic [AxiDataW-1:0] s_axis_rf_tdata,
    input  logic [ RfUserW-1:0] s_axis_rf_tuser,
    input  logic                s_axis_rf_tlast,
    input  logic                s_axis_rf_tvalid,
    output logic                s_axis_rf_tready,

    output logic               fire_valid,
    input  logic               fire_ready,
    output logic [ CtxW-1:0]   fire_ctx,
    output logic [AngleW-1:0]  fire_angle,

    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned BusyPorts = 5;

  // most groups of one context between the token queue and the frame stream: the waiting and the walked token
  // of the delay generator, one group per stage of the tag pipeline (the delay generator's output and the
  // datapath are each at most BfPipeMax deep, and the compound stages follow), both accumulator buffers, and
  // one-tile frames filling the output FIFO
  localparam int unsigned WalkGroups = 2;
  localparam int unsigned CompoundStages = 6;
  localparam int unsigned AccumulatorGroups = 2;
  localparam int unsigned FifoGroups = Cfg.out_fifo_depth / TileBeats;
  localparam int unsigned GroupsInFlightMax = WalkGroups + 2 * BfPipeMax + CompoundStages + AccumulatorGroups +
      FifoGroups;
  localparam int unsigned GroupCountW = $clog2(GroupsInFlightMax + 1);
  localparam int unsigned HalfAddrW = $clog2(Cfg.num_samples / 2);

  logic rst_n_sync;

  ysr_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (rst_n_sync)
  );

  // bus structs
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  assign axil_req = '{
          aw_addr: s_axil_awaddr,
          aw_prot: s_axil_awprot,
          aw_valid: s_axil_awvalid,
          w_data: s_axil_wdata,
          w_strb: s_axil_wstrb,
          w_valid: s_axil_wvalid,
          b_ready: s_axil_bready,
          ar_addr: s_axil_araddr,
          ar_prot: s_axil_arprot,
          ar_valid: s_axil_arvalid,
          r_ready: s_axil_rready
      };

  assign s_axil_awready = axil_rsp.aw_ready;
  assign s_axil_wready = axil_rsp.w_ready;
  assign s_axil_bresp = axil_rsp.b_resp;
  assign s_axil_bvalid = axil_rsp.b_valid;
  assign s_axil_arready = axil_rsp.ar_ready;
  assign s_axil_rdata = axil_rsp.r_data;
  assign s_axil_rresp = axil_rsp.r_resp;
  assign s_axil_rvalid = axil_rsp.r_valid;

  assign m_axi_awid = axi_req.aw.id;
  assign m_axi_awaddr = axi_req.aw.addr;
  assign m_axi_awlen = axi_req.aw.len;
  assign m_axi_awsize = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot = axi_req.aw.prot;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata = axi_req.w.data;
  assign m_axi_wstrb = axi_req.w.strb;
  assign m_axi_wlast = axi_req.w.last;
  assign m_axi_wvalid = axi_req.w_valid;
  assign m_axi_bready = axi_req.b_ready;
  assign m_axi_arid = axi_req.ar.id;
  assign m_axi_araddr = axi_req.ar.addr;
  assign m_axi_arlen = axi_req.ar.len;
  assign m_axi_arsize = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot = axi_req.ar.prot;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready = axi_req.r_ready;

  assign axi_rsp = '{
          aw_ready: m_axi_awready,
          w_ready: m_axi_wready,
          b: '{id: m_axi_bid, resp: m_axi_bresp},
          b_valid: m_axi_bvalid,
          ar_ready: m_axi_arready,
          r: '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast},
          r_valid: m_axi_rvalid
      };

  // register block outputs
  logic [Contexts-1:0] run;
  logic [Contexts-1:0] dead;
  logic [Contexts-1:0] active;
  logic [Contexts-1:0] run_set;
  logic [Contexts-1:0] run_clear;
  logic [Contexts-1:0] wake;
  acq_cfg_t acq_cfg[Contexts];
  acq_cfg_t [Contexts-1:0] acq_cfg_packed;
  logic [WeightW-1:0] weight_acq[Contexts];
  logic [Contexts-1:0][WeightW-1:0] weight_acq_packed;
  logic [WeightW-1:0] weight_svd[Contexts];
  logic [23:0] quantum;
  logic [23:0] fire_timeout;
  logic [31:0] ring_cmdptr[Contexts];
  logic [31:0] image_cmdptr[Contexts];
  logic [31:0] filter_cmdptr[Contexts];
  logic [31:0] window_base[Contexts];
  logic [31:0] window_limit[Contexts];
  logic [4:0] bus_reads[Contexts];
  logic [4:0] bus_writes[Contexts];
  logic [RingCountW-1:0] ring_frames[Contexts];
  logic [Contexts-1:0][RingCountW-1:0] ring_frames_packed;
  logic [31:0] dma_ring_cmdptr[Contexts];
  logic [31:0] dma_image_cmdptr[Contexts];
  logic [31:0] dma_filter_cmdptr[Contexts];
  filter_cfg_t filter_cfg[Contexts];
  ysr_svd_pkg::adapt_cfg_t adapt_cfg[Contexts];
  logic [FrameCountW-1:0] cutoff_chosen_lo;
  logic [FrameCountW-1:0] cutoff_chosen_hi;
  logic [FrameCountW-1:0] svd_frames[Contexts];
  logic [FrameCountW-1:0] svd_hop[Contexts];
  logic [FrameCountW-1:0] svd_cut_lo[Contexts];
  logic [FrameCountW-1:0] svd_cut_hi[Contexts];
  logic [31:0] jacobi_threshold[Contexts];
  logic [31:0] jacobi_tolerance[Contexts];
  logic [4:0] jacobi_sweeps[Contexts];
  ysr_svd_pkg::svd_cfg_t svd_cfg[Contexts];
  logic [GridDimW-1:0] grid_cols[Contexts];
  logic [GridDimW-1:0] grid_rows[Contexts];

  // unit status into the register block
  logic [Contexts-1:0][GroupCountW-1:0] acq_groups;
  logic [Contexts-1:0] acq_busy;
  logic [Contexts-1:0] group_opened;
  logic [Contexts-1:0] frame_closed;
  logic [Contexts-1:0] group_released;
  logic [Contexts-1:0][1:0] closed_backlog;
  logic [BusyPorts-1:0][Contexts-1:0] unit_busy;
  logic [Contexts-1:0][CountPulses-1:0] count_inc;
  logic [Contexts-1:0][CauseW-1:0] cause_set;
  logic counter_clear;
  logic [31:0] group_wait_max[Contexts];
  logic bf_busy_inc;
  logic svd_busy_inc;

  // table port
  logic tbl_rd_valid;
  ctx_t tbl_rd_ctx;
  logic tbl_rd_is_window;
  logic [WindowW-1:0] tbl_rd_index;
  angle_entry_t tbl_rd_angle;
  logic [ApodW-1:0] tbl_rd_window;

  // acquisition path
  logic fire_grant_valid;
  fire_grant_t fire_grant;
  logic issue_valid;
  logic issue_ready;
  issue_t issue;
  logic [Slots-1:0] ingress_slot_release;
  logic bf_slot_release_valid;
  slot_t bf_slot_release_slot;
  logic [2:0] ring_release_valid;
  ring_release_t [2:0] ring_release;
  logic served_valid;
  ctx_t served_ctx;
  logic [PixelCountW-1:0] served_pixels;
  logic [Contexts-1:0][31:0] wait_max;
  logic [Contexts-1:0] sched_busy;

  logic rf_wr_valid;
  slot_t rf_wr_slot;
  logic [$clog2(Lanes/BeatChannels)-1:0] rf_wr_group;
  logic [SampleW-1:0] rf_wr_sample;
  logic [AxiDataW-1:0] rf_wr_data;
  logic token_valid;
  logic token_ready;
  token_t token;
  logic [Contexts-1:0][1:0] discard_count;
  logic [Contexts-1:0][1:0] lost_count;
  logic [Contexts-1:0] ingress_busy;

  logic pixel_hold;
  logic rf_rd_valid;
  slot_t rf_rd_slot;
  logic [Lanes-1:0][HalfAddrW-1:0] rf_rd_even_addr;
  logic [Lanes-1:0][HalfAddrW-1:0] rf_rd_odd_addr;
  iq16_t [Lanes-1:0] rf_rd_even;
  iq16_t [Lanes-1:0] rf_rd_odd;
  lane_ctl_t [Lanes-1:0] lane_ctl;
  logic tag_valid;
  pixel_tag_t tag;

  logic pixel_valid;
  pixel_tag_t pixel_tag;
  iq_tree_t pixel_sum;

  logic frame_valid;
  logic frame_ready;
  frame_beat_t frame_beat;

  // DMA and SVD
  logic image_valid;
  logic image_ready;
  image_beat_t image_beat;
  logic image_start_valid;
  ctx_t image_start_ctx;
  logic [ysr_svd_pkg::FrameNumberW-1:0] image_start_frame;
  logic image_abort_valid;
  ctx_t image_abort_ctx;
  logic image_start_velocity;
  logic image_start_record;
  logic [RecordBeatsW-1:0] image_start_record_beats;
  logic filt_valid;
  logic filt_ready;
  filt_beat_t filt_beat;
  logic filt_start_valid;
  ctx_t filt_start_ctx;
  logic [FrameCountW-1:0] filt_start_frames;
  logic filt_abort_valid;
  ctx_t filt_abort_ctx;
  logic tile_req_valid;
  logic tile_req_ready;
  tile_req_t tile_req;
  logic tile_rsp_valid;
  tile_rsp_t tile_rsp;
  logic frame_event_valid;
  frame_event_t frame_event;
  logic kill_valid;
  ctx_t kill_ctx;
  event_e kill_event;
  logic [Contexts-1:0] frames_written;
  logic [Contexts-1:0] frames_dropped;
  logic [Contexts-1:0] images_written;
  logic [Contexts-1:0] images_dropped;
  logic [Contexts-1:0] irq_image_done;
  logic [Contexts-1:0] irq_frame_dropped;
  logic [Contexts-1:0] irq_image_dropped;
  logic [Contexts-1:0] blocks_written;
  logic [Contexts-1:0] blocks_dropped;
  logic [Contexts-1:0] velocities_skipped;
  logic [Contexts-1:0] irq_filter_done;
  logic [Contexts-1:0] irq_block_dropped;
  logic [Contexts-1:0] irq_velocity_skipped;
  logic [Contexts-1:0] irq_record_skipped;
  logic [Contexts-1:0] dma_busy;

  logic result_valid;
  ctx_t result_ctx;
  logic [4:0] result_sweeps;
  logic [Fp32W-1:0] result_offdiag;
  logic [Contexts-1:0] svd_busy;
  logic svd_engine_busy;
  logic [Contexts-1:0] svd_cycle_served;
  logic [Contexts-1:0] svd_job_completed;

  // preemption
  logic preempt_enable;
  logic [23:0] preempt_slack;
  logic [Contexts-1:0] preemptible;
  logic [31:0] save_base[Contexts];
  logic [Contexts-1:0] suspended;
  logic [Contexts-1:0] job_suspended;
  logic [Contexts-1:0] job_resumed;
  logic [Contexts-1:0] save_cut_count;
  logic save_start_valid;
  ctx_t save_start_ctx;
  logic save_valid;
  logic save_ready;
  save_beat_t save_beat;
  logic save_abort_valid;
  ctx_t save_abort_ctx;
  logic save_issued_valid;
  ctx_t save_issued_ctx;
  logic save_cut_valid;
  ctx_t save_cut_ctx;
  logic save_done_valid;
  ctx_t save_done_ctx;
  logic header_kill_valid;
  ctx_t header_kill_ctx;

  // per-context views
  for (genvar c = 0; c < Contexts; c++) begin : g_context
    assign acq_cfg_packed[c] = acq_cfg[c];
    assign weight_acq_packed[c] = weight_acq[c];
    assign ring_frames_packed[c] = ring_frames[c];
    assign group_wait_max[c] = wait_max[c];
    assign grid_cols[c] = acq_cfg[c].cols;
    assign grid_rows[c] = acq_cfg[c].rows;
    assign svd_cfg[c] = '{
            frames: svd_frames[c],
            hop: svd_hop[c],
            lo: svd_cut_lo[c],
            hi: svd_cut_hi[c],
            threshold: jacobi_threshold[c],
            tolerance: jacobi_tolerance[c],
            sweeps: jacobi_sweeps[c]
        };
  end

  ysr_regs #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .BusyPorts (BusyPorts),
      .KillPorts (1)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .axil_req           (axil_req),
      .axil_rsp           (axil_rsp),
      .irq                (irq),
      .run                (run),
      .dead               (dead),
      .active             (active),
      .run_set            (run_set),
      .run_clear          (run_clear),
      .wake               (wake),
      .unit_busy          (unit_busy),
      .kill_valid         (kill_valid),
      .kill_ctx           ('{kill_ctx}),
      .kill_event         ('{kill_event}),
      .acq_cfg            (acq_cfg),
      .weight_acq         (weight_acq),
      .weight_svd         (weight_svd),
      .quantum            (quantum),
      .fire_timeout       (fire_timeout),
      .ring_cmdptr        (ring_cmdptr),
      .image_cmdptr       (image_cmdptr),
      .filter_cmdptr      (filter_cmdptr),
      .window_base        (window_base),
      .window_limit       (window_limit),
      .bus_reads          (bus_reads),
      .bus_writes         (bus_writes),
      .ring_frames        (ring_frames),
      .dma_ring_cmdptr    (dma_ring_cmdptr),
      .dma_image_cmdptr   (dma_image_cmdptr),
      .dma_filter_cmdptr  (dma_filter_cmdptr),
      .svd_frames         (svd_frames),
      .svd_hop            (svd_hop),
      .svd_cut_lo         (svd_cut_lo),
      .svd_cut_hi         (svd_cut_hi),
      .jacobi_threshold   (jacobi_threshold),
      .jacobi_tolerance   (jacobi_tolerance),
      .jacobi_sweeps      (jacobi_sweeps),
      .filter_cfg         (filter_cfg),
      .adapt_cfg          (adapt_cfg),
      .cutoff_chosen_valid(svd_job_completed),
      .cutoff_chosen_lo   (cutoff_chosen_lo),
      .cutoff_chosen_hi   (cutoff_chosen_hi),
      .jacobi_done_valid  (result_valid),
      .jacobi_done_ctx    (result_ctx),
      .jacobi_done_sweeps (result_sweeps),
      .jacobi_done_offdiag(result_offdiag),
      .preempt_enable     (preempt_enable),
      .preempt_slack      (preempt_slack),
      .preemptible        (preemptible),
      .save_base          (save_base),
      .suspended          (suspended),
      .job_suspended      (job_suspended),
      .job_resumed        (job_resumed),
      .save_cut_count     (save_cut_count),
      .count_inc          (count_inc),
      .counter_clear_pulse(counter_clear),
      .served_valid       (served_valid),
      .served_ctx         (served_ctx),
      .served_pixels      (served_pixels),
      .group_wait_max     (group_wait_max),
      .bf_busy_inc        (bf_busy_inc),
      .svd_busy_inc       (svd_busy_inc),
      .cause_set          (cause_set),
      .irq_record_skipped (irq_record_skipped),
      .tbl_rd_valid       (tbl_rd_valid),
      .tbl_rd_ctx         (tbl_rd_ctx),
      .tbl_rd_is_window   (tbl_rd_is_window),
      .tbl_rd_index       (tbl_rd_index),
      .tbl_rd_angle       (tbl_rd_angle),
      .tbl_rd_window      (tbl_rd_window)
  );

  assign unit_busy = {acq_busy, svd_busy, dma_busy, ingress_busy, sched_busy};

  ysr_fire_sched #(
      .Cfg(Cfg)
  ) u_fire_sched (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .run                  (run),
      .dead                 (dead),
      .run_set              (run_set),
      .acq_cfg              (acq_cfg_packed),
      .weight               (weight_acq_packed),
      .quantum              (quantum),
      .ring_frames          (ring_frames_packed),
      .counter_clear        (counter_clear),
      .fire_valid           (fire_grant_valid),
      .fire_ready           (fire_ready),
      .fire                 (fire_grant),
      .issue_valid          (issue_valid),
      .issue_ready          (issue_ready),
      .issue                (issue),
      .ingress_slot_release (ingress_slot_release),
      .bf_slot_release_valid(bf_slot_release_valid),
      .bf_slot_release_slot (bf_slot_release_slot),
      .ring_release_valid   (ring_release_valid),
      .ring_release         (ring_release),
      .served_valid         (served_valid),
      .served_ctx           (served_ctx),
      .served_pixels        (served_pixels),
      .wait_max             (wait_max),
      .busy                 (sched_busy)
  );

  assign fire_valid = fire_grant_valid;
  assign fire_ctx = fire_grant.ctx;
  assign fire_angle = fire_grant.angle;

  ysr_rf_ingress #(
      .Cfg(Cfg)
  ) u_rf_ingress (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .acq_cfg      (acq_cfg_packed),
      .dead         (dead),
      .fire_timeout (fire_timeout),
      .s_axis_tdata (s_axis_rf_tdata),
      .s_axis_tuser (s_axis_rf_tuser),
      .s_axis_tlast (s_axis_rf_tlast),
      .s_axis_tvalid(s_axis_rf_tvalid),
      .s_axis_tready(s_axis_rf_tready),
      .issue_valid  (issue_valid),
      .issue_ready  (issue_ready),
      .issue        (issue),
      .wr_valid     (rf_wr_valid),
      .wr_slot      (rf_wr_slot),
      .wr_group     (rf_wr_group),
      .wr_sample    (rf_wr_sample),
      .wr_data      (rf_wr_data),
      .token_valid  (token_valid),
      .token_ready  (token_ready),
      .token        (token),
      .slot_release (ingress_slot_release),
      .discard_count(discard_count),
      .lost_count   (lost_count),
      .busy         (ingress_busy)
  );

  ysr_rf_store #(
      .Cfg(Cfg)
  ) u_rf_store (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .wr_valid    (rf_wr_valid),
      .wr_slot     (rf_wr_slot),
      .wr_group    (rf_wr_group),
      .wr_sample   (rf_wr_sample),
      .wr_data     (rf_wr_data),
      .rd_valid    (rf_rd_valid),
      .rd_slot     (rf_rd_slot),
      .rd_even_addr(rf_rd_even_addr),
      .rd_odd_addr (rf_rd_odd_addr),
      .rd_even     (rf_rd_even),
      .rd_odd      (rf_rd_odd)
  );

  ysr_delay_gen #(
      .Cfg(Cfg)
  ) u_delay_gen (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .token_valid       (token_valid),
      .token_ready       (token_ready),
      .token             (token),
      .acq_cfg           (acq_cfg),
      .tbl_rd_valid      (tbl_rd_valid),
      .tbl_rd_ctx        (tbl_rd_ctx),
      .tbl_rd_is_window  (tbl_rd_is_window),
      .tbl_rd_index      (tbl_rd_index),
      .tbl_rd_angle      (tbl_rd_angle),
      .tbl_rd_window     (tbl_rd_window),
      .pixel_hold        (pixel_hold),
      .rd_valid          (rf_rd_valid),
      .rd_slot           (rf_rd_slot),
      .rd_even_addr      (rf_rd_even_addr),
      .rd_odd_addr       (rf_rd_odd_addr),
      .lane_ctl          (lane_ctl),
      .tag_valid         (tag_valid),
      .tag               (tag),
      .slot_release_valid(bf_slot_release_valid),
      .slot_release_slot (bf_slot_release_slot)
  );

  ysr_bf_datapath #(
      .Cfg(Cfg)
  ) u_bf_datapath (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .tag_valid(tag_valid),
      .tag      (tag),
      .lane_ctl (lane_ctl),
      .rd_even  (rf_rd_even),
      .rd_odd   (rf_rd_odd),
      .out_valid(pixel_valid),
      .out_tag  (pixel_tag),
      .out_sum  (pixel_sum)
  );

  ysr_compound #(
      .Cfg(Cfg)
  ) u_compound (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .in_valid          (pixel_valid),
      .in_tag            (pixel_tag),
      .in_sum            (pixel_sum),
      .acq_cfg           (acq_cfg_packed),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame             (frame_beat),
      .pixel_hold        (pixel_hold),
      .ring_release_valid(ring_release_valid[0]),
      .ring_release      (ring_release[0])
  );

  ysr_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .m_axi_req         (axi_req),
      .m_axi_rsp         (axi_rsp),
      .frame_valid       (frame_valid),
      .frame_ready       (frame_ready),
      .frame_beat        (frame_beat),
      .image_valid       (image_valid),
      .image_ready       (image_ready),
      .image_beat        (image_beat),
      .image_start_valid (image_start_valid),
      .image_start_ctx   (image_start_ctx),
      .image_abort_valid (image_abort_valid),
      .image_abort_ctx   (image_abort_ctx),
      .image_start_velocity(image_start_velocity),
      .image_start_record(image_start_record),
      .image_start_record_beats(image_start_record_beats),
      .filt_valid        (filt_valid),
      .filt_ready        (filt_ready),
      .filt_beat         (filt_beat),
      .filt_start_valid  (filt_start_valid),
      .filt_start_ctx    (filt_start_ctx),
      .filt_start_frames (filt_start_frames),
      .filt_abort_valid  (filt_abort_valid),
      .filt_abort_ctx    (filt_abort_ctx),
      .save_start_valid  (save_start_valid),
      .save_start_ctx    (save_start_ctx),
      .save_valid        (save_valid),
      .save_ready        (save_ready),
      .save_beat         (save_beat),
      .save_abort_valid  (save_abort_valid),
      .save_abort_ctx    (save_abort_ctx),
      .save_issued_valid (save_issued_valid),
      .save_issued_ctx   (save_issued_ctx),
      .save_cut_valid    (save_cut_valid),
      .save_cut_ctx      (save_cut_ctx),
      .save_done_valid   (save_done_valid),
      .save_done_ctx     (save_done_ctx),
      .header_kill_valid (header_kill_valid),
      .header_kill_ctx   (header_kill_ctx),
      .save_base         (save_base),
      .tile_req_valid    (tile_req_valid),
      .tile_req_ready    (tile_req_ready),
      .tile_req          (tile_req),
      .tile_rsp_valid    (tile_rsp_valid),
      .tile_rsp          (tile_rsp),
      .frame_event_valid (frame_event_valid),
      .frame_event       (frame_event),
      .ring_release_valid(ring_release_valid[1]),
      .ring_release      (ring_release[1]),
      .kill_valid        (kill_valid),
      .kill_ctx          (kill_ctx),
      .kill_event        (kill_event),
      .run               (run),
      .dead              (dead),
      .run_set           (run_set),
      .wake              (wake),
      .ring_cmdptr       (ring_cmdptr),
      .image_cmdptr      (image_cmdptr),
      .filter_cmdptr     (filter_cmdptr),
      .window_base       (window_base),
      .window_limit      (window_limit),
      .read_limit        (bus_reads),
      .write_limit       (bus_writes),
      .ring_frames       (ring_frames),
      .grid_cols         (grid_cols),
      .grid_rows         (grid_rows),
      .frames_written    (frames_written),
      .frames_dropped    (frames_dropped),
      .images_written    (images_written),
      .images_dropped    (images_dropped),
      .irq_image_done    (irq_image_done),
      .irq_frame_dropped (irq_frame_dropped),
      .irq_image_dropped (irq_image_dropped),
      .blocks_written    (blocks_written),
      .blocks_dropped    (blocks_dropped),
      .velocities_skipped(velocities_skipped),
      .irq_filter_done   (irq_filter_done),
      .irq_block_dropped (irq_block_dropped),
      .irq_velocity_skipped(irq_velocity_skipped),
      .irq_record_skipped(irq_record_skipped),
      .busy              (dma_busy),
      .ring_cmdptr_rb    (dma_ring_cmdptr),
      .image_cmdptr_rb   (dma_image_cmdptr),
      .filter_cmdptr_rb  (dma_filter_cmdptr)
  );

  ysr_svd #(
      .Cfg(Cfg)
  ) u_svd (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .run              (run),
      .dead             (dead),
      .run_set          (run_set),
      .run_clear        (run_clear),
      .svd_cfg          (svd_cfg),
      .acq_cfg          (acq_cfg),
      .weight           (weight_svd),
      .filter_cfg       (filter_cfg),
      .adapt_cfg        (adapt_cfg),
      .ring_frames      (ring_frames),
      .kill_valid       (kill_valid),
      .kill_ctx         (kill_ctx),
      .kill_event       (kill_event),
      .preempt_enable   (preempt_enable),
      .preempt_slack    (preempt_slack),
      .preemptible      (preemptible),
      .suspended        (suspended),
      .job_suspended    (job_suspended),
      .job_resumed      (job_resumed),
      .save_cut_count   (save_cut_count),
      .frame_valid      (frame_event_valid),
      .frame_event      (frame_event),
      .release_valid    (ring_release_valid[2]),
      .release_data     (ring_release[2]),
      .tile_req_valid   (tile_req_valid),
      .tile_req_ready   (tile_req_ready),
      .tile_req         (tile_req),
      .tile_rsp_valid   (tile_rsp_valid),
      .tile_rsp         (tile_rsp),
      .image_valid      (image_valid),
      .image_ready      (image_ready),
      .image_beat       (image_beat),
      .image_start_valid(image_start_valid),
      .image_start_ctx  (image_start_ctx),
      .image_start_frame(image_start_frame),
      .image_start_velocity(image_start_velocity),
      .image_start_record(image_start_record),
      .image_start_record_beats(image_start_record_beats),
      .image_abort_valid(image_abort_valid),
      .image_abort_ctx  (image_abort_ctx),
      .filt_valid       (filt_valid),
      .filt_ready       (filt_ready),
      .filt_beat        (filt_beat),
      .filt_start_valid (filt_start_valid),
      .filt_start_ctx   (filt_start_ctx),
      .filt_start_frames(filt_start_frames),
      .filt_abort_valid (filt_abort_valid),
      .filt_abort_ctx   (filt_abort_ctx),
      .save_start_valid (save_start_valid),
      .save_start_ctx   (save_start_ctx),
      .save_valid       (save_valid),
      .save_ready       (save_ready),
      .save_beat        (save_beat),
      .save_abort_valid (save_abort_valid),
      .save_abort_ctx   (save_abort_ctx),
      .save_issued_valid(save_issued_valid),
      .save_issued_ctx  (save_issued_ctx),
      .save_cut_valid   (save_cut_valid),
      .save_cut_ctx     (save_cut_ctx),
      .save_done_valid  (save_done_valid),
      .save_done_ctx    (save_done_ctx),
      .header_kill_valid(header_kill_valid),
      .header_kill_ctx  (header_kill_ctx),
      .result_valid     (result_valid),
      .result_ctx       (result_ctx),
      .result_sweeps    (result_sweeps),
      .result_offdiag   (result_offdiag),
      .busy             (svd_busy),
      .engine_busy      (svd_engine_busy),
      .cycle_served     (svd_cycle_served),
      .job_completed    (svd_job_completed),
      .chosen_lo        (cutoff_chosen_lo),
      .chosen_hi        (cutoff_chosen_hi)
  );

  // groups between the token queue and the end of their compound frame, so that ACTIVE holds while the delay
  // generator, the datapath and the compound accumulator still carry a context's work
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      group_opened[c] = token_valid && token_ready && token.first && token.ctx == ctx_t'(c);
      frame_closed[c] = frame_valid && frame_ready && frame_beat.last && frame_beat.ctx == ctx_t'(c);
      group_released[c] = ring_release_valid[0] && ring_release[0].ctx == ctx_t'(c);
      acq_busy[c] = acq_groups[c] != '0 || (token_valid && token.ctx == ctx_t'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      acq_groups <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        acq_groups[c] <= acq_groups[c] + GroupCountW'(group_opened[c]) - GroupCountW'(frame_closed[c])
            - GroupCountW'(group_released[c]);
      end
    end
  end

  // ingress events may come two at a time; a small backlog per context feeds the one-bit counter inputs
  // bounds from the design chapter on the RF ingress: two discards, and one lost firing per slot
  localparam int unsigned DiscardBacklogMax = 2;
  localparam int unsigned LostBacklogMax = Slots;
  // a frame's last beat and a broken group's release can close two groups of one context in one cycle
  localparam int unsigned ClosedBacklogMax = 2;

  logic [Contexts-1:0][2:0] discard_backlog;
  logic [Contexts-1:0][2:0] lost_backlog;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      discard_backlog <= '0;
      lost_backlog <= '0;
      closed_backlog <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        discard_backlog[c] <= discard_backlog[c] + 3'(discard_count[c]) - 3'(discard_backlog[c] != '0);
        lost_backlog[c] <= lost_backlog[c] + 3'(lost_count[c]) - 3'(lost_backlog[c] != '0);
        closed_backlog[c] <= closed_backlog[c] + 2'(frame_closed[c]) + 2'(group_released[c])
            - 2'(closed_backlog[c] != '0);
      end
    end
  end

  // counters and causes
  always_comb begin
    count_inc = '0;
    cause_set = '0;
    for (int c = 0; c < Contexts; c++) begin
      count_inc[c][CountFramesWritten] = frames_written[c];
      count_inc[c][CountFramesDropped] = frames_dropped[c];
      count_inc[c][CountImagesWritten] = images_written[c];
      count_inc[c][CountImagesDropped] = images_dropped[c];
      count_inc[c][CountPacketsDiscarded] = discard_backlog[c] != '0;
      count_inc[c][CountFiringsLost] = lost_backlog[c] != '0;
      count_inc[c][CountGroupsDone] = closed_backlog[c] != '0;
      count_inc[c][CountSvdCycles] = svd_cycle_served[c];
      count_inc[c][CountJobsDone] = svd_job_completed[c];
      count_inc[c][CountBlocksWritten] = blocks_written[c];
      count_inc[c][CountBlocksDropped] = blocks_dropped[c];
      count_inc[c][CountVelocitiesSkipped] = velocities_skipped[c];
      cause_set[c][CauseImageDone] = irq_image_done[c];
      cause_set[c][CauseFrameDropped] = irq_frame_dropped[c];
      cause_set[c][CauseImageDropped] = irq_image_dropped[c];
      cause_set[c][CauseFiringLost] = lost_count[c] != '0;
      cause_set[c][CausePacketDiscarded] = discard_count[c] != '0;
      cause_set[c][CauseFilterDone] = irq_filter_done[c];
      cause_set[c][CauseBlockDropped] = irq_block_dropped[c];
      cause_set[c][CauseVelocitySkipped] = irq_velocity_skipped[c];
    end
  end

  assign bf_busy_inc = tag_valid && !tag.idle;
  assign svd_busy_inc = svd_engine_busy;

  logic unused_outputs;
  assign unused_outputs = ^{active, image_start_frame};

`ifndef SYNTHESIS
  ports_quiet_in_reset :
  assert property (@(posedge clk) !rst_n_sync |-> !(s_axil_awready || s_axil_wready || s_axil_arready
      || s_axil_bvalid || s_axil_rvalid || s_axis_rf_tready || fire_valid || m_axi_awvalid
      || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready))
  else $error("ysr_top: a port offered or accepted a transfer in reset");

  for (genvar c = 0; c < Contexts; c++) begin : g_group_count
    group_closed_after_open :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        32'(frame_closed[c]) + 32'(group_released[c]) <= 32'(acq_groups[c]) + 32'(group_opened[c]))
    else $error("ysr_top: context %0d closed a compound group it never opened", c);

    groups_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        32'(acq_groups[c]) + 32'(group_opened[c]) <= GroupsInFlightMax)
    else $error("ysr_top: context %0d has more compound groups in flight than its count can hold", c);
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_event_backlog
    discard_backlog_bound :
    assert property (@(posedge clk) disable iff (!rst_n_sync) 32'(discard_backlog[c]) <= DiscardBacklogMax)
    else $error("ysr_top: context %0d discard backlog above its bound", c);

    lost_backlog_bound :
    assert property (@(posedge clk) disable iff (!rst_n_sync) 32'(lost_backlog[c]) <= LostBacklogMax)
    else $error("ysr_top: context %0d lost backlog above its bound", c);

    closed_backlog_bound :
    assert property (@(posedge clk) disable iff (!rst_n_sync) 32'(closed_backlog[c]) <= ClosedBacklogMax)
    else $error("ysr_top: context %0d closed group backlog above its bound", c);
  end

  no_unknown_grant :
  assert property (@(posedge clk) disable iff (!rst_n_sync) fire_valid |-> !$isunknown({fire_ctx, fire_angle}))
  else $error("ysr_top: grant with unknown context or angle");
`endif

endmodule
