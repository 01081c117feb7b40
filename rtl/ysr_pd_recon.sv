module ysr_pd_recon
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type filt_beat_t = ysr_pkg::filt_beat_t,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned TailW = $clog2(Pixels)
) (
    input logic clk,
    input logic rst_n,

    input logic                          start,
    input logic                          cancel,
    input ctx_t                          job_ctx,
    input filter_cfg_t                   filter,
    input logic        [FrameCountW-1:0] frames,
    input logic        [      TailW-1:0] tail_pixels,

    // coefficients from the projection passes
    input logic                   proj_valid,
    input logic      [FrameW-1:0] proj_pair,
    input proj_acc_t              proj_acc  [2][Pixels],

    // coefficient rows for the reconstruction passes
    input  logic               recon_req_valid,
    input  logic               recon_req_first,
    input  logic  [FrameW-1:0] recon_req_row,
    input  logic  [FrameW-1:0] recon_req_column,
    output coef_t              coef_row        [Pixels],
    output logic               pass_ready,
    output logic               idle,

    // accumulated frame pairs
    input logic              recon_valid,
    input logic [FrameW-1:0] recon_row,
    input logic              recon_last_tile,

    // filtered stream
    output logic       filt_valid,
    input  logic       filt_ready,
    output filt_beat_t filt_beat,
    output logic       filt_done,

    // rounded samples to the velocity estimate
    output logic                sample_valid,
    output logic [AxiDataW-1:0] sample_data,
    output logic [         1:0] sample_beat,
    output logic                sample_first_frame,
    output logic                sample_last_frame,
    output logic                sample_last_tile
);

  localparam int unsigned Columns = Cfg.max_frames;
  localparam int unsigned ReconSlotW = $clog2(ReconSlots);
  localparam int unsigned RowAddrW = $clog2(Columns / 2);
  localparam int unsigned CoefRowW = Pixels * $bits(coef_t);
  localparam int unsigned AccW = $bits(proj_acc_t);
  localparam int unsigned ReconSlotWordW = ReconBeatPixels * AccW;
  localparam int unsigned FifoDepth = 2 * ReconSlots;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned CoefReadTap = CoefLatency - 1;
  localparam int unsigned CoarseW = 32;
  localparam int unsigned CoarseBase = 3;
  localparam int unsigned CoarseStep = 8;
  localparam int unsigned FineW = $clog2(CoarseStep);
  localparam int unsigned ShiftStepW = FineW + 2;
  localparam int unsigned ShiftStepBias = 15;
  localparam int unsigned ScaledW = ProjAccW - 17;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [1:0] beat;
    logic first_frame;
    logic last_frame;
    logic last_tile;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic [ReconSlotW-1:0] slot;
    logic first_frame;
    logic last_frame;
    logic last_tile;
  } tag_t;

  // the coarse shift keeps 32 bits, a flag that the bits above them are copies of bit 31, and the sign
  typedef struct packed {
    logic negative;
    logic high_fits;
    logic [CoarseW-1:0] value;
  } coarse_t;

  typedef struct packed {
    logic negative;
    logic fits;
    logic [CoefW-1:0] half;
    logic round;
  } fine_t;

  // Y >>> (3 + 8 step), the rest of the shift to 18 - s is left to the fine step
  function automatic coarse_t coarse_of(logic [ProjAccW-1:0] sum, logic [1:0] step);
    logic [ProjAccW-1:0] shifted;
    coarse_t result;
    unique case (step)
      2'd0: shifted = $signed(sum) >>> CoarseBase;
      2'd1: shifted = $signed(sum) >>> (CoarseBase + CoarseStep);
      2'd2: shifted = $signed(sum) >>> (CoarseBase + 2 * CoarseStep);
      default: shifted = $signed(sum) >>> (CoarseBase + 3 * CoarseStep);
    endcase
    result.negative = sum[ProjAccW-1];
    result.high_fits = (shifted[ProjAccW-1:CoarseW-1] == '0) || (shifted[ProjAccW-1:CoarseW-1] == '1);
    result.value = shifted[CoarseW-1:0];
    return result;
  endfunction

  // Z = Y >>> (18 - s), split into floor(Z / 2), its rounding bit and the saturation test
  function automatic fine_t fine_of(coarse_t coarse, logic [FineW-1:0] step);
    logic [CoarseW-1:0] shifted;
    fine_t result;
    shifted = $signed(coarse.value) >>> step;
    result.negative = coarse.negative;
    result.fits = coarse.high_fits &&
        ((shifted[CoarseW-1:CoefW] == '0) || (shifted[CoarseW-1:CoefW] == '1));
    result.half = shifted[CoefW:1];
    result.round = shifted[0];
    return result;
  endfunction

  // c = sat24(floor((Z + 1) / 2))
  function automatic logic [CoefW-1:0] coef_of(fine_t fine);
    if (!fine.fits) begin
      return fine.negative ? {1'b1, {(CoefW - 1) {1'b0}}} : {1'b0, {(CoefW - 1) {1'b1}}};
    end else if (fine.round && (fine.half == {1'b0, {(CoefW - 1) {1'b1}}})) begin
      return {1'b0, {(CoefW - 1) {1'b1}}};
    end
    return fine.half + CoefW'(fine.round);
  endfunction

  // x = sat16(floor((Z + 1) / 2)) with Z = floor(X / 2^17)
  function automatic logic [SampleDataW-1:0] sample_of(logic [ScaledW-1:0] scaled);
    logic [ScaledW-2:0] half;
    logic fits;
    half = scaled[ScaledW-1:1];
    fits = (half[ScaledW-2:SampleDataW-1] == '0) || (half[ScaledW-2:SampleDataW-1] == '1);
    if (!fits) begin
      return half[ScaledW-2] ? {1'b1, {(SampleDataW - 1) {1'b0}}} : {1'b0, {(SampleDataW - 1) {1'b1}}};
    end else if (scaled[0] && (half[SampleDataW-1:0] == {1'b0, {(SampleDataW - 1) {1'b1}}})) begin
      return {1'b0, {(SampleDataW - 1) {1'b1}}};
    end
    return half[SampleDataW-1:0] + SampleDataW'(scaled[0]);
  endfunction

  // filter shift as coarse and fine steps, 15 - s = 8 coarse + fine
  logic [1:0] coarse_step_q;
  logic [FineW-1:0] fine_step_q;
  logic [ShiftStepW-1:0] shift_steps;

  assign shift_steps = ShiftStepW'(ShiftStepBias - 32'(filter.shift));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_step_q <= '0;
      fine_step_q   <= '0;
    end else begin
      coarse_step_q <= shift_steps[ShiftStepW-1:FineW];
      fine_step_q   <= shift_steps[FineW-1:0];
    end
  end

  // coefficient conversion: coarse shift as the pass hands over, then the fine shift and the saturation
  // test, then the rounding on the way into the store
  logic                   coarse_valid_q;
  logic                   fine_valid_q;
  logic    [RowAddrW-1:0] coarse_pair_q;
  logic    [RowAddrW-1:0] fine_pair_q;
  coarse_t                coarse_re_q    [2] [Pixels];
  coarse_t                coarse_im_q    [2] [Pixels];
  fine_t                  fine_re_q      [2] [Pixels];
  fine_t                  fine_im_q      [2] [Pixels];
  logic    [CoefRowW-1:0] store_wdata    [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_valid_q <= 1'b0;
      fine_valid_q   <= 1'b0;
    end else begin
      coarse_valid_q <= proj_valid && !cancel;
      fine_valid_q   <= coarse_valid_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (proj_valid) begin
      coarse_pair_q <= RowAddrW'(proj_pair);
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          coarse_re_q[s][p] <= coarse_of(proj_acc[s][p].re, coarse_step_q);
          coarse_im_q[s][p] <= coarse_of(proj_acc[s][p].im, coarse_step_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_valid_q) begin
      fine_pair_q <= coarse_pair_q;
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < Pixels; p++) begin
          fine_re_q[s][p] <= fine_of(coarse_re_q[s][p], fine_step_q);
          fine_im_q[s][p] <= fine_of(coarse_im_q[s][p], fine_step_q);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < Pixels; p++) begin
        store_wdata[s][2*CoefW*p+:2*CoefW] = {coef_of(fine_im_q[s][p]), coef_of(fine_re_q[s][p])};
      end
    end
  end

  // coefficient store: even columns in bank 0, odd columns in bank 1
  logic                read_valid [CoefReadTap+1];
  logic [  FrameW-1:0] read_column[CoefReadTap+1];
  logic                read_odd_q;
  logic [CoefRowW-1:0] store_rdata[            2];

  assign read_valid[0]  = recon_req_valid;
  assign read_column[0] = recon_req_column;

  for (genvar k = 1; k <= CoefReadTap; k++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid[k] <= 1'b0;
      end else begin
        read_valid[k] <= read_valid[k-1] && !cancel;
      end
    end

    always_ff @(posedge clk) begin
      read_column[k] <= read_column[k-1];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_store
    ysr_ram_1r1w #(
        .Depth(Columns / 2),
        .Width(CoefRowW)
    ) u_store (
        .clk  (clk),
        .re   (read_valid[CoefReadTap]),
        .raddr(RowAddrW'(read_column[CoefReadTap] >> 1)),
        .rdata(store_rdata[bank]),
        .we   (fine_valid_q),
        .waddr(fine_pair_q),
        .wdata(store_wdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    read_odd_q <= read_column[CoefReadTap][0];
  end

  for (genvar p = 0; p < Pixels; p++) begin : g_coef_row
    assign coef_row[p] = store_rdata[read_odd_q][2*CoefW*p+:2*CoefW];
  end

  // frame pair slots: slot 4s + b holds pixels 16b to 16b + 15 of frame t + s
  logic                      drain_q;
  logic [    ReconSlotW-1:0] slot_q;
  logic [    ReconSlotW-1:0] slot_end_q;
  logic                      pair_first_q;
  logic                      pair_single_q;
  logic                      pair_final_q;
  logic                      pair_last_tile_q;
  logic [ReconSlotWordW-1:0] slot_wdata       [ReconSlots];
  logic [ReconSlotWordW-1:0] slot_rdata       [ReconSlots];
  tag_t                      tag              [         4];

  for (genvar slot = 0; slot < ReconSlots; slot++) begin : g_slot
    for (genvar k = 0; k < ReconBeatPixels; k++) begin : g_pack
      assign slot_wdata[slot][AccW*k+:AccW] = proj_acc[slot/4][ReconBeatPixels*(slot%4)+k];
    end

    ysr_ram_1r1w #(
        .Depth(1),
        .Width(ReconSlotWordW)
    ) u_slot (
        .clk  (clk),
        .re   (drain_q && (slot_q == ReconSlotW'(slot))),
        .raddr(1'b0),
        .rdata(slot_rdata[slot]),
        .we   (recon_valid),
        .waddr(1'b0),
        .wdata(slot_wdata[slot])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      slot_q <= '0;
      slot_end_q <= '0;
      pair_first_q <= 1'b0;
      pair_single_q <= 1'b0;
      pair_final_q <= 1'b0;
      pair_last_tile_q <= 1'b0;
    end else if (cancel || start) begin
      drain_q <= 1'b0;
      slot_q  <= '0;
    end else if (recon_valid) begin
      drain_q <= 1'b1;
      slot_q <= '0;
      pair_first_q <= (recon_row == '0);
      pair_single_q <= (FrameCountW'(recon_row) + 1'b1 == frames);
      pair_final_q <= (FrameCountW'(recon_row) + FrameCountW'(2) >= frames);
      pair_last_tile_q <= recon_last_tile;
      slot_end_q <= (FrameCountW'(recon_row) + 1'b1 == frames) ? ReconSlotW'(ReconSlots / 2 - 1) :
          ReconSlotW'(ReconSlots - 1);
    end else if (drain_q) begin
      slot_q <= slot_q + 1'b1;
      if (slot_q == slot_end_q) begin
        drain_q <= 1'b0;
      end
    end
  end

  always_comb begin
    tag[0] = '0;
    tag[0].valid = drain_q;
    tag[0].slot = slot_q;
    tag[0].first_frame = pair_first_q && !slot_q[ReconSlotW-1];
    tag[0].last_frame = pair_final_q && (pair_single_q || slot_q[ReconSlotW-1]);
    tag[0].last_tile = pair_last_tile_q;
  end

  for (genvar k = 1; k < 4; k++) begin : g_tag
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

  // rounding by 18 bits, pixels past P set to zero
  logic   [        ScaledW-1:0] scaled_re_q[ReconBeatPixels];
  logic   [        ScaledW-1:0] scaled_im_q[ReconBeatPixels];
  logic   [ReconBeatPixels-1:0] keep_q;
  entry_t                       rounded_q;

  always_ff @(posedge clk) begin
    if (tag[1].valid) begin
      for (int k = 0; k < ReconBeatPixels; k++) begin
        proj_acc_t value;
        logic [TailW-1:0] pixel;
        value = slot_rdata[tag[1].slot][AccW*k+:AccW];
        pixel = TailW'(ReconBeatPixels * 32'(tag[1].slot[1:0]) + k);
        scaled_re_q[k] <= value.re[ProjAccW-1:ProjAccW-ScaledW];
        scaled_im_q[k] <= value.im[ProjAccW-1:ProjAccW-ScaledW];
        keep_q[k] <= !(tag[1].last_tile && (tail_pixels != '0) && (pixel >= tail_pixels));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag[2].valid) begin
      rounded_q.beat <= tag[2].slot[1:0];
      rounded_q.first_frame <= tag[2].first_frame;
      rounded_q.last_frame <= tag[2].last_frame;
      rounded_q.last_tile <= tag[2].last_tile;
      for (int k = 0; k < ReconBeatPixels; k++) begin
        rounded_q.data[32*k+:32] <= keep_q[k] ?
            {sample_of(scaled_im_q[k]), sample_of(scaled_re_q[k])} : '0;
      end
    end
  end

  // beat queue, reserved a pass at a time
  entry_t                  fifo_q      [FifoDepth];
  logic   [  FifoPtrW-1:0] write_ptr_q;
  logic   [  FifoPtrW-1:0] read_ptr_q;
  logic   [FifoCountW-1:0] count_q;
  logic   [FifoCountW-1:0] reserved_q;
  logic                    push;
  logic                    pop;
  logic                    head_valid;
  entry_t                  head;
  logic   [FifoCountW-1:0] pass_beats;

  assign push = tag[3].valid;
  assign head_valid = (count_q != '0);
  assign head = fifo_q[read_ptr_q];
  assign pop = head_valid && !cancel && (!filter.ensemble || filt_ready);
  assign pass_beats = (FrameCountW'(recon_req_row) + 1'b1 == frames) ? FifoCountW'(ReconSlots / 2) :
      FifoCountW'(ReconSlots);
  assign pass_ready = (reserved_q <= FifoCountW'(FifoDepth - ReconSlots));
  assign idle = (reserved_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      reserved_q <= '0;
      filt_done <= 1'b0;
    end else if (cancel || start) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      reserved_q <= '0;
      filt_done <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + FifoCountW'(push) - FifoCountW'(pop);
      reserved_q <= reserved_q + ((recon_req_valid && recon_req_first) ? pass_beats : '0) -
          FifoCountW'(pop);
      filt_done <= pop && filter.ensemble && head.last_frame && head.last_tile && (head.beat == 2'd3);
    end
  end

  // one register per entry, so synthesis keeps the queue in flops rather than a memory
  for (genvar e = 0; e < FifoDepth; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && (write_ptr_q == FifoPtrW'(e))) begin
        fifo_q[e] <= rounded_q;
      end
    end
  end

  // streams
  assign filt_valid = head_valid && filter.ensemble && !cancel;
  always_comb begin
    filt_beat = '0;
    filt_beat.ctx = job_ctx;
    filt_beat.data = head.data;
    filt_beat.block_last = head.last_frame && (head.beat == 2'd3);
    filt_beat.last = head.last_frame && head.last_tile && (head.beat == 2'd3);
  end

  assign sample_valid = pop && filter.velocity;
  assign sample_data = head.data;
  assign sample_beat = head.beat;
  assign sample_first_frame = head.first_frame;
  assign sample_last_frame = head.last_frame;
  assign sample_last_tile = head.last_tile;

  // pair numbers stay below half the frame count
  logic unused_pair;
  assign unused_pair = ^proj_pair;

`ifndef SYNTHESIS
  fifo_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) <= FifoDepth && count_q <= reserved_q);

  push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count_q) < FifoDepth);

  slots_free :
  assert property (@(posedge clk) disable iff (!rst_n) recon_valid |-> !drain_q);

  pass_needs_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_req_valid && recon_req_first |-> pass_ready);

  filt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      filt_valid && !filt_ready && !cancel |=> cancel || (filt_valid && $stable(
      filt_beat
  )));

  quiet_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !filter.ensemble && !filter.velocity |-> !recon_req_valid && !recon_valid);
`endif

endmodule
