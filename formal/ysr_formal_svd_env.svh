// Included in the body of a scheduler harness, after the harness has declared every input of ysr_svd_sched
// by its port name. A harness that leaves the preemption inputs off ties them to zero itself.

localparam ysr_cfg_t Cfg = YsrFormalCfg;
localparam int unsigned Contexts = Cfg.num_contexts;
localparam int unsigned CountW = RingCountW + 4;

logic [Contexts-1:0] run_last;
logic [Contexts-1:0] run_set;
logic [Contexts-1:0] run_clear;

assign run_set   = run & ~run_last;
assign run_clear = run_last & ~run;

logic release_valid;
ring_release_t release_data;
ctx_t job_ctx;
logic [JobTagW-1:0] job_tag;
logic [FrameCountW-1:0] job_frames;
logic [FrameCountW-1:0] job_lo;
logic [FrameCountW-1:0] job_hi;
logic [RingW-1:0] job_ring_base;
logic [RingCountW-1:0] job_ring_frames;
logic [TileCountW-1:0] job_tiles;
logic [Fp32W-1:0] job_threshold;
logic [Fp32W-1:0] job_tolerance;
logic [4:0] job_sweeps;
logic unit_abort;
logic gram_start;
gram_mode_e gram_mode;
logic jacobi_start_valid;
logic rank_start;
logic image_start_valid;
ctx_t image_start_ctx;
logic [FrameNumberW-1:0] image_start_frame;
logic image_abort_valid;
ctx_t image_abort_ctx;
logic [Contexts-1:0] busy;
logic engine_busy;
logic [Contexts-1:0] cycle_served;
logic [Contexts-1:0] job_completed;
logic result_valid;
ctx_t result_ctx;
filter_cfg_t job_filter;
adapt_cfg_t job_adapt;
logic job_adaptive;
logic cutoff_start;
logic proj_hold;
logic record_start;
logic image_start_record;
logic [RecordBeatsW-1:0] image_start_record_beats;
logic [FrameCountW-1:0] chosen_lo;
logic [FrameCountW-1:0] chosen_hi;
logic recon_hold;
logic filt_start_valid;
ctx_t filt_start_ctx;
logic [FrameCountW-1:0] filt_start_frames;
logic filt_abort_valid;
ctx_t filt_abort_ctx;
logic [4:0] result_sweeps;
logic [Fp32W-1:0] result_offdiag;
logic jacobi_hold_request;
logic jacobi_hold_release;
logic jacobi_hold_continue;
logic job_resume;
logic [Contexts-1:0] job_suspended;
logic [Contexts-1:0] job_resumed;
logic [Contexts-1:0] save_cut_count;

ysr_svd_sched #(
    .Cfg(Cfg)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .dead(dead),
    .run_set(run_set),
    .run_clear(run_clear),
    .svd_cfg(svd_cfg),
    .acq_cfg(acq_cfg),
    .filter_cfg(filter_cfg),
    .adapt_cfg(adapt_cfg),
    .weight(weight),
    .ring_frames(ring_frames),
    .kill_valid(kill_valid),
    .kill_ctx(kill_ctx),
    .frame_valid(frame_valid),
    .frame_event(frame_event),
    .release_valid(release_valid),
    .release_data(release_data),
    .job_ctx(job_ctx),
    .job_tag(job_tag),
    .job_frames(job_frames),
    .job_lo(job_lo),
    .job_hi(job_hi),
    .job_ring_base(job_ring_base),
    .job_ring_frames(job_ring_frames),
    .job_tiles(job_tiles),
    .job_threshold(job_threshold),
    .job_tolerance(job_tolerance),
    .job_sweeps(job_sweeps),
    .job_filter(job_filter),
    .job_adapt(job_adapt),
    .job_adaptive(job_adaptive),
    .unit_abort(unit_abort),
    .gram_start(gram_start),
    .gram_mode(gram_mode),
    .gram_done(gram_done),
    .gram_tile_done(gram_tile_done),
    .jacobi_start_valid(jacobi_start_valid),
    .jacobi_start_ready(jacobi_start_ready),
    .jacobi_done(jacobi_done),
    .jacobi_sweeps(jacobi_sweeps),
    .jacobi_offdiag(jacobi_offdiag),
    .rank_start(rank_start),
    .rank_done(rank_done),
    .cutoff_start(cutoff_start),
    .cutoff_pass_done(cutoff_pass_done),
    .cutoff_done(cutoff_done),
    .cutoff_lo(cutoff_lo),
    .cutoff_hi(cutoff_hi),
    .proj_hold(proj_hold),
    .record_start(record_start),
    .image_done(image_done),
    .recon_hold(recon_hold),
    .recon_idle(recon_idle),
    .filt_done(filt_done),
    .reads_pending(reads_pending),
    .tag_pending(tag_pending),
    .image_start_valid(image_start_valid),
    .image_start_ctx(image_start_ctx),
    .image_start_frame(image_start_frame),
    .image_start_record(image_start_record),
    .image_start_record_beats(image_start_record_beats),
    .image_abort_valid(image_abort_valid),
    .image_abort_ctx(image_abort_ctx),
    .filt_start_valid(filt_start_valid),
    .filt_start_ctx(filt_start_ctx),
    .filt_start_frames(filt_start_frames),
    .filt_abort_valid(filt_abort_valid),
    .filt_abort_ctx(filt_abort_ctx),
    .busy(busy),
    .engine_busy(engine_busy),
    .cycle_served(cycle_served),
    .job_completed(job_completed),
    .chosen_lo(chosen_lo),
    .chosen_hi(chosen_hi),
    .result_valid(result_valid),
    .result_ctx(result_ctx),
    .result_sweeps(result_sweeps),
    .result_offdiag(result_offdiag),
    .preempt_enable(preempt_enable),
    .preempt_slack(preempt_slack),
    .preemptible(preemptible),
    .jacobi_hold_request(jacobi_hold_request),
    .jacobi_hold_release(jacobi_hold_release),
    .jacobi_hold_continue(jacobi_hold_continue),
    .jacobi_held(jacobi_held),
    .jacobi_held_sweeps(jacobi_held_sweeps),
    .save_start(),
    .save_abort(),
    .save_issued_valid(save_issued_valid),
    .save_issued_ctx(save_issued_ctx),
    .save_cut_valid(save_cut_valid),
    .save_cut_ctx(save_cut_ctx),
    .save_done_valid(save_done_valid),
    .save_done_ctx(save_done_ctx),
    .job_resume(job_resume),
    .resume_sweeps(),
    .job_first_frame(),
    .restore_header_ok(restore_header_ok),
    .restore_header_bad(restore_header_bad),
    .suspended(),
    .job_suspended(job_suspended),
    .job_resumed(job_resumed),
    .save_cut_count(save_cut_count)
);

logic started = 1'b0;

always_ff @(posedge clk) begin
  started <= 1'b1;
end

// settings and kills since run was set
logic [Contexts-1:0] killed;
svd_cfg_t cfg_last[Contexts];
logic [RingCountW-1:0] ring_frames_last[Contexts];

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    run_last <= '0;
    killed   <= '0;
  end else begin
    run_last <= run;
    for (int c = 0; c < int'(Contexts); c++) begin
      if (run_set[c]) begin
        killed[c] <= 1'b0;
      end else if (kill_valid && 32'(kill_ctx) == 32'(c)) begin
        killed[c] <= 1'b1;
      end
    end
  end
end

always_ff @(posedge clk) begin
  cfg_last <= svd_cfg;
  ring_frames_last <= ring_frames;
end

// ring frames written and not yet released, per context
logic [Contexts-1:0][CountW-1:0] in_ring;

always_comb begin
  for (int c = 0; c < int'(Contexts); c++) begin
    in_ring[c] = CountW'(dut.held_q[c]) + CountW'(dut.u_ring.owed_q[c]) +
        ((release_valid && 32'(release_data.ctx) == 32'(c)) ? CountW'(release_data.count) : '0);
  end
end

// environment
always_comb begin
  if (!started) begin
    assume (!rst_n);
  end
  if (rst_n) begin
    assume (!frame_valid || 32'(frame_event.ctx) < Contexts);
    assume (!kill_valid || 32'(kill_ctx) < Contexts);
    for (int c = 0; c < int'(Contexts); c++) begin
      // ensemble size and hop inside their ranges, ring at least N + H, set only while stopped
      assume (svd_cfg[c].frames != '0 && 32'(svd_cfg[c].frames) <= Cfg.max_frames);
      assume (svd_cfg[c].hop != '0 && svd_cfg[c].hop <= svd_cfg[c].frames);
      assume (32'(ring_frames[c]) >= 32'(svd_cfg[c].frames) + 32'(svd_cfg[c].hop) &&
              32'(ring_frames[c]) <= Cfg.ring_frames);
      assume (!started || !(run[c] || run_last[c] || busy[c]) ||
              (svd_cfg[c] == cfg_last[c] && ring_frames[c] == ring_frames_last[c]));
      // a kill sets dead until run is set again
      assume (!killed[c] || dead[c]);
      // run is set only once the context has gone inactive
      assume (!run_set[c] || busy[c] == '0);
      // a frame is written only into a ring frame the acquisition side reserved
      assume (!(frame_valid && 32'(frame_event.ctx) == 32'(c)) ||
              in_ring[c] < CountW'(ring_frames[c]));
    end
  end
end
