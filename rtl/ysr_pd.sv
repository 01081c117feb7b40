module ysr_pd
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned IndexW = FrameW
) (
    input logic clk,
    input logic rst_n,

    input  logic                   cancel,
    input  ctx_t                   job_ctx,
    input  logic [FrameCountW-1:0] frames,
    input  logic [FrameCountW-1:0] lo,
    input  logic [FrameCountW-1:0] hi,
    input  logic                   rank_start,
    output logic                   rank_done,
    input  logic                   power_start,
    output logic [     FrameW-1:0] pairs,

    // store projection port
    output logic                p_rd_valid,
    output logic   [IndexW-1:0] p_rd_row,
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

    // projections in, image out
    input  logic        proj_valid,
    input  logic        proj_first_pass,
    input  logic        proj_last_pass,
    input  logic        proj_last_tile,
    input  proj_acc_t   proj_acc       [2][Pixels],
    output logic        proj_bank_free,
    output logic        image_valid,
    input  logic        image_ready,
    output image_beat_t image_beat,
    output logic        image_done
);

  localparam int unsigned ConvertLatency = 2;
  localparam int unsigned ValidDelay = GramReadLatency + ConvertLatency;

  // eigenvalue ranking and column selection
  logic [     IndexW-1:0] column_a;
  logic [     IndexW-1:0] column_b;
  logic                   column_a_valid;
  logic                   column_b_valid;
  logic [FrameCountW-1:0] selected;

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
      .lookup_pair(coef_req_pair),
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
      request_q <= coef_req_valid && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    p_rd_row   <= coef_req_row;
    p_rd_col_a <= column_a;
    p_rd_col_b <= column_b;
    use_q[0]   <= {column_b_valid, column_a_valid};
    for (int k = 1; k <= ValidDelay; k++) begin
      use_q[k] <= use_q[k-1];
    end
  end

  assign p_rd_valid = request_q;

  coef_t  converted [2];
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

    // a column past the selection contributes nothing
    assign coef[s] = use_q[ValidDelay][s] ? converted[s] : '0;
  end

  // power accumulation and image stream
  ysr_pd_power #(
      .Cfg(Cfg)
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
      .image_valid(image_valid),
      .image_ready(image_ready),
      .image_beat(image_beat),
      .image_done(image_done)
  );

`ifndef SYNTHESIS
  logic unused_selected;
  assign unused_selected = ^selected;

  pairs_cover_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      rank_done |=> 2 * 32'(pairs) >= 32'(selected));
`endif

endmodule
