module ysr_pd_power
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type image_beat_t = ysr_pkg::image_beat_t,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned Slots = Pixels / PowerLanes,
    localparam int unsigned PassSlotW = $clog2(Slots),
    localparam int unsigned AccW = $bits(proj_acc_t),
    localparam int unsigned SlotWordW = 2 * PowerLanes * AccW,
    localparam int unsigned BeatPixelsOut = AxiDataW / Fp32W,
    localparam int unsigned Beats = Pixels / BeatPixelsOut
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic cancel,
    input ctx_t job_ctx,

    // projection banks from the MAC array
    input  logic      proj_valid,
    input  logic      proj_first_pass,
    input  logic      proj_last_pass,
    input  logic      proj_last_tile,
    input  proj_acc_t proj_acc       [2][Pixels],
    output logic      proj_bank_free,

    // image stream
    output logic        image_valid,
    output logic        image_pending,
    input  logic        image_ready,
    output image_beat_t image_beat
);

  localparam int unsigned FromFixedLatency = 3;
  localparam int unsigned BankReadLatency = 1;
  localparam int unsigned ScaleStage = 1 + BankReadLatency + FromFixedLatency + 1;
  localparam int unsigned SquareStage = ScaleStage + FpMulLatency;
  localparam int unsigned PairStage = SquareStage + FpAddLatency;
  localparam int unsigned SumStage = PairStage + FpAddLatency;
  localparam int unsigned WriteStage = SumStage + FpAddLatency;

  // projections carry 22 fraction bits from the coefficients
  localparam logic [7:0] FractionExp = 8'd22;

  typedef struct packed {
    logic valid;
    logic [PassSlotW-1:0] slot;
    logic first_pass;
    logic last_pass;
    logic last_tile;
  } tag_t;

  // bank pair
  logic [          1:0] bank_full_q;
  logic [          1:0] bank_first_q;
  logic [          1:0] bank_last_q;
  logic [          1:0] bank_last_tile_q;
  logic                 write_bank_q;
  logic                 read_bank_q;

  // drain
  logic                 draining_q;
  logic [PassSlotW-1:0] slot_q;
  logic                 power_free_q;
  logic                 drain_start;
  tag_t                 tag              [WriteStage+1];

  assign drain_start = !draining_q && bank_full_q[read_bank_q] && (!bank_first_q[read_bank_q] || power_free_q);

  // bank storage, one word per drain slot with both banks at addresses 0 and 1
  logic [SlotWordW-1:0] slot_wdata[Slots];
  logic [SlotWordW-1:0] slot_rdata[Slots];
  logic [SlotWordW-1:0] read_word;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    for (genvar lane = 0; lane < PowerLanes; lane++) begin : g_pack
      for (genvar set = 0; set < 2; set++) begin : g_set
        assign slot_wdata[slot][(2*lane+set)*AccW+:AccW] = proj_acc[set][PowerLanes*slot+lane];
      end
    end

    ysr_ram_1r1w #(
        .Depth(2),
        .Width(SlotWordW)
    ) u_bank (
        .clk  (clk),
        .re   (draining_q && (slot_q == PassSlotW'(slot))),
        .raddr(read_bank_q),
        .rdata(slot_rdata[slot]),
        .we   (proj_valid),
        .waddr(write_bank_q),
        .wdata(slot_wdata[slot])
    );
  end

  assign read_word = slot_rdata[tag[1].slot];

  // power registers and the output tile
  logic [Fp32W-1:0] power_q         [Pixels];
  logic [Fp32W-1:0] out_q           [Pixels];
  logic             copy_pending_q;
  logic             copy_last_tile_q;
  logic             out_busy_q;
  logic             out_last_tile_q;
  logic [      1:0] beat_q;
  logic             tile_written;

  assign tile_written = tag[WriteStage].valid && tag[WriteStage].last_pass &&
      (tag[WriteStage].slot == PassSlotW'(Slots - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full_q <= '0;
      bank_first_q <= '0;
      bank_last_q <= '0;
      bank_last_tile_q <= '0;
      write_bank_q <= 1'b0;
      read_bank_q <= 1'b0;
      draining_q <= 1'b0;
      slot_q <= '0;
      power_free_q <= 1'b1;
      proj_bank_free <= 1'b0;
      copy_pending_q <= 1'b0;
      copy_last_tile_q <= 1'b0;
      out_busy_q <= 1'b0;
      out_last_tile_q <= 1'b0;
      beat_q <= '0;
    end else if (cancel || start) begin
      bank_full_q <= '0;
      write_bank_q <= 1'b0;
      read_bank_q <= 1'b0;
      draining_q <= 1'b0;
      slot_q <= '0;
      power_free_q <= 1'b1;
      proj_bank_free <= 1'b0;
      copy_pending_q <= 1'b0;
      out_busy_q <= 1'b0;
      beat_q <= '0;
    end else begin
      proj_bank_free <= 1'b0;

      if (proj_valid) begin
        bank_full_q[write_bank_q] <= 1'b1;
        bank_first_q[write_bank_q] <= proj_first_pass;
        bank_last_q[write_bank_q] <= proj_last_pass;
        bank_last_tile_q[write_bank_q] <= proj_last_tile;
        write_bank_q <= !write_bank_q;
      end

      if (drain_start) begin
        draining_q <= 1'b1;
        slot_q <= '0;
        if (bank_last_q[read_bank_q]) begin
          power_free_q <= 1'b0;
        end
      end else if (draining_q) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == PassSlotW'(Slots - 1)) begin
          draining_q <= 1'b0;
          bank_full_q[read_bank_q] <= 1'b0;
          read_bank_q <= !read_bank_q;
          proj_bank_free <= 1'b1;
        end
      end

      // a finished tile moves to the output registers once they are empty
      // the last-tile flag moves with the powers, because the output registers may still hold the tile before
      if (tile_written) begin
        copy_pending_q   <= 1'b1;
        copy_last_tile_q <= tag[WriteStage].last_tile;
      end
      if (copy_pending_q && !out_busy_q) begin
        copy_pending_q <= 1'b0;
        power_free_q <= 1'b1;
        out_busy_q <= 1'b1;
        out_last_tile_q <= copy_last_tile_q;
        beat_q <= '0;
      end

      if (image_valid && image_ready) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == 2'(Beats - 1)) begin
          out_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_pending_q && !out_busy_q) begin
      out_q <= power_q;
    end
  end

  // no beat leaves in the cycle that aborts the image, so every beat precedes the abort
  assign image_valid   = out_busy_q && !cancel;
  assign image_pending = out_busy_q;
  always_comb begin
    image_beat.ctx      = job_ctx;
    image_beat.record   = 1'b0;
    image_beat.velocity = 1'b0;
    image_beat.record   = 1'b0;
    image_beat.last     = out_last_tile_q && (beat_q == 2'(Beats - 1));
    for (int k = 0; k < BeatPixelsOut; k++) begin
      image_beat.data[Fp32W*k+:Fp32W] = out_q[BeatPixelsOut*beat_q+k];
    end
  end

  // tag pipeline of the lanes
  always_comb begin
    tag[0] = '0;
    tag[0].valid = draining_q;
    tag[0].slot = slot_q;
    tag[0].first_pass = bank_first_q[read_bank_q];
    tag[0].last_pass = bank_last_q[read_bank_q];
    tag[0].last_tile = bank_last_tile_q[read_bank_q];
  end

  for (genvar k = 1; k <= WriteStage; k++) begin : g_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag[k] <= '0;
      end else if (cancel || start) begin
        tag[k] <= '0;
      end else begin
        tag[k] <= tag[k-1];
      end
    end
  end

  // lanes: |a|^2 + |b|^2 added into the pixel's power
  logic [Fp32W-1:0] lane_power[PowerLanes];

  for (genvar lane = 0; lane < PowerLanes; lane++) begin : g_lane
    logic signed [ ProjAccW-1:0] part_q    [4];
    logic        [    Fp32W-1:0] float_raw [4];
    logic        [    Fp32W-1:0] float_q   [4];
    logic        [    Fp32W-1:0] square    [4];
    logic        [    Fp32W-1:0] pair_sum  [2];
    logic        [    Fp32W-1:0] total;
    logic        [    Fp32W-1:0] power_in;
    logic        [    Fp32W-1:0] power_out;
    logic        [PassSlotW-1:0] sum_slot;

    proj_acc_t                   set_word  [2];

    for (genvar set = 0; set < 2; set++) begin : g_unpack
      assign set_word[set] = read_word[(2*lane+set)*AccW+:AccW];
    end

    always_ff @(posedge clk) begin
      if (tag[1].valid) begin
        part_q[0] <= set_word[0].re;
        part_q[1] <= set_word[0].im;
        part_q[2] <= set_word[1].re;
        part_q[3] <= set_word[1].im;
      end
    end

    for (genvar k = 0; k < 4; k++) begin : g_part
      ysr_fp_from_fixed #(
          .Width(ProjAccW)
      ) u_float (
          .clk(clk),
          .a  (part_q[k]),
          .y  (float_raw[k])
      );

      always_ff @(posedge clk) begin
        if (float_raw[k][30:23] == 8'd0) begin
          float_q[k] <= '0;
        end else begin
          float_q[k] <= {float_raw[k][31], float_raw[k][30:23] - FractionExp, float_raw[k][22:0]};
        end
      end

      ysr_fp_mul u_square (
          .clk(clk),
          .a  (float_q[k]),
          .b  (float_q[k]),
          .y  (square[k])
      );
    end

    for (genvar k = 0; k < 2; k++) begin : g_pair
      ysr_fp_add u_pair (
          .clk(clk),
          .a  (square[2*k]),
          .b  (square[2*k+1]),
          .y  (pair_sum[k])
      );
    end

    ysr_fp_add u_total (
        .clk(clk),
        .a  (pair_sum[0]),
        .b  (pair_sum[1]),
        .y  (total)
    );

    assign sum_slot = tag[SumStage].slot;
    assign power_in = tag[SumStage].first_pass ? '0 : power_q[PowerLanes*sum_slot+lane];

    ysr_fp_add u_accumulate (
        .clk(clk),
        .a  (power_in),
        .b  (total),
        .y  (power_out)
    );

    assign lane_power[lane] = power_out;
  end

  always_ff @(posedge clk) begin
    if (tag[WriteStage].valid) begin
      for (int lane = 0; lane < PowerLanes; lane++) begin
        power_q[PowerLanes*tag[WriteStage].slot+lane] <= lane_power[lane];
      end
    end
  end

`ifndef SYNTHESIS
  bank_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) proj_valid |-> !bank_full_q[write_bank_q]);

  bank_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) proj_valid && draining_q |-> write_bank_q != read_bank_q);

  // the scheduler starts a projection phase only after the previous image has left or was cancelled
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !draining_q && (bank_full_q == '0) && !copy_pending_q && !out_busy_q);

  // an abort withdraws a beat that waits for ready
  image_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid && !image_ready && !cancel |=> cancel || (image_valid && $stable(
      image_beat
  )));

  copy_free_at_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n) tile_written |-> !copy_pending_q);

  last_with_its_tile :
  assert property (@(posedge clk) disable iff (!rst_n) out_busy_q |=> !out_busy_q || $stable(out_last_tile_q));

  first_pass_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag[0].valid && tag[0].first_pass |-> !copy_pending_q);
`endif

endmodule
