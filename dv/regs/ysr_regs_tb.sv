module ysr_regs_tb #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned NumCtx = Cfg.num_contexts,
    localparam int unsigned BusyPorts = 4,
    localparam int unsigned KillPorts = 2,
    localparam int unsigned AcqW = $bits(ysr_pkg::acq_cfg_t),
    localparam int unsigned FilterW = $bits(ysr_pkg::filter_cfg_t),
    localparam int unsigned AdaptW = $bits(ysr_svd_pkg::adapt_cfg_t),
    localparam int unsigned CountPulses = ysr_regs_pkg::CountPulses,
    localparam int unsigned CauseW = ysr_regs_pkg::CauseW
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [                15:0] s_axil_awaddr,
    input  logic [                 2:0] s_axil_awprot,
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [                31:0] s_axil_wdata,
    input  logic [                 3:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [                15:0] s_axil_araddr,
    input  logic [                 2:0] s_axil_arprot,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [                31:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    output logic                        irq,
    output logic [          NumCtx-1:0] run,
    output logic [          NumCtx-1:0] dead,
    output logic [          NumCtx-1:0] active,
    output logic [          NumCtx-1:0] run_set,
    output logic [          NumCtx-1:0] run_clear,
    output logic [          NumCtx-1:0] wake,
    output logic [          NumCtx-1:0] stopped_set,
    input  logic [BusyPorts*NumCtx-1:0] unit_busy,
    input  logic [       KillPorts-1:0] kill_valid,
    input  logic [     KillPorts*3-1:0] kill_ctx,
    input  logic [     KillPorts*5-1:0] kill_event,
    output logic [     NumCtx*AcqW-1:0] acq_cfg,
    output logic [       NumCtx*32-1:0] window_base,
    output logic [       NumCtx*32-1:0] window_limit,
    output logic [       NumCtx*10-1:0] ring_frames,
    output logic [        NumCtx*9-1:0] svd_frames,
    output logic [        NumCtx*9-1:0] svd_hop,
    output logic [        NumCtx*8-1:0] weight_acq,
    output logic [                23:0] quantum,
    input  logic [       NumCtx*32-1:0] dma_ring_cmdptr,
    input  logic [       NumCtx*32-1:0] dma_image_cmdptr,
    input  logic [       NumCtx*32-1:0] dma_filter_cmdptr,
    output logic [       NumCtx*32-1:0] filter_cmdptr,
    output logic [  NumCtx*FilterW-1:0] filter_cfg,
    output logic [   NumCtx*AdaptW-1:0] adapt_cfg,
    input  logic [          NumCtx-1:0] cutoff_chosen_valid,
    input  logic [                 8:0] cutoff_chosen_lo,
    input  logic [                 8:0] cutoff_chosen_hi,
    input  logic [          NumCtx-1:0] irq_record_skipped,
    input  logic                        jacobi_done_valid,
    input  logic [                 2:0] jacobi_done_ctx,
    input  logic [                 4:0] jacobi_done_sweeps,
    input  logic [                31:0] jacobi_done_offdiag,
    output logic                        preempt_enable,
    output logic [                23:0] preempt_slack,
    output logic [          NumCtx-1:0] preemptible,
    output logic [       NumCtx*32-1:0] save_base,
    input  logic [          NumCtx-1:0] suspended,
    input  logic [          NumCtx-1:0] job_suspended,
    input  logic [          NumCtx-1:0] job_resumed,
    input  logic [          NumCtx-1:0] save_cut_count,
    input  logic [NumCtx*CountPulses-1:0] count_inc,
    output logic                        counter_clear_pulse,
    input  logic                        served_valid,
    input  logic [                 2:0] served_ctx,
    input  logic [                15:0] served_pixels,
    input  logic [       NumCtx*32-1:0] group_wait_max,
    input  logic                        bf_busy_inc,
    input  logic                        svd_busy_inc,
    input  logic [    NumCtx*CauseW-1:0] cause_set,
    input  logic                        tbl_rd_valid,
    input  logic [                 2:0] tbl_rd_ctx,
    input  logic                        tbl_rd_is_window,
    input  logic [                 5:0] tbl_rd_index,
    output logic [                71:0] tbl_rd_angle,
    output logic [                15:0] tbl_rd_window
);

  import ysr_pkg::*;

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;

  ctx_t kill_ctx_array[KillPorts];
  event_e kill_event_array[KillPorts];
  acq_cfg_t acq_cfg_array[NumCtx];
  logic [WeightW-1:0] weight_acq_array[NumCtx];
  logic [WeightW-1:0] weight_svd_array[NumCtx];
  logic [23:0] fire_timeout;
  logic [31:0] ring_cmdptr_array[NumCtx];
  logic [31:0] image_cmdptr_array[NumCtx];
  logic [31:0] window_base_array[NumCtx];
  logic [31:0] window_limit_array[NumCtx];
  logic [4:0] bus_reads_array[NumCtx];
  logic [4:0] bus_writes_array[NumCtx];
  logic [RingCountW-1:0] ring_frames_array[NumCtx];
  logic [31:0] dma_ring_array[NumCtx];
  logic [31:0] dma_image_array[NumCtx];
  logic [31:0] dma_filter_array[NumCtx];
  logic [31:0] filter_cmdptr_array[NumCtx];
  filter_cfg_t filter_cfg_array[NumCtx];
  ysr_svd_pkg::adapt_cfg_t adapt_cfg_array[NumCtx];
  logic [FrameCountW-1:0] svd_frames_array[NumCtx];
  logic [FrameCountW-1:0] svd_hop_array[NumCtx];
  logic [FrameCountW-1:0] cut_lo_array[NumCtx];
  logic [FrameCountW-1:0] cut_hi_array[NumCtx];
  logic [31:0] threshold_array[NumCtx];
  logic [31:0] tolerance_array[NumCtx];
  logic [4:0] sweeps_array[NumCtx];
  angle_entry_t angle;
  logic [31:0] group_wait_max_array[NumCtx];
  logic [31:0] save_base_array[NumCtx];

  always_comb begin
    axil_req.aw_addr  = s_axil_awaddr;
    axil_req.aw_prot  = s_axil_awprot;
    axil_req.aw_valid = s_axil_awvalid;
    axil_req.w_data   = s_axil_wdata;
    axil_req.w_strb   = s_axil_wstrb;
    axil_req.w_valid  = s_axil_wvalid;
    axil_req.b_ready  = s_axil_bready;
    axil_req.ar_addr  = s_axil_araddr;
    axil_req.ar_prot  = s_axil_arprot;
    axil_req.ar_valid = s_axil_arvalid;
    axil_req.r_ready  = s_axil_rready;
  end

  assign s_axil_awready = axil_rsp.aw_ready;
  assign s_axil_wready  = axil_rsp.w_ready;
  assign s_axil_bresp   = axil_rsp.b_resp;
  assign s_axil_bvalid  = axil_rsp.b_valid;
  assign s_axil_arready = axil_rsp.ar_ready;
  assign s_axil_rdata   = axil_rsp.r_data;
  assign s_axil_rresp   = axil_rsp.r_resp;
  assign s_axil_rvalid  = axil_rsp.r_valid;

  for (genvar port = 0; port < KillPorts; port++) begin : g_kill
    assign kill_ctx_array[port]   = kill_ctx[port*3+:3];
    assign kill_event_array[port] = event_e'(kill_event[port*5+:5]);
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    assign acq_cfg[c*AcqW+:AcqW] = acq_cfg_array[c];
    assign window_base[c*32+:32] = window_base_array[c];
    assign window_limit[c*32+:32] = window_limit_array[c];
    assign ring_frames[c*10+:10] = ring_frames_array[c];
    assign svd_frames[c*9+:9] = svd_frames_array[c];
    assign svd_hop[c*9+:9] = svd_hop_array[c];
    assign weight_acq[c*8+:8] = weight_acq_array[c];
    assign dma_ring_array[c] = dma_ring_cmdptr[c*32+:32];
    assign dma_image_array[c] = dma_image_cmdptr[c*32+:32];
    assign dma_filter_array[c] = dma_filter_cmdptr[c*32+:32];
    assign filter_cmdptr[c*32+:32] = filter_cmdptr_array[c];
    assign filter_cfg[c*FilterW+:FilterW] = filter_cfg_array[c];
    assign adapt_cfg[c*AdaptW+:AdaptW] = adapt_cfg_array[c];
    assign group_wait_max_array[c] = group_wait_max[c*32+:32];
    assign save_base[c*32+:32] = save_base_array[c];
  end

  // the stopped cause is sticky, so the test watches it being raised
  for (genvar c = 0; c < NumCtx; c++) begin : g_stopped
    assign stopped_set[c] = u_regs.g_ctx[c].u_ctx.cause_raise[ysr_regs_pkg::CauseStopped];
  end

  assign tbl_rd_angle = angle;

  ysr_regs #(
      .Cfg(Cfg),
      .BusyPorts(BusyPorts),
      .KillPorts(KillPorts)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .kill_ctx           (kill_ctx_array),
      .kill_event         (kill_event_array),
      .acq_cfg            (acq_cfg_array),
      .weight_acq         (weight_acq_array),
      .weight_svd         (weight_svd_array),
      .quantum            (quantum),
      .fire_timeout       (fire_timeout),
      .ring_cmdptr        (ring_cmdptr_array),
      .image_cmdptr       (image_cmdptr_array),
      .filter_cmdptr      (filter_cmdptr_array),
      .window_base        (window_base_array),
      .window_limit       (window_limit_array),
      .bus_reads          (bus_reads_array),
      .bus_writes         (bus_writes_array),
      .ring_frames        (ring_frames_array),
      .dma_ring_cmdptr    (dma_ring_array),
      .dma_image_cmdptr   (dma_image_array),
      .dma_filter_cmdptr  (dma_filter_array),
      .svd_frames         (svd_frames_array),
      .svd_hop            (svd_hop_array),
      .svd_cut_lo         (cut_lo_array),
      .svd_cut_hi         (cut_hi_array),
      .jacobi_threshold   (threshold_array),
      .jacobi_tolerance   (tolerance_array),
      .jacobi_sweeps      (sweeps_array),
      .filter_cfg         (filter_cfg_array),
      .adapt_cfg          (adapt_cfg_array),
      .cutoff_chosen_valid(cutoff_chosen_valid),
      .cutoff_chosen_lo   (cutoff_chosen_lo),
      .cutoff_chosen_hi   (cutoff_chosen_hi),
      .jacobi_done_valid  (jacobi_done_valid),
      .jacobi_done_ctx    (jacobi_done_ctx),
      .jacobi_done_sweeps (jacobi_done_sweeps),
      .jacobi_done_offdiag(jacobi_done_offdiag),
      .preempt_enable     (preempt_enable),
      .preempt_slack      (preempt_slack),
      .preemptible        (preemptible),
      .save_base          (save_base_array),
      .suspended          (suspended),
      .job_suspended      (job_suspended),
      .job_resumed        (job_resumed),
      .save_cut_count     (save_cut_count),
      .count_inc          (count_inc),
      .counter_clear_pulse(counter_clear_pulse),
      .served_valid       (served_valid),
      .served_ctx         (served_ctx),
      .served_pixels      (served_pixels),
      .group_wait_max     (group_wait_max_array),
      .bf_busy_inc        (bf_busy_inc),
      .svd_busy_inc       (svd_busy_inc),
      .cause_set          (cause_set),
      .irq_record_skipped (irq_record_skipped),
      .tbl_rd_valid       (tbl_rd_valid),
      .tbl_rd_ctx         (tbl_rd_ctx),
      .tbl_rd_is_window   (tbl_rd_is_window),
      .tbl_rd_index       (tbl_rd_index),
      .tbl_rd_angle       (angle),
      .tbl_rd_window      (tbl_rd_window)
  );

endmodule
