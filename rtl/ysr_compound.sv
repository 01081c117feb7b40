module ysr_compound
  import ysr_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  pixel_tag_t                           in_tag,
    input  iq_tree_t                             in_sum,
    input  acq_cfg_t      [Cfg.num_contexts-1:0] acq_cfg,
    output logic                                 frame_valid,
    input  logic                                 frame_ready,
    output frame_beat_t                          frame,
    output logic                                 pixel_hold,
    output logic                                 ring_release_valid,
    output ring_release_t                        ring_release
);

  localparam int unsigned RmwLatency = 3;

  typedef struct packed {
    ctx_t ctx;
    logic [PixelW-1:0] position;
    logic buffer;
    logic first;
    logic last;
    logic last_pixel;
    logic emit;
  } pixel_ctl_t;

  function automatic logic signed [AccumW-1:0] saturate(logic signed [TreeSumW-1:0] value);
    logic signed [TreeSumW-1:0] high;
    logic signed [TreeSumW-1:0] low;
    high = TreeSumW'((1 << (AccumW - 1)) - 1);
    low  = -TreeSumW'(1 << (AccumW - 1));
    if (value > high) begin
      return AccumW'(high);
    end else if (value < low) begin
      return AccumW'(low);
    end
    return AccumW'(value);
  endfunction

  // input registers
  logic valid_s0;
  // angle and slot ride along unread
  /* verilator lint_off UNUSEDSIGNAL */
  pixel_tag_t tag_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  iq_tree_t sum_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_s0 <= in_tag;
    sum_s0 <= in_sum;
  end

  // group boundaries follow the tokens
  logic token_start;
  logic token_end;
  logic opening;
  logic closing;
  logic group_open;
  logic group_buffer;
  logic group_broken;
  logic [1:0] buffer_open;
  logic buffer_now;
  logic broken_now;
  logic in_group;
  logic pixel_now;

  assign token_start = valid_s0 && (tag_s0.idle || tag_s0.first_pixel);
  assign token_end = valid_s0 && (tag_s0.idle || tag_s0.last_pixel);
  assign opening = token_start && tag_s0.first_angle;
  assign closing = token_end && tag_s0.last_angle;
  assign buffer_now = opening ? !group_buffer : group_buffer;
  assign broken_now = (!opening && group_broken) || tag_s0.broken || tag_s0.idle;
  assign in_group = opening || group_open;
  assign pixel_now = valid_s0 && !tag_s0.idle && in_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open   <= 1'b0;
      group_buffer <= 1'b1;
      group_broken <= 1'b0;
      buffer_open  <= '0;
    end else begin
      if (closing) begin
        group_open <= 1'b0;
        buffer_open[buffer_now] <= 1'b0;
      end else if (opening) begin
        group_open <= 1'b1;
        buffer_open[buffer_now] <= 1'b1;
      end
      group_buffer <= buffer_now;
      if (valid_s0) begin
        group_broken <= broken_now;
      end
    end
  end

  // broken group returns its ring frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_release_valid <= 1'b0;
      ring_release <= '0;
    end else begin
      ring_release_valid <= closing && broken_now;
      if (closing && broken_now) begin
        ring_release <= '{ctx: tag_s0.ctx, count: RingCountW'(1)};
      end
    end
  end

  // stage 1: read issue, sum shift
  logic pixel_s1;
  pixel_ctl_t ctl_s1;
  logic signed [TreeSumW-1:0] shifted_i_s1;
  logic signed [TreeSumW-1:0] shifted_q_s1;
  logic [2:0] sum_shift;

  assign sum_shift = acq_cfg[tag_s0.ctx].sum_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_s1 <= 1'b0;
    end else begin
      pixel_s1 <= pixel_now;
    end
  end

  always_ff @(posedge clk) begin
    ctl_s1 <= '{
        ctx: tag_s0.ctx,
        position: tag_s0.pixel,
        buffer: buffer_now,
        first: tag_s0.first_angle,
        last: tag_s0.last_angle,
        last_pixel: tag_s0.last_pixel,
        emit: tag_s0.last_angle && !broken_now
    };
    shifted_i_s1 <= sum_s0.i >>> sum_shift;
    shifted_q_s1 <= sum_s0.q >>> sum_shift;
  end

  // stage 2: saturate to 24 bits, stored sum registered
  logic pixel_s2;
  pixel_ctl_t ctl_s2;
  iq24_t scaled_s2;
  iq24_t stored;
  iq24_t stored_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_s2 <= 1'b0;
    end else begin
      pixel_s2 <= pixel_s1;
    end
  end

  always_ff @(posedge clk) begin
    ctl_s2 <= ctl_s1;
    scaled_s2.i <= saturate(shifted_i_s1);
    scaled_s2.q <= saturate(shifted_q_s1);
    stored_s2 <= stored;
  end

  // stage 3: accumulate
  logic pixel_s3;
  // first is not read after the sum
  /* verilator lint_off UNUSEDSIGNAL */
  pixel_ctl_t ctl_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  iq24_t sum_s3;

  function automatic logic signed [AccumW-1:0] add_saturate(logic signed [AccumW-1:0] left,
                                                            logic signed [AccumW-1:0] right);
    logic signed [AccumW:0] total;
    total = (AccumW + 1)'(left) + (AccumW + 1)'(right);
    if (total[AccumW] != total[AccumW-1]) begin
      return total[AccumW] ? {1'b1, {(AccumW - 1) {1'b0}}} : {1'b0, {(AccumW - 1) {1'b1}}};
    end
    return total[AccumW-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_s3 <= 1'b0;
    end else begin
      pixel_s3 <= pixel_s2;
    end
  end

  always_ff @(posedge clk) begin
    ctl_s3 <= ctl_s2;
    if (ctl_s2.first) begin
      sum_s3 <= scaled_s2;
    end else begin
      sum_s3.i <= add_saturate(stored_s2.i, scaled_s2.i);
      sum_s3.q <= add_saturate(stored_s2.q, scaled_s2.q);
    end
  end

  // accumulator banks, read at stage 0 and written at stage 3
  ysr_compound_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(pixel_now && !tag_s0.first_angle),
      .rd_buffer(buffer_now),
      .rd_position(tag_s0.pixel),
      .rd_data(stored),
      .wr_valid(pixel_s3 && !ctl_s3.last),
      .wr_buffer(ctl_s3.buffer),
      .wr_position(ctl_s3.position),
      .wr_data(sum_s3)
  );

  // last angle goes out instead of back
  ysr_compound_pack #(
      .Cfg(Cfg)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pixel_s3 && ctl_s3.emit),
      .in_ctx(ctl_s3.ctx),
      .in_position(ctl_s3.position),
      .in_last(ctl_s3.last_pixel),
      .in_out_shift(acq_cfg[ctl_s3.ctx].out_shift),
      .in_sum(sum_s3),
      .frame_valid(frame_valid),
      .frame_ready(frame_ready),
      .frame(frame),
      .pixel_hold(pixel_hold)
  );

`ifndef SYNTHESIS
  // pixel parity check, a firing may start or resume only on the cycle parity its group began with
  logic cycle_parity;
  logic phase_known;
  logic group_phase;
  logic pixel_phase;

  assign pixel_phase = tag_s0.pixel[0] ^ cycle_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_parity <= 1'b0;
      phase_known  <= 1'b0;
      group_phase  <= 1'b0;
    end else begin
      cycle_parity <= !cycle_parity;
      if (opening && tag_s0.idle) begin
        phase_known <= 1'b0;
      end else if (pixel_now && (opening || !phase_known)) begin
        phase_known <= 1'b1;
        group_phase <= pixel_phase;
      end
    end
  end

  initial begin
    grid_above_latency :
    assert (MinGridPixels > RmwLatency && RmwLatency % 2 == 1)
    else $fatal(1, "ysr_compound: read-modify-write latency %0d does not fit", RmwLatency);
  end

  pixel_parity_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pixel_now && phase_known && !opening |-> pixel_phase == group_phase)
  else $error("ysr_compound: pixel %0d on the wrong cycle parity", tag_s0.pixel);

  open_once :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !buffer_open[buffer_now])
  else $error("ysr_compound: buffer %0d opened twice", buffer_now);

  close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && !opening |-> buffer_open[buffer_now])
  else $error("ysr_compound: buffer %0d closed while not open", buffer_now);

  one_group_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) opening |-> !group_open)
  else $error("ysr_compound: group opened before the previous one closed");

  pixels_inside_group :
  assert property (@(posedge clk) disable iff (!rst_n) token_start |-> in_group)
  else $error("ysr_compound: token outside an open group");

  release_only_broken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_release_valid |-> ring_release.count == RingCountW'(1))
  else $error("ysr_compound: ring release of more than one frame");

  one_buffer_per_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_open == (group_open ? 2'(1 << group_buffer) : 2'b00))
  else $error("ysr_compound: open buffers differ from the open group");
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      open_once_proof : assert (!opening || !buffer_open[buffer_now]);
      close_once_proof : assert (!closing || opening || buffer_open[buffer_now]);
      one_group_at_a_time_proof : assert (!opening || !group_open);
      pixels_inside_group_proof : assert (!token_start || in_group);
      one_buffer_per_group_proof :
      assert (buffer_open == (group_open ? 2'(1 << group_buffer) : 2'b00));
    end
  end
`endif

endmodule
