module ysr_formal_compound
  import ysr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       in_valid,
    input pixel_tag_t                                 in_tag,
    input iq_tree_t                                   in_sum,
    input acq_cfg_t   [YsrFormalCfg.num_contexts-1:0] acq_cfg,
    input logic                                       frame_ready
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;

  logic frame_valid;
  frame_beat_t frame;
  logic pixel_hold;
  logic ring_release_valid;
  ring_release_t ring_release;

  ysr_compound #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_sum(in_sum),
      .acq_cfg(acq_cfg),
      .frame_valid(frame_valid),
      .frame_ready(frame_ready),
      .frame(frame),
      .pixel_hold(pixel_hold),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // token and group framing of the delay generator's tags
  logic token_start;
  logic token_end;
  logic in_token;
  logic group_active;
  logic group_broken;
  ctx_t group_ctx;
  logic token_first_angle;
  logic token_last_angle;

  assign token_start = in_valid && (in_tag.idle || in_tag.first_pixel);
  assign token_end   = in_valid && (in_tag.idle || in_tag.last_pixel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_token <= 1'b0;
      group_active <= 1'b0;
      group_broken <= 1'b0;
      group_ctx <= '0;
      token_first_angle <= 1'b0;
      token_last_angle <= 1'b0;
    end else begin
      if (token_start) begin
        token_first_angle <= in_tag.first_angle;
        token_last_angle  <= in_tag.last_angle;
      end
      if (token_end) begin
        in_token <= 1'b0;
      end else if (token_start) begin
        in_token <= 1'b1;
      end
      if (token_end && in_tag.last_angle) begin
        group_active <= 1'b0;
      end else if (token_start && in_tag.first_angle) begin
        group_active <= 1'b1;
      end
      if (token_start && in_tag.first_angle) begin
        group_ctx <= in_tag.ctx;
        group_broken <= in_tag.broken || in_tag.idle;
      end else if (in_valid) begin
        group_broken <= group_broken || in_tag.broken || in_tag.idle;
      end
    end
  end

  // groups closed at the input, with the broken flag of the harness's own framing, seen two cycles later
  logic input_close;
  logic input_broken;
  logic active_seen;
  logic broken_pending;
  ctx_t ctx_pending;
  logic close_broken;
  ctx_t close_ctx;
  logic [3:0] opened;
  logic [3:0] closed;

  assign input_close = token_end && in_tag.last_angle;
  assign input_broken = in_tag.broken || in_tag.idle ||
      (!(token_start && in_tag.first_angle) && group_broken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_seen <= 1'b0;
      broken_pending <= 1'b0;
      ctx_pending <= '0;
      close_broken <= 1'b0;
      close_ctx <= '0;
      opened <= '0;
      closed <= '0;
    end else begin
      active_seen <= group_active;
      broken_pending <= input_close && input_broken;
      ctx_pending <= in_tag.ctx;
      close_broken <= broken_pending;
      close_ctx <= ctx_pending;
      opened <= opened + 4'(dut.opening);
      closed <= closed + 4'(dut.closing);
    end
  end

  // walk parity of the delay generator: within a group every pixel enters on the cycle parity of its position
  // plus a constant of the group
  logic cycle_parity;
  logic phase_known;
  logic group_phase;
  logic pixel_in;
  logic pixel_phase;
  logic group_start;

  assign pixel_in = in_valid && !in_tag.idle;
  assign pixel_phase = in_tag.pixel[0] ^ cycle_parity;
  assign group_start = token_start && in_tag.first_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_parity <= 1'b0;
      phase_known  <= 1'b0;
      group_phase  <= 1'b0;
    end else begin
      cycle_parity <= !cycle_parity;
      if (group_start) begin
        phase_known <= pixel_in;
        group_phase <= pixel_phase;
      end else if (pixel_in && !phase_known) begin
        phase_known <= 1'b1;
        group_phase <= pixel_phase;
      end
    end
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && in_valid) begin
      assume (32'(in_tag.ctx) < Contexts);
      assume (32'(in_tag.pixel) < Cfg.max_pixels);
      assume (!pixel_in || group_start || !phase_known || pixel_phase == group_phase);
      // an idle tag is a whole empty token
      assume (!in_tag.idle || (!in_token && !in_tag.first_pixel && !in_tag.last_pixel));
      // pixels of a firing lie between its first and last pixel, with its angle flags
      assume (in_token == !token_start);
      assume (!in_token || (in_tag.first_angle == token_first_angle &&
                            in_tag.last_angle == token_last_angle && in_tag.ctx == group_ctx));
      // groups follow one another, first angle first and last angle last
      assume (!token_start || (in_tag.first_angle == !group_active));
      assume (!token_start || in_tag.first_angle || in_tag.ctx == group_ctx);
    end
  end

  // proof
  always_comb begin
    if (rst_n) begin
      group_tracks_tokens : assert (dut.group_open == active_seen);
      release_per_broken_group : assert (ring_release_valid == close_broken);
      release_of_group_context :
      assert (!ring_release_valid || (ring_release.ctx == close_ctx && ring_release.count == 1));
      groups_close_once : assert (opened - closed == 4'(dut.group_open));
    end
  end

endmodule
