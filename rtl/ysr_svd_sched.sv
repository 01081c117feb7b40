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
    output logic                      unit_abort,
    output logic                      gram_start,
    output gram_mode_e                gram_mode,
    input  logic                      gram_done,
    input  logic                      gram_tile_done,
    output logic                      jacobi_start_valid,
    input  logic                      jacobi_start_ready,
    input  logic                      jacobi_done,
    input  logic       [         4:0] jacobi_sweeps,
    input  logic       [   Fp32W-1:0] jacobi_offdiag,
    output logic                      rank_start,
    input  logic                      rank_done,
    output logic                      cutoff_start,
    input  logic                      cutoff_pass_done,
    input  logic                      cutoff_done,
    input  logic       [FrameCountW-1:0] cutoff_lo,
    input  logic       [FrameCountW-1:0] cutoff_hi,
    output logic                      proj_hold,
    output logic                      record_start,
    output logic                      recon_hold,
    input  logic                      recon_idle,
    input  logic                      image_done,
    input  logic                      filt_done,
    input  logic       [Contexts-1:0] reads_pending,
    input  logic       [TagCount-1:0] tag_pending,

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
    output logic [Contexts-1:0] busy,
    output logic                engine_busy,
    output logic [Contexts-1:0] cycle_served,
    output logic [Contexts-1:0] job_completed,
    output logic [FrameCountW-1:0] chosen_lo,
    output logic [FrameCountW-1:0] chosen_hi,
    output logic                result_valid,
    output ctx_t                result_ctx,
    output logic [         4:0] result_sweeps,
    output logic [   Fp32W-1:0] result_offdiag
);

  localparam int unsigned TreeLatency = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int unsigned SettleW = 3;
  localparam logic [VirtualTimeW-1:0] TimeMax = '1;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseLaunch,
    PhaseGram,
    PhaseJacobi,
    PhaseRank,
    PhaseProject,
    PhaseEnd,
    PhaseCutoff
  } phase_e;

  phase_e                    phase_q;
  svd_cfg_t                  svd_cfg_q         [Contexts];

  // per-context ensemble state
  logic   [  RingCountW-1:0] ready_q           [Contexts];
  logic   [ FrameCountW-1:0] to_ready_q        [Contexts];
  logic   [  RingCountW-1:0] held_q            [Contexts];
  logic   [  RingCountW-1:0] owed_q            [Contexts];
  logic   [       RingW-1:0] base_q            [Contexts];
  logic   [    Contexts-1:0] base_known_q;
  logic   [FrameNumberW-1:0] first_frame_q     [Contexts];
  logic   [    Contexts-1:0] stopping_q;

  // virtual time
  logic   [VirtualTimeW-1:0] vtime_q           [Contexts];
  logic   [    Contexts-1:0] pending_q;
  logic   [    Contexts-1:0] backlog_q;
  logic   [     SettleW-1:0] settle_q;
  logic   [VirtualTimeW-1:0] charge_q;
  logic   [     StrideW-1:0] stride_q;
  logic   [     StrideW-1:0] stride_rom        [     256];

  // job
  logic                      job_active;
  logic                      job_aborted_q;
  logic                      image_open_q;
  logic                      filt_open_q;
  logic                      jacobi_launched_q;
  logic   [    GridDimW-1:0] job_cols_q;
  logic   [    GridDimW-1:0] job_rows_q;
  logic   [FrameNumberW-1:0] job_first_frame_q;
  logic   [ FrameCountW-1:0] job_hop_q;
  logic   [ FrameCountW-1:0] chosen_lo_q;
  logic   [ FrameCountW-1:0] chosen_hi_q;
  logic   [RecordBeatsW-1:0] record_beats_q;

  // The settings change only while their context is stopped, and a run set comes at least three cycles after
  // a register write, so the register stage is never seen by a job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        svd_cfg_q[c] <= '0;
      end
    end else begin
      svd_cfg_q <= svd_cfg;
    end
  end

  for (genvar w = 0; w < 256; w++) begin : g_stride
    assign stride_rom[w] = stride_of(w);
  end

  assign job_active  = (phase_q != PhaseIdle);
  assign engine_busy = job_active;

  // context masks
  logic [Contexts-1:0] job_is;
  logic [Contexts-1:0] ready_any;
  logic [Contexts-1:0] backlog;
  logic [Contexts-1:0] eligible;
  logic [Contexts-1:0] minimum_set;

  for (genvar c = 0; c < Contexts; c++) begin : g_mask
    assign job_is[c] = job_active && (job_ctx == ctx_t'(c));
    assign ready_any[c] = (ready_q[c] != '0);
    assign backlog[c] = run[c] && !dead[c] && !stopping_q[c] && (ready_any[c] || job_is[c]);
    assign eligible[c] = run[c] && !dead[c] && !stopping_q[c] && ready_any[c] && !pending_q[c];
    assign minimum_set[c] = backlog[c] && !pending_q[c];
  end

  // least virtual time among eligible and among settled backlogged contexts
  logic                    select_valid;
  logic [VirtualTimeW-1:0] select_value;
  logic [   CtxIndexW-1:0] select_index;
  logic                    floor_valid;
  logic [VirtualTimeW-1:0] floor_value;
  logic [   CtxIndexW-1:0] floor_index;

  ysr_min_tree #(
      .Count(Contexts),
      .Width(VirtualTimeW)
  ) u_select_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eligible),
      .in_value(vtime_q),
      .out_valid(select_valid),
      .out_value(select_value),
      .out_index(select_index)
  );

  ysr_min_tree #(
      .Count(Contexts),
      .Width(VirtualTimeW)
  ) u_floor_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(minimum_set),
      .in_value(vtime_q),
      .out_valid(floor_valid),
      .out_value(floor_value),
      .out_index(floor_index)
  );

  // scheduling decision, one action per cycle
  logic settled;
  logic do_charge;
  logic do_lift;
  logic do_normalize;
  logic do_select;
  ctx_t select_ctx;
  logic [JobTagW-1:0] next_tag;

  assign settled = (settle_q == SettleW'(TreeLatency + 1));
  assign select_ctx = ctx_t'(select_index);
  assign next_tag = job_tag + 1'b1;
  assign do_charge = (phase_q == PhaseEnd);
  assign do_lift = !do_charge && settled && (pending_q != '0);
  assign do_normalize = !do_charge && settled && (pending_q == '0) && floor_valid && (floor_value != '0);
  assign do_select = !do_charge && settled && (pending_q == '0) && !(floor_valid && floor_value != '0) &&
      (phase_q == PhaseIdle) && select_valid && eligible[select_index] && !tag_pending[next_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        vtime_q[c] <= '0;
      end
      pending_q <= '0;
      backlog_q <= '0;
      settle_q  <= '0;
    end else begin
      backlog_q <= backlog;

      // a context that becomes backlogged or starts running waits for its lift
      pending_q <= (pending_q | (backlog & ~backlog_q) | run_set) & ~(do_lift ? pending_q : '0);

      if (do_charge || do_lift || do_normalize || (backlog != backlog_q) || (run_set != '0)) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + 1'b1;
      end

      for (int c = 0; c < Contexts; c++) begin
        if (do_charge && (job_ctx == ctx_t'(c))) begin
          vtime_q[c] <= (vtime_q[c] > TimeMax - charge_q) ? TimeMax : vtime_q[c] + charge_q;
        end else if (do_lift && pending_q[c] && floor_valid && (vtime_q[c] < floor_value)) begin
          vtime_q[c] <= floor_value;
        end else if (do_normalize) begin
          vtime_q[c] <= (vtime_q[c] > floor_value) ? vtime_q[c] - floor_value : '0;
        end
      end
    end
  end

  // charge of the running job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= '0;
      stride_q <= '0;
    end else if (do_select) begin
      charge_q <= '0;
      stride_q <= stride_rom[weight[select_index]];
    end else if (job_active && !do_charge) begin
      charge_q <= charge_q + VirtualTimeW'(stride_q);
    end
  end

  // kill and run clear against the running job
  logic kill_hit;
  logic abandon_now;
  logic abort_now;
  logic stopping_job;
  logic recon_on;
  logic tile_ended_q;

  assign kill_hit = kill_valid && job_active && (kill_ctx == job_ctx) && !job_aborted_q && (phase_q != PhaseEnd);
  assign stopping_job = job_active && stopping_q[job_ctx] && !job_aborted_q && (phase_q != PhaseEnd);
  assign recon_on = job_filter.ensemble || job_filter.velocity;
  always_comb begin
    abandon_now = 1'b0;
    if (stopping_job) begin
      unique case (phase_q)
        PhaseLaunch, PhaseJacobi, PhaseRank: abandon_now = 1'b1;
        PhaseCutoff: abandon_now = cutoff_pass_done || cutoff_done;
        PhaseGram: abandon_now = gram_tile_done;
        PhaseProject: abandon_now = recon_on ? (tile_ended_q && recon_idle) : gram_tile_done;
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
    end else if (stopping_job && recon_on && gram_tile_done) begin
      tile_ended_q <= 1'b1;
    end
  end

  assign recon_hold = tile_ended_q;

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

      if (abort_now) begin
        unit_abort <= 1'b1;
        image_abort_valid <= image_open_q && !image_done;
        image_open_q <= 1'b0;
        filt_abort_valid <= filt_open_q && !filt_done;
        filt_open_q <= 1'b0;
        job_aborted_q <= 1'b1;
        jacobi_launched_q <= 1'b0;
        phase_q <= PhaseEnd;
      end else begin
        unique case (phase_q)
          PhaseIdle: begin
            if (do_select) begin
              job_ctx <= select_ctx;
              job_tag <= next_tag;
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
          PhaseLaunch: begin
            gram_start <= 1'b1;
            gram_mode <= ModeGram;
            phase_q <= PhaseGram;
          end
          PhaseGram: begin
            if (gram_done) begin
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
            end
          end
          PhaseRank: begin
            if (rank_done) begin
              gram_start <= 1'b1;
              gram_mode <= ModeProject;
              if (job_adaptive) begin
                cutoff_start <= 1'b1;
                phase_q <= PhaseCutoff;
              end else begin
                image_start_valid <= 1'b1;
                image_open_q <= 1'b1;
                filt_start_valid <= job_filter.ensemble;
                filt_open_q <= job_filter.ensemble;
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
              filt_start_valid <= job_filter.ensemble;
              filt_open_q <= job_filter.ensemble;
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
            phase_q <= PhaseIdle;
          end
          default: phase_q <= PhaseIdle;
        endcase
      end
    end
  end

  assign jacobi_start_valid = (phase_q == PhaseJacobi) && !jacobi_launched_q;
  assign proj_hold = (phase_q == PhaseCutoff);

  // the filter and cutoff settings steer the stream starts and the tile handshake, so they are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_filter <= '0;
      job_adapt <= '0;
      chosen_lo_q <= '0;
      chosen_hi_q <= '0;
    end else if (do_select) begin
      job_filter <= filter_cfg[select_index];
      job_adapt <= adapt_cfg[select_index];
      chosen_lo_q <= svd_cfg_q[select_index].lo;
      chosen_hi_q <= svd_cfg_q[select_index].hi;
    end else if (phase_q == PhaseCutoff && cutoff_done) begin
      chosen_lo_q <= cutoff_lo;
      chosen_hi_q <= cutoff_hi;
    end
  end

  assign job_adaptive = job_adapt.depth_en || job_adapt.doppler_en || job_adapt.floor_en;
  assign chosen_lo = chosen_lo_q;
  assign chosen_hi = chosen_hi_q;

  // job settings, captured at selection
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
      job_ring_base <= base_q[select_index];
      job_first_frame_q <= first_frame_q[select_index];
      job_cols_q <= acq_cfg[select_index].cols;
      job_rows_q <= acq_cfg[select_index].rows;
    end
    if (phase_q == PhaseLaunch) begin
      record_beats_q <= RecordBeatsW'(((RecordHeaderBytes + RecordEntryBytes * 32'(job_frames) + 255) >> 8) << 2);
      job_tiles <= TileCountW'(((2 * GridDimW)'(job_cols_q) * (2 * GridDimW)'(job_rows_q) +
          (2 * GridDimW)'(Cfg.tile_pixels - 1)) >> $clog2(
          Cfg.tile_pixels
      ));
      job_tail <= $clog2(Cfg.tile_pixels)'(job_cols_q * job_rows_q);
    end
  end

  assign image_start_ctx      = job_ctx;
  assign image_start_frame    = job_first_frame_q;
  assign image_start_velocity = job_filter.velocity;
  assign image_start_record = job_adaptive;
  assign image_start_record_beats = record_beats_q;
  assign image_abort_ctx      = job_ctx;
  assign filt_start_ctx       = job_ctx;
  assign filt_start_frames    = job_frames;
  assign filt_abort_ctx       = job_ctx;

  always_ff @(posedge clk) begin
    if (jacobi_done && jacobi_launched_q && (phase_q == PhaseJacobi)) begin
      result_ctx <= job_ctx;
      result_sweeps <= jacobi_sweeps;
      result_offdiag <= jacobi_offdiag;
    end
  end

  // ensemble bookkeeping and ring release
  logic                 job_release;
  logic [ Contexts-1:0] release_all;
  logic                 release_pick_valid;
  logic [CtxIndexW-1:0] release_pick;

  assign job_release = do_charge && !job_aborted_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_release_all
    assign release_all[c] = stopping_q[c] && !job_is[c] && !reads_pending[c];
  end

  always_comb begin
    release_pick_valid = 1'b0;
    release_pick = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (owed_q[c] != '0) begin
        release_pick_valid = 1'b1;
        release_pick = CtxIndexW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        ready_q[c] <= '0;
        to_ready_q[c] <= '0;
        held_q[c] <= '0;
        owed_q[c] <= '0;
        base_q[c] <= '0;
        first_frame_q[c] <= '0;
      end
      stopping_q <= '0;
      base_known_q <= '0;
      release_valid <= 1'b0;
      release_data <= '0;
    end else begin
      release_valid <= release_pick_valid;
      release_data.ctx <= ctx_t'(release_pick);
      release_data.count <= owed_q[release_pick];

      for (int c = 0; c < Contexts; c++) begin
        logic frame_hit;
        logic frame_held;
        logic [RingCountW-1:0] owed_next;
        logic [RingCountW-1:0] held_next;
        logic [RingCountW-1:0] ready_next;
        logic [FrameCountW-1:0] to_ready_next;
        logic [RingW-1:0] base_next;
        logic base_known_next;
        logic [FrameNumberW-1:0] first_next;
        logic [RingCountW:0] base_sum;
        logic [FrameCountW-1:0] frames_now;
        logic [FrameCountW-1:0] hop_now;

        frame_hit = frame_valid && (frame_event.ctx == ctx_t'(c));
        frame_held = frame_hit && run[c] && !stopping_q[c];
        owed_next = (release_pick_valid && (release_pick == CtxIndexW'(c))) ? '0 : owed_q[c];
        held_next = held_q[c];
        ready_next = ready_q[c];
        to_ready_next = to_ready_q[c];
        base_next = base_q[c];
        base_known_next = base_known_q[c];
        first_next = first_frame_q[c];

        // the settings may change with run set, so the ports stand in for the register in that cycle
        frames_now = run_set[c] ? svd_cfg[c].frames : svd_cfg_q[c].frames;
        hop_now = run_set[c] ? svd_cfg[c].hop : svd_cfg_q[c].hop;

        // run set starts from ensemble 0
        if (run_set[c]) begin
          ready_next = '0;
          to_ready_next = frames_now;
          base_known_next = 1'b0;
          first_next = '0;
        end

        if (frame_hit && !frame_held) begin
          owed_next = owed_next + 1'b1;
        end
        if (frame_held) begin
          held_next = held_next + 1'b1;
          if (!base_known_next) begin
            base_next = frame_event.ring_index;
            base_known_next = 1'b1;
          end
          if (to_ready_next <= FrameCountW'(1)) begin
            ready_next = ready_next + 1'b1;
            to_ready_next = hop_now;
          end else begin
            to_ready_next = to_ready_next - 1'b1;
          end
        end
        if (job_release && (job_ctx == ctx_t'(c))) begin
          owed_next = owed_next + RingCountW'(job_hop_q);
          held_next = held_next - RingCountW'(job_hop_q);
        end

        // a started job takes the oldest ready ensemble
        if (do_select && (select_index == CtxIndexW'(c))) begin
          ready_next = ready_next - 1'b1;
          base_sum = (RingCountW + 1)'(base_q[c]) + (RingCountW + 1)'(svd_cfg_q[c].hop);
          base_next = (base_sum >= (RingCountW + 1)'(ring_frames[c])) ?
              RingW'(base_sum - (RingCountW + 1)'(ring_frames[c])) : RingW'(base_sum);
          first_next = first_frame_q[c] + FrameNumberW'(svd_cfg_q[c].hop);
        end

        if (run_clear[c] || (!run[c] && !stopping_q[c] && (held_q[c] != '0 || ready_q[c] != '0))) begin
          stopping_q[c] <= 1'b1;
        end else if (release_all[c]) begin
          owed_next = owed_next + held_next;
          held_next = '0;
          ready_next = '0;
          to_ready_next = svd_cfg_q[c].frames;
          base_known_next = 1'b0;
          first_next = '0;
          stopping_q[c] <= 1'b0;
        end

        owed_q[c] <= owed_next;
        held_q[c] <= held_next;
        ready_q[c] <= ready_next;
        to_ready_q[c] <= to_ready_next;
        base_q[c] <= base_next;
        base_known_q[c] <= base_known_next;
        first_frame_q[c] <= first_next;
      end
    end
  end

  // status
  for (genvar c = 0; c < Contexts; c++) begin : g_status
    assign busy[c] = job_is[c] || stopping_q[c] || reads_pending[c] || (owed_q[c] != '0);
    assign cycle_served[c] = job_is[c];
    assign job_completed[c] = job_release && (job_ctx == ctx_t'(c));
  end

  // only the index of the least value is needed for selection
  logic unused_inputs;
  assign unused_inputs = ^{floor_index, select_value};

`ifndef SYNTHESIS
  one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {do_charge, do_lift, do_normalize, do_select}
  ));

  select_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) do_select |-> phase_q == PhaseIdle);

  held_not_below_hop :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_release |-> held_q[job_ctx] >= RingCountW'(job_hop_q));

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    held_within_ring :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[c] <= ring_frames[c] || !run[c]);

    ready_needs_base :
    assert property (@(posedge clk) disable iff (!rst_n) ready_q[c] != '0 |-> base_known_q[c]);

    ready_within_held :
    assert property (@(posedge clk) disable iff (!rst_n) ready_q[c] <= held_q[c]);

    no_run_set_while_stopping :
    assert property (@(posedge clk) disable iff (!rst_n) run_set[c] |-> !stopping_q[c]);
  end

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
  else $error("ysr_svd_sched: job changed while one was running");

  job_opens_at_launch :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !$past(
      job_active
  ) |-> (phase_q == PhaseLaunch) || (phase_q == PhaseEnd && job_aborted_q))
  else $error("ysr_svd_sched: job opened in a phase other than launch");

  unit_starts_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!gram_start || phase_q inside {PhaseGram, PhaseProject, PhaseCutoff}) &&
      (!rank_start || phase_q == PhaseRank) && (!image_start_valid || phase_q == PhaseProject) &&
      (!filt_start_valid || phase_q == PhaseProject) && (!cutoff_start || phase_q == PhaseCutoff))
  else $error("ysr_svd_sched: unit started outside its phase");

  cutoff_only_adaptive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase_q == PhaseCutoff) |-> job_adaptive)
  else $error("ysr_svd_sched: cutoff phase in a job with every test off");

  filt_start_with_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_start_valid |-> image_start_valid && job_filter.ensemble);

  job_frames_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active && !job_aborted_q |-> held_q[job_ctx] >= RingCountW'(job_frames))
  else $error("ysr_svd_sched: frames of the running ensemble were released");

  run_clear_waits_for_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      stopping_job && recon_on && gram_tile_done && (phase_q == PhaseProject) |=> !recon_idle)
  else $error("ysr_svd_sched: a tile ended with no reconstruction beat left to wait for");

  kill_aborts_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && ((job_active && phase_q != PhaseEnd && kill_ctx == job_ctx) ||
                     (do_select && kill_ctx == select_ctx)) |=> job_aborted_q)
  else $error("ysr_svd_sched: job of a killed context was not aborted");
`endif

`ifdef FORMAL
  logic job_active_last;
  ctx_t job_ctx_last;
  logic [JobTagW-1:0] job_tag_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_last <= 1'b0;
      job_ctx_last <= '0;
      job_tag_last <= '0;
    end else begin
      job_active_last <= job_active;
      job_ctx_last <= job_ctx;
      job_tag_last <= job_tag;
    end
  end

  always_comb begin
    if (rst_n) begin
      one_job_at_a_time_proof :
      assert (!(job_active && job_active_last) || (job_ctx == job_ctx_last && job_tag == job_tag_last));
      job_opens_at_launch_proof :
      assert (!(job_active && !job_active_last) || phase_q == PhaseLaunch ||
              (phase_q == PhaseEnd && job_aborted_q));
      select_only_idle_proof : assert (!do_select || phase_q == PhaseIdle);
      unit_starts_inside_job_proof :
      assert ((!gram_start || phase_q == PhaseGram || phase_q == PhaseProject || phase_q == PhaseCutoff) &&
              (!rank_start || phase_q == PhaseRank) &&
              (!image_start_valid || phase_q == PhaseProject));
      job_frames_held_proof :
      assert (!(job_active && !job_aborted_q) || held_q[job_ctx] >= RingCountW'(job_frames));
      held_not_below_hop_proof : assert (!job_release || held_q[job_ctx] >= RingCountW'(job_hop_q));
    end
  end
`endif

endmodule
