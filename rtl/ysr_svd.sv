module ysr_svd
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type tile_req_t = ysr_pkg::tile_req_t,
    parameter type tile_rsp_t = ysr_pkg::tile_rsp_t,
    parameter type image_beat_t = ysr_pkg::image_beat_t,
    parameter type filt_beat_t = ysr_pkg::filt_beat_t,
    localparam int unsigned Contexts = Cfg.num_contexts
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
    input logic                         kill_valid,
    input ctx_t                         kill_ctx,
    input event_e                       kill_event,

    // DMA
    input  logic                             frame_valid,
    input  frame_event_t                     frame_event,
    output logic                             release_valid,
    output ring_release_t                    release_data,
    output logic                             tile_req_valid,
    input  logic                             tile_req_ready,
    output tile_req_t                        tile_req,
    input  logic                             tile_rsp_valid,
    input  tile_rsp_t                        tile_rsp,
    output logic                             image_valid,
    input  logic                             image_ready,
    output image_beat_t                      image_beat,
    output logic                             image_start_valid,
    output ctx_t                             image_start_ctx,
    output logic          [FrameNumberW-1:0] image_start_frame,
    output logic                             image_start_velocity,
    output logic                             image_start_record,
    output logic          [RecordBeatsW-1:0] image_start_record_beats,
    output logic                             image_abort_valid,
    output ctx_t                             image_abort_ctx,
    output logic                             filt_valid,
    input  logic                             filt_ready,
    output filt_beat_t                       filt_beat,
    output logic                             filt_start_valid,
    output ctx_t                             filt_start_ctx,
    output logic          [ FrameCountW-1:0] filt_start_frames,
    output logic                             filt_abort_valid,
    output ctx_t                             filt_abort_ctx,

    // results and status
    output logic                result_valid,
    output ctx_t                result_ctx,
    output logic [         4:0] result_sweeps,
    output logic [   Fp32W-1:0] result_offdiag,
    output logic [Contexts-1:0] busy,
    output logic                engine_busy,
    output logic [Contexts-1:0] cycle_served,
    output logic [Contexts-1:0] job_completed,
    output logic [FrameCountW-1:0] chosen_lo,
    output logic [FrameCountW-1:0] chosen_hi
);

  localparam int unsigned Pixels = Cfg.tile_pixels;

  // job description
  ctx_t                                      job_ctx;
  logic        [                JobTagW-1:0] job_tag;
  logic        [            FrameCountW-1:0] job_frames;
  logic        [            FrameCountW-1:0] job_lo;
  logic        [            FrameCountW-1:0] job_hi;
  logic        [                  RingW-1:0] job_ring_base;
  logic        [             RingCountW-1:0] job_ring_frames;
  logic        [             TileCountW-1:0] job_tiles;
  logic        [                  Fp32W-1:0] job_threshold;
  logic        [                  Fp32W-1:0] job_tolerance;
  logic        [                        4:0] job_sweeps;
  filter_cfg_t                               job_filter;
  adapt_cfg_t                                job_adapt;
  logic                                      job_adaptive;
  logic        [$clog2(Cfg.tile_pixels)-1:0] job_tail;

  // phase control
  logic                                      unit_abort;
  logic                                      gram_start;
  gram_mode_e                                gram_mode;
  logic                                      gram_done;
  logic                                      gram_tile_done;
  logic                                      jacobi_start_valid;
  logic                                      jacobi_start_ready;
  logic                                      jacobi_done;
  logic        [                        4:0] jacobi_sweeps;
  logic        [                  Fp32W-1:0] jacobi_offdiag;
  logic                                      rank_start;
  logic                                      rank_done;
  logic                                      recon_hold;
  logic                                      recon_idle;
  logic                                      cutoff_start;
  logic                                      cutoff_pass_done;
  logic                                      cutoff_done;
  logic        [            FrameCountW-1:0] cutoff_lo;
  logic        [            FrameCountW-1:0] cutoff_hi;
  logic                                      proj_hold;
  logic                                      record_start;
  logic                                      image_done;
  logic                                      filt_done;
  logic        [               Contexts-1:0] reads_pending;
  logic        [               TagCount-1:0] tag_pending;

  ysr_svd_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .run_clear(run_clear),
      .svd_cfg(svd_cfg),
      .acq_cfg(acq_cfg),
      .weight(weight),
      .filter_cfg(filter_cfg),
      .adapt_cfg(adapt_cfg),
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
      .job_tail(job_tail),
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
      .recon_hold(recon_hold),
      .recon_idle(recon_idle),
      .image_done(image_done),
      .filt_done(filt_done),
      .reads_pending(reads_pending),
      .tag_pending(tag_pending),
      .image_start_valid(image_start_valid),
      .image_start_ctx(image_start_ctx),
      .image_start_frame(image_start_frame),
      .image_start_velocity(image_start_velocity),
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
      .result_offdiag(result_offdiag)
  );

  // Gram accumulator and projection MAC array
  logic                          g_rd_valid;
  logic        [     FrameW-1:0] g_rd_row;
  logic        [     FrameW-1:0] g_rd_col;
  gram_entry_t                   g_rd_data        [     2];
  logic                          g_wr_valid;
  logic        [     FrameW-1:0] g_wr_row;
  logic        [     FrameW-1:0] g_wr_col;
  logic        [            1:0] g_wr_mask;
  gram_entry_t                   g_wr_data        [     2];
  logic                          coef_req_valid;
  logic        [     FrameW-1:0] coef_req_pair;
  logic        [     FrameW-1:0] coef_req_row;
  coef_t                         coef             [     2];
  logic                          proj_valid;
  logic                          proj_first_pass;
  logic                          proj_last_pass;
  logic                          proj_last_tile;
  proj_acc_t                     proj_acc         [     2] [Pixels];
  logic                          proj_bank_free;
  logic        [     FrameW-1:0] proj_pair;
  logic        [     FrameW-1:0] pairs;
  logic        [FrameCountW-1:0] selected;
  logic                          recon_req_valid;
  logic                          recon_req_first;
  logic        [     FrameW-1:0] recon_req_row;
  logic        [     FrameW-1:0] recon_req_column;
  coef_t                         coef_row         [Pixels];
  iq16_t                         vector           [     2];
  logic                          recon_pass_ready;
  logic                          recon_tile_ready;
  logic                          recon_valid;
  logic        [     FrameW-1:0] recon_row;
  logic                          recon_last_tile;

  ysr_gram #(
      .Cfg(Cfg),
      .tile_req_t(tile_req_t),
      .tile_rsp_t(tile_rsp_t)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .start(gram_start),
      .mode(gram_mode),
      .cancel(unit_abort),
      .job_ctx(job_ctx),
      .job_tag(job_tag),
      .ring_base(job_ring_base),
      .ring_frames(job_ring_frames),
      .frames(job_frames),
      .tiles(job_tiles),
      .pairs(pairs),
      .reconstruct(job_filter.ensemble || job_filter.velocity),
      .columns(selected),
      .proj_hold(proj_hold),
      .done(gram_done),
      .tile_done(gram_tile_done),
      .tile_req_valid(tile_req_valid),
      .tile_req_ready(tile_req_ready),
      .tile_req(tile_req),
      .tile_rsp_valid(tile_rsp_valid),
      .tile_rsp(tile_rsp),
      .reads_pending(reads_pending),
      .tag_pending(tag_pending),
      .g_rd_valid(g_rd_valid),
      .g_rd_row(g_rd_row),
      .g_rd_col(g_rd_col),
      .g_rd_data(g_rd_data),
      .g_wr_valid(g_wr_valid),
      .g_wr_row(g_wr_row),
      .g_wr_col(g_wr_col),
      .g_wr_mask(g_wr_mask),
      .g_wr_data(g_wr_data),
      .coef_req_valid(coef_req_valid),
      .coef_req_pair(coef_req_pair),
      .coef_req_row(coef_req_row),
      .coef(coef),
      .recon_req_valid(recon_req_valid),
      .recon_req_first(recon_req_first),
      .recon_req_row(recon_req_row),
      .recon_req_column(recon_req_column),
      .coef_row(coef_row),
      .vector(vector),
      .recon_pass_ready(recon_pass_ready),
      .recon_tile_ready(recon_tile_ready),
      .proj_valid(proj_valid),
      .proj_first_pass(proj_first_pass),
      .proj_last_pass(proj_last_pass),
      .proj_last_tile(proj_last_tile),
      .proj_pair(proj_pair),
      .proj_acc(proj_acc),
      .proj_bank_free(proj_bank_free),
      .recon_valid(recon_valid),
      .recon_row(recon_row),
      .recon_last_tile(recon_last_tile)
  );

  // eigensolver and its store
  logic                p_rd_valid;
  logic   [FrameW-1:0] p_rd_row;
  logic   [FrameW-1:0] p_rd_row_b;
  logic   [FrameW-1:0] p_rd_col_a;
  logic   [FrameW-1:0] p_rd_col_b;
  cfp32_t              p_rd_a;
  cfp32_t              p_rd_b;
  logic                p_diag_valid;
  logic   [FrameW-1:0] p_diag_index;
  logic   [ Fp32W-1:0] p_diag;
  logic                jacobi_stopped;
  logic                jacobi_busy;
  logic   [      31:0] stat_steps;
  logic   [      31:0] stat_skips;
  logic   [      31:0] stat_cycles;
  logic   [      31:0] stat_equal;
  // save and restore are not connected yet
  logic                jacobi_held;
  solver_state_t       jacobi_held_state;
  logic                jacobi_save_valid;
  logic [AxiDataW-1:0] jacobi_save_data;
  logic                jacobi_save_last;
  logic                jacobi_restore_ready;

  ysr_eigensolver #(
      .Cfg(Cfg)
  ) u_eigen (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(jacobi_start_valid),
      .start_ready(jacobi_start_ready),
      .start_size(job_frames),
      .start_threshold(job_threshold),
      .start_tolerance(job_tolerance),
      .start_sweep_limit(job_sweeps),
      .start_resume(1'b0),
      .start_state('0),
      .kill(unit_abort),
      .done(jacobi_done),
      .done_sweeps(jacobi_sweeps),
      .done_offdiag(jacobi_offdiag),
      .stopped(jacobi_stopped),
      .busy(jacobi_busy),
      .hold_request(1'b0),
      .held(jacobi_held),
      .held_state(jacobi_held_state),
      .save_valid(jacobi_save_valid),
      .save_ready(1'b0),
      .save_data(jacobi_save_data),
      .save_last(jacobi_save_last),
      .hold_release(1'b0),
      .hold_continue(1'b0),
      .restore_valid(1'b0),
      .restore_ready(jacobi_restore_ready),
      .restore_data('0),
      .g_rd_valid(g_rd_valid),
      .g_rd_row(g_rd_row),
      .g_rd_col(g_rd_col),
      .g_rd_data(g_rd_data),
      .g_wr_valid(g_wr_valid),
      .g_wr_row(g_wr_row),
      .g_wr_col(g_wr_col),
      .g_wr_mask(g_wr_mask),
      .g_wr_data(g_wr_data),
      .p_rd_valid(p_rd_valid),
      .p_rd_row(p_rd_row),
      .p_rd_row_b(p_rd_row_b),
      .p_rd_col_a(p_rd_col_a),
      .p_rd_col_b(p_rd_col_b),
      .p_rd_a(p_rd_a),
      .p_rd_b(p_rd_b),
      .p_diag_valid(p_diag_valid),
      .p_diag_index(p_diag_index),
      .p_diag(p_diag),
      .stat_steps(stat_steps),
      .stat_skips(stat_skips),
      .stat_cycles(stat_cycles),
      .stat_equal(stat_equal)
  );

  // subspace selection and power Doppler
  logic power_start;

  assign power_start = gram_start && (gram_mode == ModeProject);

  ysr_pd #(
      .Cfg(Cfg),
      .image_beat_t(image_beat_t),
      .filt_beat_t(filt_beat_t)
  ) u_pd (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(unit_abort),
      .job_ctx(job_ctx),
      .frames(job_frames),
      .lo(job_lo),
      .hi(job_hi),
      .rank_start(rank_start),
      .rank_done(rank_done),
      .power_start(power_start),
      .pairs(pairs),
      .selected(selected),
      .filter(job_filter),
      .tail_pixels(job_tail),
      .adaptive(job_adaptive),
      .adapt(job_adapt),
      .cutoff_start(cutoff_start),
      .cutoff_pass_done(cutoff_pass_done),
      .cutoff_done(cutoff_done),
      .cutoff_lo(cutoff_lo),
      .cutoff_hi(cutoff_hi),
      .record_start(record_start),
      .p_rd_valid(p_rd_valid),
      .p_rd_row(p_rd_row),
      .p_rd_row_b(p_rd_row_b),
      .p_rd_col_a(p_rd_col_a),
      .p_rd_col_b(p_rd_col_b),
      .p_rd_a(p_rd_a),
      .p_rd_b(p_rd_b),
      .p_diag_valid(p_diag_valid),
      .p_diag_index(p_diag_index),
      .p_diag(p_diag),
      .coef_req_valid(coef_req_valid),
      .coef_req_pair(coef_req_pair),
      .coef_req_row(coef_req_row),
      .coef(coef),
      .recon_req_valid(recon_req_valid),
      .recon_req_first(recon_req_first),
      .recon_req_row(recon_req_row),
      .recon_req_column(recon_req_column),
      .coef_row(coef_row),
      .vector(vector),
      .recon_pass_ready(recon_pass_ready),
      .recon_tile_ready(recon_tile_ready),
      .recon_hold(recon_hold),
      .recon_idle(recon_idle),
      .proj_valid(proj_valid),
      .proj_first_pass(proj_first_pass),
      .proj_last_pass(proj_last_pass),
      .proj_last_tile(proj_last_tile),
      .proj_pair(proj_pair),
      .proj_acc(proj_acc),
      .proj_bank_free(proj_bank_free),
      .recon_valid(recon_valid),
      .recon_row(recon_row),
      .recon_last_tile(recon_last_tile),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(image_beat),
      .image_done(image_done),
      .filt_valid(filt_valid),
      .filt_ready(filt_ready),
      .filt_beat(filt_beat),
      .filt_done(filt_done)
  );

  // the kill code only matters to the registers
  logic unused_inputs;
  assign unused_inputs = ^{kill_event, jacobi_stopped, jacobi_busy, stat_steps, stat_skips, stat_cycles, stat_equal,
      jacobi_held, jacobi_held_state, jacobi_save_valid, jacobi_save_data, jacobi_save_last, jacobi_restore_ready};

`ifndef SYNTHESIS
  tile_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_req_valid && !tile_req_ready && !unit_abort |=> tile_req_valid && $stable(
      tile_req
  ));

  // an abort withdraws a beat that waits for ready
  image_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid && !image_ready && !unit_abort |=> unit_abort || (image_valid && $stable(
      image_beat
  )));

  filt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_valid && !filt_ready && !unit_abort |=> unit_abort || (filt_valid && $stable(
      filt_beat
  )));

  idle_while_reset :
  assert property (@(posedge clk) !rst_n |-> !tile_req_valid && !image_valid && !release_valid && !filt_valid);
`endif

endmodule
