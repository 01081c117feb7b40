module ysr_pd_velocity
  import ysr_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned InBeats = Pixels / BeatPixels,
    localparam int unsigned PixelIndexW = $clog2(Pixels)
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // filtered samples, one frame of a tile in four beats
    input  logic                sample_valid,
    input  logic [AxiDataW-1:0] sample_data,
    input  logic [         1:0] sample_beat,
    input  logic                sample_first_frame,
    input  logic                sample_last_frame,
    input  logic                sample_last_tile,
    output logic                tile_ready,

    // velocity image beats
    output logic                velocity_valid,
    output logic                velocity_pending,
    input  logic                velocity_ready,
    output logic [AxiDataW-1:0] velocity_data,
    output logic                velocity_last
);

  localparam int unsigned CorrW = 40;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = CorrW - LowW;
  localparam int unsigned ProductW = 2 * SampleDataW;
  localparam int unsigned TermHighW = ProductW - LowW + 1;
  localparam int unsigned CarryW = 2;
  localparam int unsigned VelocityW = 16;
  localparam int unsigned OutPixels = AxiDataW / VelocityW;
  localparam int unsigned OutBeats = Pixels / OutPixels;

  typedef logic signed [ProductW-1:0] product_t;

  // one component of a product term, split at bit 16
  typedef struct packed {
    logic signed [TermHighW-1:0] high;
    logic [LowW:0] low;
  } term_t;

  // one component of R: value = (high + carry) * 2^16 + low
  typedef struct packed {
    logic signed [HighW-1:0] high;
    logic [CarryW-1:0] carry;
    logic [LowW-1:0] low;
  } part_t;

  typedef struct packed {
    part_t re;
    part_t im;
  } corr_t;

  typedef struct packed {
    logic bank;
    logic [1:0] beat;
    logic first_frame;
    logic last_frame;
    logic last_tile;
  } beat_tag_t;

  typedef struct packed {
    logic slot;
    logic [PixelIndexW-1:0] pixel;
    logic last_tile;
  } pixel_tag_t;

  function automatic part_t accumulate(part_t acc, term_t term);
    part_t sum;
    {sum.carry, sum.low} = (CarryW + LowW)'(acc.low) + (CarryW + LowW)'(term.low);
    sum.high = acc.high + HighW'(term.high) + HighW'(acc.carry);
    return sum;
  endfunction

  function automatic logic signed [CorrW-1:0] resolve(part_t part);
    return {part.high + HighW'(part.carry), part.low};
  endfunction

  // bank and slot control state
  logic      [            1:0] bank_busy_q;
  logic      [            1:0] bank_full_q;
  logic      [            1:0] bank_last_tile_q;
  logic                        next_bank_q;
  logic                        tile_bank_q;
  logic                        drain_bank_q;
  logic                        draining_q;
  logic      [PixelIndexW-1:0] drain_pixel_q;
  logic                        drain_slot_q;
  logic                        drain_last_tile_q;
  logic                        fill_slot_q;
  logic                        pad_pending_q;
  logic      [            1:0] slot_busy_q;
  logic      [            1:0] slot_full_q;
  logic      [            1:0] slot_zero_q;
  logic                        group_last_q;
  logic                        send_slot_q;
  logic                        send_beat_q;

  logic                        take;
  logic                        first_beat;
  logic                        beat_bank;
  logic                        drain_start;
  logic                        drain_end;
  logic                        pad_insert;
  logic                        send;
  logic                        tile_complete;

  // input stage: current and previous frame of the beat's pixels
  iq16_t                       previous_q        [    Pixels];
  logic                        s0_valid;
  beat_tag_t                   s0_tag;
  iq16_t                       s0_now            [BeatPixels];
  iq16_t                       s0_before         [BeatPixels];

  assign take = sample_valid && !cancel;
  assign first_beat = sample_first_frame && (sample_beat == '0);
  assign beat_bank = first_beat ? next_bank_q : tile_bank_q;
  assign tile_ready = !bank_busy_q[next_bank_q];

  always_ff @(posedge clk) begin
    if (take) begin
      s0_tag.bank <= beat_bank;
      s0_tag.beat <= sample_beat;
      s0_tag.first_frame <= sample_first_frame;
      s0_tag.last_frame <= sample_last_frame;
      s0_tag.last_tile <= sample_last_tile;
      for (int k = 0; k < BeatPixels; k++) begin
        s0_now[k] <= sample_data[32*k+:32];
        s0_before[k] <= previous_q[BeatPixels*sample_beat+k];
        previous_q[BeatPixels*sample_beat+k] <= sample_data[32*k+:32];
      end
    end
  end

  // stage 1: x[t+1] * conj(x[t]) as four real products
  logic      s1_valid;
  beat_tag_t s1_tag;
  product_t  s1_ac    [BeatPixels];
  product_t  s1_bd    [BeatPixels];
  product_t  s1_bc    [BeatPixels];
  product_t  s1_ad    [BeatPixels];

  always_ff @(posedge clk) begin
    s1_tag <= s0_tag;
    if (s0_valid && !s0_tag.first_frame) begin
      for (int k = 0; k < BeatPixels; k++) begin
        s1_ac[k] <= s0_now[k].i * s0_before[k].i;
        s1_bd[k] <= s0_now[k].q * s0_before[k].q;
        s1_bc[k] <= s0_now[k].q * s0_before[k].i;
        s1_ad[k] <= s0_now[k].i * s0_before[k].q;
      end
    end
  end

  // stage 2: real and imaginary sums in a low and a high slice
  logic      s2_valid;
  beat_tag_t s2_tag;
  term_t     s2_re    [BeatPixels];
  term_t     s2_im    [BeatPixels];

  function automatic logic signed [TermHighW-1:0] high_slice(logic [ProductW-LowW-1:0] bits);
    return TermHighW'($signed(bits));
  endfunction

  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    if (s1_valid && !s1_tag.first_frame) begin
      for (int k = 0; k < BeatPixels; k++) begin
        s2_re[k].low <= {1'b0, s1_ac[k][LowW-1:0]} + {1'b0, s1_bd[k][LowW-1:0]};
        s2_re[k].high <= high_slice(
            s1_ac[k][ProductW-1:LowW]
        ) + high_slice(
            s1_bd[k][ProductW-1:LowW]
        );
        // bc - ad as bc + ~ad + 1, with the one in the low slice
        s2_im[k].low <= {1'b0, s1_bc[k][LowW-1:0]} + {1'b0, ~s1_ad[k][LowW-1:0]} + (LowW + 1)'(1);
        s2_im[k].high <= high_slice(
            s1_bc[k][ProductW-1:LowW]
        ) + high_slice(
            ~s1_ad[k][ProductW-1:LowW]
        );
      end
    end
  end

  // stage 3: accumulators, two banks of one tile each
  // frame 0 clears the pixels of its beat, so a bank needs no clearing between tiles and N = 1 gives zero
  corr_t acc_q[2][Pixels];
  corr_t added[Pixels];

  for (genvar p = 0; p < Pixels; p++) begin : g_add
    corr_t current;

    assign current = acc_q[s2_tag.bank][p];
    assign added[p].re = accumulate(current.re, s2_re[p%BeatPixels]);
    assign added[p].im = accumulate(current.im, s2_im[p%BeatPixels]);
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int p = 0; p < Pixels; p++) begin
        if (s2_valid && s2_tag.bank == 1'(bank) && int'(s2_tag.beat) == p / BeatPixels) begin
          acc_q[bank][p] <= s2_tag.first_frame ? '0 : added[p];
        end else if (draining_q && drain_bank_q == 1'(bank)) begin
          acc_q[bank][p] <= (p == Pixels - 1) ? '0 : acc_q[bank][(p+1)%Pixels];
        end
      end
    end
  end

  assign tile_complete = s2_valid && s2_tag.last_frame && (s2_tag.beat == 2'(InBeats - 1));

  // drain: pixel 0 of the bank leaves and the bank shifts down by one
  logic                    fold_valid;
  logic signed [CorrW-1:0] fold_re;
  logic signed [CorrW-1:0] fold_im;
  pixel_tag_t              fold_tag;

  assign drain_start = !draining_q && bank_full_q[drain_bank_q] && !slot_busy_q[fill_slot_q] && !pad_pending_q;
  assign drain_end = draining_q && (drain_pixel_q == PixelIndexW'(Pixels - 1));

  always_ff @(posedge clk) begin
    if (draining_q) begin
      fold_re <= resolve(acc_q[drain_bank_q][0].re);
      fold_im <= resolve(acc_q[drain_bank_q][0].im);
      fold_tag.slot <= drain_slot_q;
      fold_tag.pixel <= drain_pixel_q;
      fold_tag.last_tile <= drain_last_tile_q;
    end
  end

  // phase of every pixel
  logic                        phase_valid;
  logic signed [VelocityW-1:0] phase;
  pixel_tag_t                  phase_tag;

  ysr_cordic #(
      .Width(CorrW),
      .tag_t(pixel_tag_t)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .cancel   (cancel),
      .in_valid (fold_valid),
      .in_re    (fold_re),
      .in_im    (fold_im),
      .in_tag   (fold_tag),
      .out_valid(phase_valid),
      .out_phase(phase),
      .out_tag  (phase_tag)
  );

  // output slots: two tiles make a group of four beats
  logic [VelocityW-1:0] slot_q[2][Pixels];

  always_ff @(posedge clk) begin
    if (phase_valid) begin
      slot_q[phase_tag.slot][phase_tag.pixel] <= phase;
    end
  end

  assign pad_insert = pad_pending_q && fill_slot_q && !slot_busy_q[1];
  assign send = velocity_valid && velocity_ready;

  assign velocity_valid = slot_full_q[send_slot_q] && !cancel;
  assign velocity_pending = slot_full_q[send_slot_q];
  assign velocity_last = send_slot_q && (send_beat_q == 1'(OutBeats - 1)) && group_last_q;
  always_comb begin
    for (int k = 0; k < OutPixels; k++) begin
      velocity_data[VelocityW*k+:VelocityW] =
          slot_zero_q[send_slot_q] ? '0 : slot_q[send_slot_q][OutPixels*send_beat_q+k];
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      fold_valid <= 1'b0;
      bank_busy_q <= '0;
      bank_full_q <= '0;
      bank_last_tile_q <= '0;
      next_bank_q <= 1'b0;
      tile_bank_q <= 1'b0;
      drain_bank_q <= 1'b0;
      draining_q <= 1'b0;
      drain_pixel_q <= '0;
      drain_slot_q <= 1'b0;
      drain_last_tile_q <= 1'b0;
      fill_slot_q <= 1'b0;
      pad_pending_q <= 1'b0;
      slot_busy_q <= '0;
      slot_full_q <= '0;
      slot_zero_q <= '0;
      group_last_q <= 1'b0;
      send_slot_q <= 1'b0;
      send_beat_q <= 1'b0;
    end else if (cancel) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      fold_valid <= 1'b0;
      bank_busy_q <= '0;
      bank_full_q <= '0;
      next_bank_q <= 1'b0;
      tile_bank_q <= 1'b0;
      drain_bank_q <= 1'b0;
      draining_q <= 1'b0;
      drain_pixel_q <= '0;
      fill_slot_q <= 1'b0;
      pad_pending_q <= 1'b0;
      slot_busy_q <= '0;
      slot_full_q <= '0;
      slot_zero_q <= '0;
      group_last_q <= 1'b0;
      send_slot_q <= 1'b0;
      send_beat_q <= 1'b0;
    end else begin
      s0_valid   <= sample_valid;
      s1_valid   <= s0_valid;
      s2_valid   <= s1_valid;
      fold_valid <= draining_q;

      // tiles in the banks
      if (sample_valid && first_beat) begin
        bank_busy_q[next_bank_q] <= 1'b1;
        tile_bank_q <= next_bank_q;
        next_bank_q <= !next_bank_q;
      end
      if (tile_complete) begin
        bank_full_q[s2_tag.bank] <= 1'b1;
        bank_last_tile_q[s2_tag.bank] <= s2_tag.last_tile;
      end

      // drain into the CORDIC
      if (drain_start) begin
        draining_q <= 1'b1;
        drain_pixel_q <= '0;
        drain_slot_q <= fill_slot_q;
        drain_last_tile_q <= bank_last_tile_q[drain_bank_q];
        slot_busy_q[fill_slot_q] <= 1'b1;
        slot_zero_q[fill_slot_q] <= 1'b0;
        fill_slot_q <= !fill_slot_q;
        // a last tile in the first slot leaves the group half full
        if (bank_last_tile_q[drain_bank_q] && !fill_slot_q) begin
          pad_pending_q <= 1'b1;
        end
      end
      if (draining_q) begin
        drain_pixel_q <= drain_pixel_q + 1'b1;
      end
      if (drain_end) begin
        draining_q <= 1'b0;
        bank_busy_q[drain_bank_q] <= 1'b0;
        bank_full_q[drain_bank_q] <= 1'b0;
        drain_bank_q <= !drain_bank_q;
      end

      // results into the slots
      if (phase_valid && phase_tag.pixel == PixelIndexW'(Pixels - 1)) begin
        slot_full_q[phase_tag.slot] <= 1'b1;
        if (phase_tag.slot) begin
          group_last_q <= phase_tag.last_tile;
        end
      end
      if (pad_insert) begin
        pad_pending_q <= 1'b0;
        fill_slot_q <= 1'b0;
        slot_busy_q[1] <= 1'b1;
        slot_full_q[1] <= 1'b1;
        slot_zero_q[1] <= 1'b1;
        group_last_q <= 1'b1;
      end

      // output beats
      if (send) begin
        send_beat_q <= !send_beat_q;
        if (send_beat_q == 1'(OutBeats - 1)) begin
          slot_busy_q[send_slot_q] <= 1'b0;
          slot_full_q[send_slot_q] <= 1'b0;
          send_slot_q <= !send_slot_q;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [1:0] expected_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_beat_q <= '0;
    end else if (cancel) begin
      expected_beat_q <= '0;
    end else if (sample_valid) begin
      expected_beat_q <= sample_beat + 1'b1;
    end
  end

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || cancel) sample_valid |-> sample_beat == expected_beat_q);

  tile_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || cancel) sample_valid && first_beat |-> tile_ready);

  // a sequencer may act on tile_ready some cycles before its first beat arrives
  tile_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_ready && !(sample_valid && first_beat) && !cancel |=> tile_ready);

  accumulate_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> bank_busy_q[s2_tag.bank] && !bank_full_q[s2_tag.bank]);

  drain_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining_q && s2_valid |-> s2_tag.bank != drain_bank_q);

  result_into_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_valid |-> slot_busy_q[phase_tag.slot] && !slot_full_q[phase_tag.slot]);

  // a cancel withdraws a beat that waits for ready
  velocity_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      velocity_valid && !velocity_ready && !cancel |=> cancel || (velocity_valid && $stable(
      velocity_data
  ) && $stable(
      velocity_last
  )));
`endif

endmodule
