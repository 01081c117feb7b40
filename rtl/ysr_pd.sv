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

  localparam int unsigned ConvertLatency = 2;
  localparam int unsigned ValidDelay = GramReadLatency + ConvertLatency;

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
      .diag_valid(p_diag_valid),
      .diag_index(p_diag_index),
      .diag(p_diag),
      .selected(selected),
      .pairs(pairs),
      .lookup_pair(lookup_pair),
      .column_a(column_a),
      .column_b(column_b),
      .column_a_valid(column_a_valid),
      .column_b_valid(column_b_valid)
  );

  // coefficient supply: column lookup, store read, conversion to 24-bit fixed
  logic       request_q;
  logic [1:0] use_q     [ValidDelay+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else begin
      request_q <= (coef_req_valid || recon_req_valid) && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (recon_req_valid) begin
      p_rd_row   <= recon_req_row;
      p_rd_row_b <= recon_req_row + 1'b1;
      p_rd_col_a <= column;
      p_rd_col_b <= column;
      use_q[0]   <= {column_valid, column_valid};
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

  // power and velocity beats into one image stream
  ysr_pd_image #(
      .image_beat_t(image_beat_t)
  ) u_image (
      .clk(clk),
      .rst_n(rst_n),
      .start(power_start),
      .cancel(cancel),
      .job_ctx(job_ctx),
      .velocity_on(filter.velocity),
      .power_valid(power_valid),
      .power_pending(power_pending),
      .power_ready(power_ready),
      .power_beat(power_beat),
      .velocity_valid(velocity_valid),
      .velocity_pending(velocity_pending),
      .velocity_ready(velocity_ready),
      .velocity_data(velocity_data),
      .velocity_last(velocity_last),
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(image_beat),
      .image_done(image_done)
  );

`ifndef SYNTHESIS
  no_tile_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_hold |-> !(recon_req_valid && recon_req_first && (recon_req_row == '0)));

  pairs_cover_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_done |=> 2 * 32'(pairs) >= 32'(selected));
`endif

endmodule
