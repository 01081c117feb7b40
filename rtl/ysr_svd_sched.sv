module ysr_svd_sched
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,

    // context state and settings
    input logic        [  Contexts-1:0] run,
    input logic        [  Contexts-1:0] dead,
    input logic        [  Contexts-1:0] run_set,
    input logic        [  Contexts-1:0] run_clear,
    input svd_cfg_t                     svd_cfg    [Contexts],
    input acq_cfg_t                     acq_cfg    [Contexts],
    input logic        [   WeightW-1:0] weight     [Contexts],
    input filter_cfg_t                  filter_cfg [Contexts],
    input adapt_cfg_t                   adapt_cfg  [Contexts],
    input logic        [RingCountW-1:0] ring_frames[Contexts],

    // events
    input  logic          kill_valid,
    input  ctx_t          kill_ctx,
    input  logic          frame_valid,
    input  frame_event_t  frame_event,
    output logic          release_valid,
    output ring_release_t release_data,

    // job description, stable while the job runs
    output ctx_t                                      job_ctx,
    output logic        [                JobTagW-1:0] job_tag,
    output logic        [            FrameCountW-1:0] job_frames,
    output logic        [            FrameCountW-1:0] job_lo,
    output logic        [            FrameCountW-1:0] job_hi,
    output logic        [                  RingW-1:0] job_ring_base,
    output logic        [             RingCountW-1:0] job_ring_frames,
    output logic        [             TileCountW-1:0] job_tiles,
    output logic        [                  Fp32W-1:0] job_threshold,
    output logic        [                  Fp32W-1:0] job_tolerance,
    output logic        [                        4:0] job_sweeps,
    output filter_cfg_t                               job_filter,
    output adapt_cfg_t                                job_adapt,
    output logic                                      job_adaptive,
    output logic        [$clog2(Cfg.tile_pixels)-1:0] job_tail,

    // phase control
    output logic                         unit_abort,
    output logic                         gram_start,
    output gram_mode_e                   gram_mode,
    input  logic                         gram_done,
    input  logic                         gram_tile_done,
    output logic                         jacobi_start_valid,
    input  logic                         jacobi_start_ready,
    input  logic                         jacobi_done,
    input  logic       [            4:0] jacobi_sweeps,
    input  logic       [      Fp32W-1:0] jacobi_offdiag,
    output logic                         rank_start,
    input  logic                         rank_done,
    output logic                         cutoff_start,
    input  logic                         cutoff_pass_done,
    input  logic                         cutoff_done,
    input  logic       [FrameCountW-1:0] cutoff_lo,
    input  logic       [FrameCountW-1:0] cutoff_hi,
    output logic                         proj_hold,
    output logic                         record_start,
    output logic                         recon_hold,
    input  logic                         recon_idle,
    input  logic                         image_done,
    input  logic                         filt_done,
    input  logic       [   Contexts-1:0] reads_pending,
    input  logic       [   TagCount-1:0] tag_pending,

    // image sideband to the image program
    output logic                    image_start_valid,
    output ctx_t                    image_start_ctx,
    output logic [FrameNumberW-1:0] image_start_frame,
    output logic                    image_start_velocity,
    output logic                    image_start_record,
    output logic [RecordBeatsW-1:0] image_start_record_beats,
    output logic                    image_abort_valid,
    output ctx_t                    image_abort_ctx,

    // filtered ensemble sideband to the filtered program
    output logic                   filt_start_valid,
    output ctx_t                   filt_start_ctx,
    output logic [FrameCountW-1:0] filt_start_frames,
    output logic                   filt_abort_valid,
    output ctx_t                   filt_abort_ctx,

    // status and counters
    output logic [   Contexts-1:0] busy,
    output logic                   engine_busy,
    output logic [   Contexts-1:0] cycle_served,
    output logic [   Contexts-1:0] job_completed,
    output logic [FrameCountW-1:0] chosen_lo,
    output logic [FrameCountW-1:0] chosen_hi,
    output logic                   result_valid,
    output ctx_t                   result_ctx,
    output logic [            4:0] result_sweeps,
    output logic [      Fp32W-1:0] result_offdiag,

    // preemption settings
    input logic                preempt_enable,
    input logic [        23:0] preempt_slack,
    input logic [Contexts-1:0] preemptible,

    // eigensolver hold at a sweep boundary
    output logic       jacobi_hold_request,
    output logic       jacobi_hold_release,
    output logic       jacobi_hold_continue,
    input  logic       jacobi_held,
    input  logic [4:0] jacobi_held_sweeps,

    // save and restore
    output logic                    save_start,
    output logic                    save_abort,
    input  logic                    save_issued_valid,
    input  ctx_t                    save_issued_ctx,
    input  logic                    save_cut_valid,
    input  ctx_t                    save_cut_ctx,
    input  logic                    save_done_valid,
    input  ctx_t                    save_done_ctx,
    output logic                    job_resume,
    output logic [             4:0] resume_sweeps,
    output logic [FrameNumberW-1:0] job_first_frame,
    input  logic                    restore_header_ok,
    input  logic                    restore_header_bad,

    // preemption status and counters
    output logic [Contexts-1:0] suspended,
    output logic [Contexts-1:0] job_suspended,
    output logic [Contexts-1:0] job_resumed,
    output logic [Contexts-1:0] save_cut_count
);

  // The settings change only while their context is stopped, and a run set comes at least three cycles after
  // a register write, so the register stage is never seen by a job.
  svd_cfg_t svd_cfg_q[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        svd_cfg_q[c] <= '0;
      end
    end else begin
      svd_cfg_q <= svd_cfg;
    end
  end

  // the running job, under the names that the testbenches and the proofs look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             3:0] phase_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    job_active;
  logic                    job_aborted_q;
  logic                    phase_idle;
  logic                    job_end;
  logic                    job_release;
  logic                    launching;
  logic                    cutoff_chosen;
  logic                    suspending;
  logic [             4:0] held_sweeps;
  logic [ FrameCountW-1:0] job_hop_q;
  logic [RecordBeatsW-1:0] record_beats_q;
  logic [    GridDimW-1:0] job_cols_q;
  logic [    GridDimW-1:0] job_rows_q;
  logic [ FrameCountW-1:0] chosen_lo_q;
  logic [ FrameCountW-1:0] chosen_hi_q;

  assign engine_busy = job_active;

  // per-context state
  logic [  RingCountW-1:0] ready_q           [Contexts];
  logic [  RingCountW-1:0] held_q            [Contexts];
  logic [    Contexts-1:0] stopping_q;
  logic [    Contexts-1:0] owing;
  logic [    Contexts-1:0] release_all;
  logic [       RingW-1:0] next_base         [Contexts];
  logic [FrameNumberW-1:0] next_first_frame  [Contexts];
  logic [    Contexts-1:0] resumable;
  logic [    Contexts-1:0] save_open;
  logic [FrameNumberW-1:0] record_first_frame[Contexts];
  logic [       RingW-1:0] record_ring_base  [Contexts];
  logic [             4:0] record_sweeps     [Contexts];

  // context masks
  logic [    Contexts-1:0] job_is;
  logic [    Contexts-1:0] ready_any;
  logic [    Contexts-1:0] backlog;
  logic [    Contexts-1:0] candidate;

  // a suspended job counts as the context's next ensemble once its save is answered
  for (genvar c = 0; c < Contexts; c++) begin : g_mask
    assign job_is[c] = job_active && (job_ctx == ctx_t'(c));
    assign ready_any[c] = (ready_q[c] != '0);
    assign backlog[c] = run[c] && !dead[c] && !stopping_q[c] && (ready_any[c] || job_is[c] || suspended[c]);
    assign candidate[c] = run[c] && !dead[c] && !stopping_q[c] && (suspended[c] ? resumable[c] : ready_any[c]);
  end

  // virtual time, selection and the preemption test
  logic                 do_select;
  logic [CtxIndexW-1:0] select_index;
  ctx_t                 select_ctx;
  logic [  JobTagW-1:0] next_tag;
  logic                 select_allowed;
  logic                 select_resume;
  logic                 preempt_wanted;

  assign select_ctx = ctx_t'(select_index);
  assign next_tag = job_tag + 1'b1;
  assign select_allowed = phase_idle && !tag_pending[next_tag];
  assign select_resume = suspended[select_index];

  ysr_svd_vtime #(
      .Cfg(Cfg)
  ) u_vtime (
      .clk(clk),
      .rst_n(rst_n),
      .weight(weight),
      .run_set(run_set),
      .backlog(backlog),
      .candidate(candidate),
      .running(job_is),
      .job_active(job_active),
      .job_end(job_end),
      .job_ctx(job_ctx),
      .select_allowed(select_allowed),
      .do_select(do_select),
      .select_index(select_index),
      .preempt_enable(preempt_enable),
      .preempt_slack(preempt_slack),
      .preemptible(preemptible),
      .preempt_wanted(preempt_wanted)
  );

  // phase sequencing
  ysr_svd_phase #(
      .Cfg(Cfg)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .do_select(do_select),
      .select_ctx(select_ctx),
      .select_resume(select_resume),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .job_stopping(stopping_q[job_ctx]),
      .job_recon(job_filter.ensemble || job_filter.velocity),
      .job_filtered(job_filter.ensemble),
      .job_adaptive(job_adaptive),
      .job_ctx(job_ctx),
      .job_tag(job_tag),
      .phase(phase_q),
      .idle(phase_idle),
      .job_active(job_active),
      .job_aborted(job_aborted_q),
      .job_end(job_end),
      .job_release(job_release),
      .launching(launching),
      .cutoff_chosen(cutoff_chosen),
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
      .proj_hold(proj_hold),
      .record_start(record_start),
      .recon_hold(recon_hold),
      .recon_idle(recon_idle),
      .image_done(image_done),
      .filt_done(filt_done),
      .image_start_valid(image_start_valid),
      .image_abort_valid(image_abort_valid),
      .filt_start_valid(filt_start_valid),
      .filt_abort_valid(filt_abort_valid),
      .result_valid(result_valid),
      .result_ctx(result_ctx),
      .result_sweeps(result_sweeps),
      .result_offdiag(result_offdiag),
      .preempt_wanted(preempt_wanted),
      .jacobi_hold_request(jacobi_hold_request),
      .jacobi_hold_release(jacobi_hold_release),
      .jacobi_hold_continue(jacobi_hold_continue),
      .jacobi_held(jacobi_held),
      .jacobi_held_sweeps(jacobi_held_sweeps),
      .save_start(save_start),
      .save_abort(save_abort),
      .save_issued_valid(save_issued_valid),
      .save_issued_ctx(save_issued_ctx),
      .save_cut_valid(save_cut_valid),
      .save_cut_ctx(save_cut_ctx),
      .restore_header_ok(restore_header_ok),
      .restore_header_bad(restore_header_bad),
      .job_resume(job_resume),
      .suspending(suspending),
      .held_sweeps(held_sweeps),
      .job_suspended(job_suspended),
      .job_resumed(job_resumed),
      .save_cut_count(save_cut_count)
  );

  // suspended jobs: created at the hand-over, taken when the job resumes
  ysr_svd_suspend #(
      .Cfg(Cfg)
  ) u_suspend (
      .clk(clk),
      .rst_n(rst_n),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .dead(dead),
      .save_done_valid(save_done_valid),
      .save_done_ctx(save_done_ctx),
      .save_begin(save_start),
      .suspend(job_end && suspending),
      .job_ctx(job_ctx),
      .job_first_frame(job_first_frame),
      .job_ring_base(job_ring_base),
      .job_sweeps(held_sweeps),
      .take(launching && job_resume),
      .drop(release_all),
      .suspended(suspended),
      .resumable(resumable),
      .save_open(save_open),
      .first_frame(record_first_frame),
      .ring_base(record_ring_base),
      .sweeps(record_sweeps)
  );

  // ensemble bookkeeping and ring release
  ysr_svd_ring #(
      .Cfg(Cfg)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .run_set(run_set),
      .run_clear(run_clear),
      .run_cfg(svd_cfg),
      .svd_cfg(svd_cfg_q),
      .ring_frames(ring_frames),
      .frame_valid(frame_valid),
      .frame_event(frame_event),
      .release_valid(release_valid),
      .release_data(release_data),
      .take(do_select && !select_resume),
      .take_index(select_index),
      .job_release(job_release),
      .job_ctx(job_ctx),
      .job_hop(job_hop_q),
      .job_is(job_is),
      .reads_pending(reads_pending),
      .save_open(save_open),
      .ready(ready_q),
      .held(held_q),
      .stopping(stopping_q),
      .owing(owing),
      .next_base(next_base),
      .next_first_frame(next_first_frame),
      .release_all(release_all)
  );

  // the filter and cutoff settings steer the stream starts and the tile handshake, so they are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_filter  <= '0;
      job_adapt   <= '0;
      chosen_lo_q <= '0;
      chosen_hi_q <= '0;
    end else if (do_select) begin
      job_filter  <= filter_cfg[select_index];
      job_adapt   <= adapt_cfg[select_index];
      chosen_lo_q <= svd_cfg_q[select_index].lo;
      chosen_hi_q <= svd_cfg_q[select_index].hi;
    end else if (cutoff_chosen) begin
      chosen_lo_q <= cutoff_lo;
      chosen_hi_q <= cutoff_hi;
    end
  end

  assign job_adaptive = job_adapt.depth_en || job_adapt.doppler_en || job_adapt.floor_en;
  assign chosen_lo = chosen_lo_q;
  assign chosen_hi = chosen_hi_q;

  // job settings, captured at selection; a resumed job takes its ring base and first frame from its record
  always_ff @(posedge clk) begin
    if (do_select) begin
      job_frames <= svd_cfg_q[select_index].frames;
      job_hop_q <= svd_cfg_q[select_index].hop;
      job_lo <= svd_cfg_q[select_index].lo;
      job_hi <= svd_cfg_q[select_index].hi;
      job_threshold <= svd_cfg_q[select_index].threshold;
      job_tolerance <= svd_cfg_q[select_index].tolerance;
      job_sweeps <= svd_cfg_q[select_index].sweeps;
      job_ring_frames <= ring_frames[select_index];
      job_ring_base <= select_resume ? record_ring_base[select_index] : next_base[select_index];
      job_first_frame <= select_resume ? record_first_frame[select_index] : next_first_frame[select_index];
      resume_sweeps <= select_resume ? record_sweeps[select_index] : '0;
      job_cols_q <= acq_cfg[select_index].cols;
      job_rows_q <= acq_cfg[select_index].rows;
    end
    if (launching) begin
      record_beats_q <= RecordBeatsW'(((RecordHeaderBytes + RecordEntryBytes * 32'(job_frames) + 255) >> 8) << 2);
      job_tiles <= TileCountW'(((2 * GridDimW)'(job_cols_q) * (2 * GridDimW)'(job_rows_q) +
          (2 * GridDimW)'(Cfg.tile_pixels - 1)) >> $clog2(
          Cfg.tile_pixels
      ));
      job_tail <= $clog2(Cfg.tile_pixels)'(job_cols_q * job_rows_q);
    end
  end

  assign image_start_ctx          = job_ctx;
  assign image_start_frame        = job_first_frame;
  assign image_start_velocity     = job_filter.velocity;
  assign image_start_record       = job_adaptive;
  assign image_start_record_beats = record_beats_q;
  assign image_abort_ctx          = job_ctx;
  assign filt_start_ctx           = job_ctx;
  assign filt_start_frames        = job_frames;
  assign filt_abort_ctx           = job_ctx;

  // status
  for (genvar c = 0; c < Contexts; c++) begin : g_status
    assign busy[c] = job_is[c] || stopping_q[c] || reads_pending[c] || owing[c];
    assign cycle_served[c] = job_is[c];
    assign job_completed[c] = job_release && (job_ctx == ctx_t'(c));
  end

`ifndef SYNTHESIS
  job_frames_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active && !job_aborted_q |-> held_q[job_ctx] >= RingCountW'(job_frames))
  else $error("ysr_svd_sched: frames of the running ensemble were released");

  // a resumed job takes its tag under the rule of a fresh one
  fresh_tag :
  assert property (@(posedge clk) disable iff (!rst_n) do_select |-> !tag_pending[next_tag]);

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    // In simulation, $past of a count declared in this loop was compared with another context's count, so the
    // last count is kept in a register of its own.
    logic                  kept_last;
    logic [RingCountW-1:0] ready_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_last  <= 1'b0;
        ready_last <= '0;
      end else begin
        kept_last  <= suspended[c] && !stopping_q[c] && !run_set[c];
        ready_last <= ready_q[c];
      end
    end

    suspended_takes_no_ensemble :
    assert property (@(posedge clk) disable iff (!rst_n) kept_last |-> ready_q[c] >= ready_last)
    else $error("ysr_svd_sched: a context with a suspended job started a fresh ensemble");

    suspended_not_running :
    assert property (@(posedge clk) disable iff (!rst_n) job_is[c] && !launching && !job_end |-> !suspended[c])
    else $error("ysr_svd_sched: a context ran a job while it held a suspended one");

    suspended_backlogged :
    assert property (@(posedge clk) disable iff (!rst_n)
        suspended[c] && run[c] && !dead[c] && !stopping_q[c] |-> backlog[c])
    else $error("ysr_svd_sched: a context with a suspended job was not backlogged");

    suspended_frames_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        suspended[c] && !stopping_q[c] |-> held_q[c] >= RingCountW'(svd_cfg_q[c].frames))
    else $error("ysr_svd_sched: frames of a suspended job were released");
  end
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      job_frames_held_proof : assert (!(job_active && !job_aborted_q) || held_q[job_ctx] >= RingCountW'(job_frames));
      fresh_tag_proof : assert (!do_select || !tag_pending[next_tag]);
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_proof
    logic                  kept_last;
    logic [RingCountW-1:0] ready_last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_last  <= 1'b0;
        ready_last <= '0;
      end else begin
        kept_last  <= suspended[c] && !stopping_q[c] && !run_set[c];
        ready_last <= ready_q[c];
      end
    end

    always_comb begin
      if (rst_n) begin
        suspended_takes_no_ensemble_proof : assert (!kept_last || ready_q[c] >= ready_last);
        suspended_not_running_proof : assert (!job_is[c] || launching || job_end || !suspended[c]);
        suspended_backlogged_proof : assert (!(suspended[c] && run[c] && !dead[c] && !stopping_q[c]) || backlog[c]);
        suspended_frames_held_proof :
        assert (!suspended[c] || stopping_q[c] || held_q[c] >= RingCountW'(svd_cfg_q[c].frames));
      end
    end
  end
`endif

endmodule
