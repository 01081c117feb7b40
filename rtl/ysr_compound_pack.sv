module ysr_compound_pack
  import ysr_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  ctx_t                     in_ctx,
    input  logic        [PixelW-1:0] in_position,
    input  logic                     in_last,
    input  logic        [       3:0] in_out_shift,
    input  iq24_t                    in_sum,
    output logic                     frame_valid,
    input  logic                     frame_ready,
    output frame_beat_t              frame,
    output logic                     pixel_hold
);

  localparam int unsigned Depth = Cfg.out_fifo_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BeatSlotW = $clog2(BeatPixels);
  localparam int unsigned PadW = 2;

  typedef struct packed {
    ctx_t ctx;
    logic [PixelW-1:0] position;
    logic last;
  } pixel_info_t;

  typedef struct packed {
    logic signed [OutW-1:0] q;
    logic signed [OutW-1:0] i;
  } iq16_out_t;

  function automatic logic signed [OutW-1:0] saturate(logic signed [AccumW-1:0] value);
    logic signed [AccumW-1:0] high;
    logic signed [AccumW-1:0] low;
    high = AccumW'((1 << (OutW - 1)) - 1);
    low  = -AccumW'(1 << (OutW - 1));
    if (value > high) begin
      return OutW'(high);
    end else if (value < low) begin
      return OutW'(low);
    end
    return OutW'(value);
  endfunction

  // output shift
  logic valid_p1;
  pixel_info_t info_p1;
  iq24_t shifted_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    info_p1 <= '{ctx: in_ctx, position: in_position, last: in_last};
    shifted_p1.i <= in_sum.i >>> in_out_shift;
    shifted_p1.q <= in_sum.q >>> in_out_shift;
  end

  // saturate to 16 bits
  logic valid_p2;
  pixel_info_t info_p2;
  iq16_out_t pixel_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    info_p2 <= info_p1;
    pixel_p2.i <= saturate(shifted_p1.i);
    pixel_p2.q <= saturate(shifted_p1.q);
  end

  // beat assembly
  logic [BeatSlotW-1:0] slot;
  logic [AxiDataW-1:0] beat_data;
  logic [AxiDataW-1:0] assembled;
  logic beat_done;
  logic [PadW-1:0] pad_left;
  logic [PadW-1:0] pad_after;
  ctx_t pad_ctx;
  logic pad_push;
  logic push;
  frame_beat_t push_beat;
  logic push_ready;
  logic [CountW-1:0] fifo_count;

  assign slot = info_p2.position[BeatSlotW-1:0];
  assign beat_done = valid_p2 && (slot == BeatSlotW'(BeatPixels - 1) || info_p2.last);
  assign pad_after = PadW'(3) - info_p2.position[BeatSlotW+:PadW];
  assign pad_push = !beat_done && pad_left != '0;

  // slot 0 opens a beat, so the unused slots of a final beat are zero whatever came before
  always_comb begin
    assembled = (slot == '0) ? '0 : beat_data;
    assembled[32*slot+:32] = pixel_p2;
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      beat_data <= beat_done ? '0 : assembled;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_left <= '0;
      pad_ctx  <= '0;
    end else if (beat_done && info_p2.last) begin
      pad_left <= pad_after;
      pad_ctx  <= info_p2.ctx;
    end else if (pad_push) begin
      pad_left <= pad_left - 1'b1;
    end
  end

  always_comb begin
    push = beat_done || pad_push;
    push_beat = '0;
    if (beat_done) begin
      push_beat.ctx  = info_p2.ctx;
      push_beat.data = assembled;
      push_beat.last = info_p2.last && pad_after == '0;
    end else begin
      push_beat.ctx  = pad_ctx;
      push_beat.last = pad_left == PadW'(1);
    end
  end

  ysr_compound_fifo #(
      .T(frame_beat_t),
      .Depth(Depth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(push_ready),
      .in_data(push_beat),
      .out_valid(frame_valid),
      .out_ready(frame_ready),
      .out_data(frame),
      .count(fifo_count)
  );

  // hold upstream while few entries are free, pad beats still owed count as taken
  logic [CountW:0] taken;

  assign taken = (CountW + 1)'(fifo_count) + (CountW + 1)'(pad_left) + (CountW + 1)'(push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_hold <= 1'b1;
    end else begin
      pixel_hold <= 32'(taken) + HoldSpareBeats > Depth;
    end
  end

`ifndef SYNTHESIS
  never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("ysr_compound_pack: output fifo refused a beat");

  pads_before_next_frame :
  assert property (@(posedge clk) disable iff (!rst_n) beat_done |-> pad_left == '0)
  else $error("ysr_compound_pack: beat completed while pad beats were owed");

  initial begin
    fifo_holds_spare :
    assert (Depth > HoldSpareBeats)
    else $fatal(1, "ysr_compound_pack: fifo depth %0d too small", Depth);
  end
`endif

endmodule
