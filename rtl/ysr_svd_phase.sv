module ysr_svd_phase
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts
) (
    input logic clk,
    input logic rst_n,

    // selection and the running job's context
    input  logic               do_select,
    input  ctx_t               select_ctx,
    input  logic               select_resume,
    input  logic               kill_valid,
    input  ctx_t               kill_ctx,
    input  logic               job_stopping,
    input  logic               job_recon,
    input  logic               job_filtered,
    input  logic               job_adaptive,
    output ctx_t               job_ctx,
    output logic [JobTagW-1:0] job_tag,
    output logic [        3:0] phase,
    output logic               idle,
    output logic               job_active,
    output logic               job_aborted,
    output logic               job_end,
    output logic               job_release,
    output logic               launching,
    output logic               cutoff_chosen,

    // phase control
    output logic                   unit_abort,
    output logic                   gram_start,
    output gram_mode_e             gram_mode,
    input  logic                   gram_done,
    input  logic                   gram_tile_done,
    output logic                   jacobi_start_valid,
    input  logic                   jacobi_start_ready,
    input  logic                   jacobi_done,
    input  logic       [      4:0] jacobi_sweeps,
    input  logic       [Fp32W-1:0] jacobi_offdiag,
    output logic                   rank_start,
    input  logic                   rank_done,
    output logic                   cutoff_start,
    input  logic                   cutoff_pass_done,
    input  logic                   cutoff_done,
    output logic                   proj_hold,
    output logic                   record_start,
    output logic                   recon_hold,
    input  logic                   recon_idle,
    input  logic                   image_done,
    input  logic                   filt_done,
    output logic                   image_start_valid,
    output logic                   image_abort_valid,
    output logic                   filt_start_valid,
    output logic                   filt_abort_valid,
    output logic                   result_valid,
    output ctx_t                   result_ctx,
    output logic       [      4:0] result_sweeps,
    output logic       [Fp32W-1:0] result_offdiag,

    // preemption
    input  logic                preempt_wanted,
    output logic                jacobi_hold_request,
    output logic                jacobi_hold_release,
    output logic                jacobi_hold_continue,
    input  logic                jacobi_held,
    input  logic [         4:0] jacobi_held_sweeps,
    output logic                save_start,
    output logic                save_abort,
    input  logic                save_issued_valid,
    input  ctx_t                save_issued_ctx,
    input  logic                save_cut_valid,
    input  ctx_t                save_cut_ctx,
    input  logic                restore_header_ok,
    input  logic                restore_header_bad,
    output logic                job_resume,
    output logic                suspending,
    output logic [         4:0] held_sweeps,
    output logic [Contexts-1:0] job_suspended,
    output logic [Contexts-1:0] job_resumed,
    output logic [Contexts-1:0] save_cut_count
);

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseLaunch,
    PhaseGram,
    PhaseJacobi,
    PhaseRank,
    PhaseProject,
    PhaseEnd,
    PhaseCutoff,
    PhaseSave,
    PhaseRestore
  } phase_e;

  phase_e phase_q;
  logic   job_aborted_q;
  logic   image_open_q;
  logic   filt_open_q;
  logic   jacobi_launched_q;
  logic   job_resume_q;
  logic   job_cut_q;
  logic   suspending_q;
  logic   header_bad_q;

  assign phase = phase_q;
  assign idle = (phase_q == PhaseIdle);
  assign job_active = (phase_q != PhaseIdle);
  assign job_aborted = job_aborted_q;
  assign job_end = (phase_q == PhaseEnd);
  assign job_release = job_end && !job_aborted_q && !suspending_q;
  assign launching = (phase_q == PhaseLaunch);
  assign cutoff_chosen = (phase_q == PhaseCutoff) && cutoff_done;
  assign job_resume = job_resume_q;
  assign suspending = suspending_q;

  // kill and run clear against the running job
  logic kill_hit;
  logic abandon_now;
  logic abort_now;
  logic stopping_job;
  logic tile_ended_q;

  assign kill_hit = kill_valid && job_active && (kill_ctx == job_ctx) && !job_aborted_q && (phase_q != PhaseEnd);
  assign stopping_job = job_active && job_stopping && !job_aborted_q && (phase_q != PhaseEnd);
  always_comb begin
    abandon_now = 1'b0;
    if (stopping_job) begin
      unique case (phase_q)
        PhaseLaunch, PhaseJacobi, PhaseRank, PhaseSave, PhaseRestore: abandon_now = 1'b1;
        PhaseCutoff: abandon_now = cutoff_pass_done || cutoff_done;
        PhaseGram: abandon_now = gram_tile_done;
        PhaseProject: abandon_now = job_recon ? (tile_ended_q && recon_idle) : gram_tile_done;
        default: abandon_now = 1'b0;
      endcase
    end
  end
  assign abort_now = kill_hit || abandon_now;

  // A run clear lets the tile in use finish its reconstruction, and the abort waits until every beat of it
  // has left. Meanwhile the next tile may run its projection but must not start a reconstruction pass.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_ended_q <= 1'b0;
    end else if (phase_q != PhaseProject) begin
      tile_ended_q <= 1'b0;
    end else if (stopping_job && job_recon && gram_tile_done) begin
      tile_ended_q <= 1'b1;
    end
  end

  assign recon_hold = tile_ended_q;

  // The solver samples the hold request only at the end of a sweep that another sweep follows. The values
  // behind it are at most six cycles old there, within the eight that the decision allows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jacobi_hold_request <= 1'b0;
    end else begin
      jacobi_hold_request <= preempt_wanted && (phase_q == PhaseJacobi) && jacobi_launched_q && !job_cut_q &&
          !job_aborted_q && !job_stopping;
    end
  end

  // phase sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
      job_ctx <= '0;
      job_tag <= '0;
      job_aborted_q <= 1'b0;
      image_open_q <= 1'b0;
      filt_open_q <= 1'b0;
      jacobi_launched_q <= 1'b0;
      job_resume_q <= 1'b0;
      job_cut_q <= 1'b0;
      suspending_q <= 1'b0;
      header_bad_q <= 1'b0;
      held_sweeps <= '0;
      gram_start <= 1'b0;
      gram_mode <= ModeGram;
      rank_start <= 1'b0;
      cutoff_start <= 1'b0;
      record_start <= 1'b0;
      unit_abort <= 1'b0;
      image_start_valid <= 1'b0;
      image_abort_valid <= 1'b0;
      filt_start_valid <= 1'b0;
      filt_abort_valid <= 1'b0;
      result_valid <= 1'b0;
      jacobi_hold_release <= 1'b0;
      jacobi_hold_continue <= 1'b0;
      save_start <= 1'b0;
      save_abort <= 1'b0;
      job_suspended <= '0;
      job_resumed <= '0;
      save_cut_count <= '0;
    end else begin
      gram_start <= 1'b0;
      rank_start <= 1'b0;
      cutoff_start <= 1'b0;
      record_start <= 1'b0;
      unit_abort <= 1'b0;
      image_start_valid <= 1'b0;
      image_abort_valid <= 1'b0;
      filt_start_valid <= 1'b0;
      filt_abort_valid <= 1'b0;
      result_valid <= 1'b0;
      jacobi_hold_release <= 1'b0;
      jacobi_hold_continue <= 1'b0;
      save_start <= 1'b0;
      save_abort <= 1'b0;
      job_suspended <= '0;
      job_resumed <= '0;
      save_cut_count <= '0;

      if (abort_now) begin
        unit_abort <= 1'b1;
        image_abort_valid <= image_open_q && !image_done;
        image_open_q <= 1'b0;
        filt_abort_valid <= filt_open_q && !filt_done;
        filt_open_q <= 1'b0;
        save_abort <= (phase_q == PhaseSave);
        job_aborted_q <= 1'b1;
        jacobi_launched_q <= 1'b0;
        phase_q <= PhaseEnd;
      end else begin
        unique case (phase_q)
          PhaseIdle: begin
            if (do_select) begin
              job_ctx <= select_ctx;
              job_tag <= job_tag + 1'b1;
              job_resume_q <= select_resume;
              job_cut_q <= 1'b0;
              header_bad_q <= 1'b0;
              // dead follows a kill by one cycle, so a kill that meets the selection ends the job unlaunched
              if (kill_valid && (kill_ctx == select_ctx)) begin
                job_aborted_q <= 1'b1;
                phase_q <= PhaseEnd;
              end else begin
                job_aborted_q <= 1'b0;
                phase_q <= PhaseLaunch;
              end
            end
          end
          // a resumed job reads its save in place of the Gram phase
          PhaseLaunch: begin
            gram_start <= 1'b1;
            if (job_resume_q) begin
              gram_mode <= ModeRestore;
              job_resumed[job_ctx] <= 1'b1;
              phase_q <= PhaseRestore;
            end else begin
              gram_mode <= ModeGram;
              phase_q   <= PhaseGram;
            end
          end
          PhaseGram: begin
            if (gram_done) begin
              phase_q <= PhaseJacobi;
            end
          end
          // a bad header is followed by the kill of the context, which ends the job
          PhaseRestore: begin
            if (restore_header_bad) begin
              header_bad_q <= 1'b1;
            end else if (restore_header_ok && !header_bad_q) begin
              phase_q <= PhaseJacobi;
            end
          end
          PhaseJacobi: begin
            if (jacobi_start_valid && jacobi_start_ready) begin
              jacobi_launched_q <= 1'b1;
            end
            if (jacobi_done && jacobi_launched_q) begin
              jacobi_launched_q <= 1'b0;
              result_valid <= 1'b1;
              rank_start <= 1'b1;
              phase_q <= PhaseRank;
            end else if (jacobi_held && jacobi_launched_q) begin
              // the solver holds only on request, so every hold is a preemption
              save_start <= 1'b1;
              held_sweeps <= jacobi_held_sweeps;
              phase_q <= PhaseSave;
            end
          end
          // the store stays with the job until the last burst of its save has been issued
          PhaseSave: begin
            if (save_issued_valid && (save_issued_ctx == job_ctx)) begin
              jacobi_hold_release <= 1'b1;
              jacobi_launched_q <= 1'b0;
              job_suspended[job_ctx] <= 1'b1;
              suspending_q <= 1'b1;
              phase_q <= PhaseEnd;
            end else if (save_cut_valid && (save_cut_ctx == job_ctx)) begin
              jacobi_hold_continue <= 1'b1;
              save_abort <= 1'b1;
              save_cut_count[job_ctx] <= 1'b1;
              job_cut_q <= 1'b1;
              phase_q <= PhaseJacobi;
            end
          end
          PhaseRank: begin
            if (rank_done) begin
              gram_start <= 1'b1;
              gram_mode  <= ModeProject;
              if (job_adaptive) begin
                cutoff_start <= 1'b1;
                phase_q <= PhaseCutoff;
              end else begin
                image_start_valid <= 1'b1;
                image_open_q <= 1'b1;
                filt_start_valid <= job_filtered;
                filt_open_q <= job_filtered;
                phase_q <= PhaseProject;
              end
            end
          end
          // the projection's first tile is fetched meanwhile and waits for the chosen cutoffs
          PhaseCutoff: begin
            if (cutoff_done) begin
              record_start <= 1'b1;
              image_start_valid <= 1'b1;
              image_open_q <= 1'b1;
              filt_start_valid <= job_filtered;
              filt_open_q <= job_filtered;
              phase_q <= PhaseProject;
            end
          end
          // the job ends when its image and its filtered ensemble have both left
          PhaseProject: begin
            if (image_done) begin
              image_open_q <= 1'b0;
            end
            if (filt_done) begin
              filt_open_q <= 1'b0;
            end
            if ((image_done || !image_open_q) && (filt_done || !filt_open_q)) begin
              phase_q <= PhaseEnd;
            end
          end
          PhaseEnd: begin
            job_resume_q <= 1'b0;
            suspending_q <= 1'b0;
            phase_q <= PhaseIdle;
          end
          default: phase_q <= PhaseIdle;
        endcase
      end
    end
  end

  assign jacobi_start_valid = (phase_q == PhaseJacobi) && !jacobi_launched_q;
  assign proj_hold = (phase_q == PhaseCutoff);

  always_ff @(posedge clk) begin
    if (jacobi_done && jacobi_launched_q && (phase_q == PhaseJacobi)) begin
      result_ctx <= job_ctx;
      result_sweeps <= jacobi_sweeps;
      result_offdiag <= jacobi_offdiag;
    end
  end

`ifndef SYNTHESIS
  select_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) do_select |-> phase_q == PhaseIdle);

  jacobi_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jacobi_start_valid && !jacobi_start_ready && !abort_now |=> jacobi_start_valid);

  one_job_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && $past(
      job_active
  ) |-> $stable(
      job_ctx
  ) && $stable(
      job_tag
  ))
  else $error("ysr_svd_phase: job changed while one was running");

  job_opens_at_launch :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !$past(
      job_active
  ) |-> (phase_q == PhaseLaunch) || (phase_q == PhaseEnd && job_aborted_q))
  else $error("ysr_svd_phase: job opened in a phase other than launch");

  unit_starts_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!gram_start || phase_q inside {PhaseGram, PhaseProject, PhaseCutoff, PhaseRestore}) &&
      (!rank_start || phase_q == PhaseRank) && (!image_start_valid || phase_q == PhaseProject) &&
      (!filt_start_valid || phase_q == PhaseProject) && (!cutoff_start || phase_q == PhaseCutoff))
  else $error("ysr_svd_phase: unit started outside its phase");

  restore_only_resumed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gram_start && gram_mode == ModeRestore) |-> job_resume_q && phase_q == PhaseRestore);

  cutoff_only_adaptive :
  assert property (@(posedge clk) disable iff (!rst_n) (phase_q == PhaseCutoff) |-> job_adaptive)
  else $error("ysr_svd_phase: cutoff phase in a job with every test off");

  filt_start_with_image :
  assert property (@(posedge clk) disable iff (!rst_n) filt_start_valid |-> image_start_valid && job_filtered);

  run_clear_waits_for_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopping_job && job_recon && gram_tile_done && (phase_q == PhaseProject) |=> !recon_idle)
  else $error("ysr_svd_phase: a tile ended with no reconstruction beat left to wait for");

  kill_aborts_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && ((job_active && phase_q != PhaseEnd && kill_ctx == job_ctx) ||
                     (do_select && kill_ctx == select_ctx)) |=> job_aborted_q)
  else $error("ysr_svd_phase: job of a killed context was not aborted");

  hand_over_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) jacobi_hold_release |-> $past(
      save_issued_valid && save_issued_ctx == job_ctx && phase_q == PhaseSave
  ))
  else $error("ysr_svd_phase: store handed over before the save was issued");

  no_hold_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n) job_cut_q |-> !jacobi_hold_request)
  else $error("ysr_svd_phase: a job whose save was cut was held again");

  hold_ends_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(jacobi_hold_release && jacobi_hold_continue));
`endif

`ifdef FORMAL
  logic job_active_last;
  ctx_t job_ctx_last;
  logic [JobTagW-1:0] job_tag_last;
  logic issued_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_last <= 1'b0;
      job_ctx_last <= '0;
      job_tag_last <= '0;
      issued_last <= 1'b0;
    end else begin
      job_active_last <= job_active;
      job_ctx_last <= job_ctx;
      job_tag_last <= job_tag;
      issued_last <= save_issued_valid && save_issued_ctx == job_ctx && phase_q == PhaseSave;
    end
  end

  always_comb begin
    if (rst_n) begin
      one_job_at_a_time_proof :
      assert (!(job_active && job_active_last) || (job_ctx == job_ctx_last && job_tag == job_tag_last));
      job_opens_at_launch_proof :
      assert (!(job_active && !job_active_last) || phase_q == PhaseLaunch || (phase_q == PhaseEnd && job_aborted_q));
      select_only_idle_proof : assert (!do_select || phase_q == PhaseIdle);
      unit_starts_inside_job_proof :
      assert ((!gram_start || phase_q == PhaseGram || phase_q == PhaseProject || phase_q == PhaseCutoff ||
               phase_q == PhaseRestore) &&
              (!rank_start || phase_q == PhaseRank) &&
              (!image_start_valid || phase_q == PhaseProject));
      hand_over_after_issue_proof : assert (!jacobi_hold_release || issued_last);
      no_hold_after_cut_proof : assert (!job_cut_q || !jacobi_hold_request);
    end
  end
`endif

endmodule
