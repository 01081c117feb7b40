module ysr_pd
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type image_beat_t = ysr_pkg::image_beat_t,
    parameter type filt_beat_t = ysr_pkg::filt_beat_t,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned IndexW = FrameW,
    localparam int unsigned TailW = $clog2(Pixels)
) (
    input logic clk,
    input logic rst_n,

    input  logic                          cancel,
    input  ctx_t                          job_ctx,
    input  logic        [FrameCountW-1:0] frames,
    input  logic        [FrameCountW-1:0] lo,
    input  logic        [FrameCountW-1:0] hi,
    input  logic                          rank_start,
    output logic                          rank_done,
    input  logic                          power_start,
    output logic        [     FrameW-1:0] pairs,
    output logic        [FrameCountW-1:0] selected,
    input  filter_cfg_t                   filter,
    input  logic        [      TailW-1:0] tail_pixels,

    // adaptive cutoffs
    input  logic                          adaptive,
    input  adapt_cfg_t                    adapt,
    input  logic                          cutoff_start,
    output logic                          cutoff_pass_done,
    output logic                          cutoff_done,
    output logic        [FrameCountW-1:0] cutoff_lo,
    output logic        [FrameCountW-1:0] cutoff_hi,
    input  logic                          record_start,

    // store projection port
    output logic                p_rd_valid,
    output logic   [IndexW-1:0] p_rd_row,
    output logic   [IndexW-1:0] p_rd_row_b,
    output logic   [IndexW-1:0] p_rd_col_a,
    output logic   [IndexW-1:0] p_rd_col_b,
    input  cfp32_t              p_rd_a,
    input  cfp32_t              p_rd_b,
    output logic                p_diag_valid,
    output logic   [IndexW-1:0] p_diag_index,
    input  logic   [ Fp32W-1:0] p_diag,

    // coefficient supply to the MAC array
    input  logic               coef_req_valid,
    input  logic  [FrameW-1:0] coef_req_pair,
    input  logic  [FrameW-1:0] coef_req_row,
    output coef_t              coef          [2],

    // reconstruction operands
    input  logic               recon_req_valid,
    input  logic               recon_req_first,
    input  logic  [FrameW-1:0] recon_req_row,
    input  logic  [FrameW-1:0] recon_req_column,
    output coef_t              coef_row        [Pixels],
    output iq16_t              vector          [     2],
    output logic               recon_pass_ready,
    output logic               recon_tile_ready,
    input  logic               recon_hold,
    output logic               recon_idle,

    // projections in, image out
    input  logic                     proj_valid,
    input  logic                     proj_first_pass,
    input  logic                     proj_last_pass,
    input  logic                     proj_last_tile,
    input  logic        [FrameW-1:0] proj_pair,
    input  proj_acc_t                proj_acc       [2][Pixels],
    output logic                     proj_bank_free,
    input  logic                     recon_valid,
    input  logic        [FrameW-1:0] recon_row,
    input  logic                     recon_last_tile,
    output logic                     image_valid,
    input  logic                     image_ready,
    output image_beat_t              image_beat,
    output logic                     image_done,
    output logic                     filt_valid,
    input  logic                     filt_ready,
    output filt_beat_t               filt_beat,
    output logic                     filt_done
);

  localparam int unsigned ValidDelay = GramReadLatency + CoefConvertLatency;

  // cutoff unit requests, registered before the rank table and again after it
  logic                   v_req_valid;
  logic [     IndexW-1:0] v_req_rank       [2];
  logic [     IndexW-1:0] v_req_frame;
  logic                   v_rsp_valid;
  iq16_t                  v_rsp            [2];
  logic                   eig_req_valid;
  logic [     IndexW-1:0] eig_req_rank;
  logic                   eig_rsp_valid;
  logic                   cutoff_done_unit;
  logic                   record_valid;
  logic                   record_ready;
  logic [   AxiDataW-1:0] record_data;
  logic                   record_last;
  logic                   v_rank_valid_q;
  logic [     IndexW-1:0] v_rank_q         [2];
  logic [     IndexW-1:0] v_frame_q;
  logic                   eig_rank_valid_q;
  logic [     IndexW-1:0] eig_rank_q;
  logic                   eig_read_valid_q;
  logic [     IndexW-1:0] eig_column_q;
  logic                   eig_valid_q      [GramReadLatency+1];
  logic                   v_valid_q        [ValidDelay+1];
  logic [     IndexW-1:0] rank_lookup      [3];
  logic [     IndexW-1:0] rank_column      [3];
  logic                   rank_diag_valid;
  logic [     IndexW-1:0] rank_diag_index;

  // eigenvalue ranking and column selection
  logic [IndexW-1:0] column_a;
  logic [IndexW-1:0] column_b;
  logic              column_a_valid;
  logic              column_b_valid;
  logic [FrameW-1:0] lookup_pair;
  logic [IndexW-1:0] column;
  logic              column_valid;

  // a reconstruction request names one column, both frames of its pair come from the two reads
  assign lookup_pair = recon_req_valid ? (recon_req_column >> 1) : coef_req_pair;
  assign column = recon_req_column[0] ? column_b : column_a;
  assign column_valid = recon_req_column[0] ? column_b_valid : column_a_valid;

  ysr_pd_rank #(
      .Cfg(Cfg)
  ) u_rank (
      .clk(clk),
      .rst_n(rst_n),
      .start(rank_start),
      .cancel(cancel),
      .frames(frames),
      .lo(lo),
      .hi(hi),
      .done(rank_done),
      .diag_valid(rank_diag_valid),
      .diag_index(rank_diag_index),
      .diag(p_diag),
      .selected(selected),
      .pairs(pairs),
      .lookup_pair(lookup_pair),
      .column_a(column_a),
      .column_b(column_b),
      .column_a_valid(column_a_valid),
      .column_b_valid(column_b_valid),
      .rank_lookup(rank_lookup),
      .rank_column(rank_column),
      .reselect_start(cutoff_done_unit),
      .reselect_lo(cutoff_lo),
      .reselect_hi(cutoff_hi),
      .reselect_done(cutoff_done)
  );

  // Doppler pass and scan over the ranked eigenvectors and eigenvalues
  ysr_pd_cutoff #(
      .Cfg(Cfg)
  ) u_cutoff (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .start(cutoff_start),
      .frames(frames),
      .lo_bound(lo),
      .hi_bound(hi),
      .adapt(adapt),
      .v_req_valid(v_req_valid),
      .v_req_rank(v_req_rank),
      .v_req_frame(v_req_frame),
      .v_rsp_valid(v_rsp_valid),
      .v_rsp(v_rsp),
      .eig_req_valid(eig_req_valid),
      .eig_req_rank(eig_req_rank),
      .eig_rsp_valid(eig_rsp_valid),
      .eig_rsp(p_diag),
      .pass_done(cutoff_pass_done),
      .done(cutoff_done_unit),
      .lo(cutoff_lo),
      .hi(cutoff_hi),
      .record_start(record_start),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record_data(record_data),
      .record_last(record_last)
  );

  assign rank_lookup[0] = v_rank_q[0];
  assign rank_lookup[1] = v_rank_q[1];
  assign rank_lookup[2] = eig_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_rank_valid_q   <= 1'b0;
      eig_rank_valid_q <= 1'b0;
      eig_read_valid_q <= 1'b0;
    end else begin
      v_rank_valid_q   <= v_req_valid && !cancel;
      eig_rank_valid_q <= eig_req_valid && !cancel;
      eig_read_valid_q <= eig_rank_valid_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    v_rank_q     <= v_req_rank;
    v_frame_q    <= v_req_frame;
    eig_rank_q   <= eig_req_rank;
    eig_column_q <= rank_column[2];
  end

  // eigenvalue reads share the diagonal port with ranking, which is idle by then
  assign p_diag_valid = rank_diag_valid || eig_read_valid_q;
  assign p_diag_index = eig_read_valid_q ? eig_column_q : rank_diag_index;

  assign eig_valid_q[0] = eig_read_valid_q;
  for (genvar k = 1; k <= GramReadLatency; k++) begin : g_eig_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eig_valid_q[k] <= 1'b0;
      end else begin
        eig_valid_q[k] <= eig_valid_q[k-1] && !cancel;
      end
    end
  end

  assign eig_rsp_valid = eig_valid_q[GramReadLatency];

  // coefficient supply: column lookup, store read, conversion to 24-bit fixed
  logic       request_q;
  logic [1:0] use_q     [ValidDelay+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else begin
      request_q <= (coef_req_valid || recon_req_valid || v_rank_valid_q) && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (recon_req_valid) begin
      p_rd_row   <= recon_req_row;
      p_rd_row_b <= recon_req_row + 1'b1;
      p_rd_col_a <= column;
      p_rd_col_b <= column;
      use_q[0]   <= {column_valid, column_valid};
    end else if (v_rank_valid_q) begin
      p_rd_row   <= v_frame_q;
      p_rd_row_b <= v_frame_q;
      p_rd_col_a <= rank_column[0];
      p_rd_col_b <= rank_column[1];
      use_q[0]   <= 2'b00;
    end else begin
      p_rd_row   <= coef_req_row;
      p_rd_row_b <= coef_req_row;
      p_rd_col_a <= column_a;
      p_rd_col_b <= column_b;
      use_q[0]   <= {column_b_valid, column_a_valid};
    end
    for (int k = 1; k <= ValidDelay; k++) begin
      use_q[k] <= use_q[k-1];
    end
  end

  assign p_rd_valid = request_q;

  // V entries of the pass come back in the reconstruction's 16-bit form, ungated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= ValidDelay; k++) begin
        v_valid_q[k] <= 1'b0;
      end
    end else begin
      v_valid_q[0] <= v_rank_valid_q && !recon_req_valid && !cancel;
      for (int k = 1; k <= ValidDelay; k++) begin
        v_valid_q[k] <= v_valid_q[k-1] && !cancel;
      end
    end
  end

  assign v_rsp_valid = v_valid_q[ValidDelay];

  coef_t  converted [2];
  iq16_t  entry     [2];
  cfp32_t read_value[2];

  assign read_value[0] = p_rd_a;
  assign read_value[1] = p_rd_b;

  for (genvar s = 0; s < 2; s++) begin : g_coef
    ysr_coef_convert u_convert_re (
        .clk(clk),
        .a  (read_value[s].re),
        .y  (converted[s].re)
    );

    ysr_coef_convert u_convert_im (
        .clk(clk),
        .a  (read_value[s].im),
        .y  (converted[s].im)
    );

    ysr_coef_convert #(
        .Width(SampleDataW),
        .FractionBits(VectorFractionBits),
        .Symmetric(1'b1)
    ) u_entry_re (
        .clk(clk),
        .a  (read_value[s].re),
        .y  (entry[s].i)
    );

    ysr_coef_convert #(
        .Width(SampleDataW),
        .FractionBits(VectorFractionBits),
        .Symmetric(1'b1)
    ) u_entry_im (
        .clk(clk),
        .a  (read_value[s].im),
        .y  (entry[s].q)
    );

    // a column past the selection contributes nothing
    assign coef[s]   = use_q[ValidDelay][s] ? converted[s] : '0;
    assign vector[s] = use_q[ValidDelay][s] ? entry[s] : '0;
  end

  assign v_rsp[0] = entry[0];
  assign v_rsp[1] = entry[1];

  // coefficient store, rounding and the filtered stream
  logic                sample_valid;
  logic [AxiDataW-1:0] sample_data;
  logic [         1:0] sample_beat;
  logic                sample_first_frame;
  logic                sample_last_frame;
  logic                sample_last_tile;

  ysr_pd_recon #(
      .Cfg(Cfg),
      .filt_beat_t(filt_beat_t)
  ) u_recon (
      .clk(clk),
      .rst_n(rst_n),
      .start(power_start),
      .cancel(cancel),
      .job_ctx(job_ctx),
      .filter(filter),
      .frames(frames),
      .tail_pixels(tail_pixels),
      .proj_valid(proj_valid),
      .proj_pair(proj_pair),
      .proj_acc(proj_acc),
      .recon_req_valid(recon_req_valid),
      .recon_req_first(recon_req_first),
      .recon_req_row(recon_req_row),
      .recon_req_column(recon_req_column),
      .coef_row(coef_row),
      .pass_ready(recon_pass_ready),
      .idle(recon_idle),
      .recon_valid(recon_valid),
      .recon_row(recon_row),
      .recon_last_tile(recon_last_tile),
      .filt_valid(filt_valid),
      .filt_ready(filt_ready),
      .filt_beat(filt_beat),
      .filt_done(filt_done),
      .sample_valid(sample_valid),
      .sample_data(sample_data),
      .sample_beat(sample_beat),
      .sample_first_frame(sample_first_frame),
      .sample_last_frame(sample_last_frame),
      .sample_last_tile(sample_last_tile)
  );

  // lag-one velocity
  logic                velocity_valid;
  logic                velocity_pending;
  logic                velocity_ready;
  logic [AxiDataW-1:0] velocity_data;
  logic                velocity_last;

  logic                velocity_tile_ready;

  ysr_pd_velocity #(
      .Cfg(Cfg)
  ) u_velocity (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .sample_valid(sample_valid),
      .sample_data(sample_data),
      .sample_beat(sample_beat),
      .sample_first_frame(sample_first_frame),
      .sample_last_frame(sample_last_frame),
      .sample_last_tile(sample_last_tile),
      .tile_ready(velocity_tile_ready),
      .velocity_valid(velocity_valid),
      .velocity_pending(velocity_pending),
      .velocity_ready(velocity_ready),
      .velocity_data(velocity_data),
      .velocity_last(velocity_last)
  );

  assign recon_tile_ready = (!filter.velocity || velocity_tile_ready) && !recon_hold;

  // power accumulation and image stream
  logic        power_valid;
  logic        power_pending;
  logic        power_ready;
  image_beat_t power_beat;

  ysr_pd_power #(
      .Cfg(Cfg),
      .image_beat_t(image_beat_t)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .start(power_start),
      .cancel(cancel),
      .job_ctx(job_ctx),
      .proj_valid(proj_valid),
      .proj_first_pass(proj_first_pass),
      .proj_last_pass(proj_last_pass),
      .proj_last_tile(proj_last_tile),
      .proj_acc(proj_acc),
      .proj_bank_free(proj_bank_free),
      .image_valid(power_valid),
      .image_pending(power_pending),
      .image_ready(power_ready),
      .image_beat(power_beat)
  );

  // The stream settings are fixed for a job, so they are taken into registers here to keep the paths from the
  // scheduler's job settings to the image beat inside one unit.
  logic image_velocity_q;
  logic image_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_velocity_q <= 1'b0;
      image_record_q <= 1'b0;
    end else begin
      image_velocity_q <= filter.velocity;
      image_record_q <= adaptive;
    end
  end

  // power and velocity beats into one image stream
  ysr_pd_image #(
      .image_beat_t(image_beat_t)
  ) u_image (
      .clk(clk),
      .rst_n(rst_n),
      .start(power_start),
      .cancel(cancel),
      .job_ctx(job_ctx),
      .velocity_on(image_velocity_q),
      .record_on(image_record_q),
      .power_valid(power_valid),
      .power_pending(power_pending),
      .power_ready(power_ready),
      .power_beat(power_beat),
      .velocity_valid(velocity_valid),
      .velocity_pending(velocity_pending),
      .velocity_ready(velocity_ready),
      .velocity_data(velocity_data),
      .velocity_last(velocity_last),
      .record_valid(record_valid),
      .record_ready(record_ready),
      .record_data(record_data),
      .record_last(record_last),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(image_beat),
      .image_done(image_done)
  );

`ifndef SYNTHESIS
  cutoff_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(v_rank_valid_q && (coef_req_valid || recon_req_valid)) && !(eig_read_valid_q && rank_diag_valid));

  no_tile_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_hold |-> !(recon_req_valid && recon_req_first && (recon_req_row == '0)));

  pairs_cover_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_done |=> 2 * 32'(pairs) >= 32'(selected));

  image_settings_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid |-> (image_velocity_q == filter.velocity) && (image_record_q == adaptive));
`endif

endmodule
