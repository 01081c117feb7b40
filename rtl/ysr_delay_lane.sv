module ysr_delay_lane
  import ysr_pkg::*;
  import ysr_delay_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           advance,
    input  logic                           prep_pixel,
    input  step_kind_e                     prep_kind,
    input  logic                           prep_from_loop,
    input  logic                           prep_side_write,
    input  logic        [  SlotIndexW-1:0] prep_slot,
    input  logic                           prep_bank,
    input  logic        [  DepthStepW-1:0] prep_depth_step,
    input  logic signed [       StepW-1:0] prep_lateral_step,
    input  logic signed [     OffsetW-1:0] apod_offset,
    input  logic                           apod_bank,
    input  logic signed [  DelayFullW-1:0] delay_tx,
    input  logic        [       GainW-1:0] delay_gain,
    input  logic                           check_pixel,
    input  logic        [  ChanCountW-1:0] check_channels,
    input  logic        [SampleCountW-1:0] check_samples,
    input  logic        [            15:0] check_demod_step,
    input  logic        [       ApodW-1:0] weight_window    [WindowEntries],
    input  logic                           start_write,
    input  logic        [  SlotIndexW-1:0] start_slot,
    input  range_t                         start_range,
    input  residue_t                       start_residue,
    input  logic                           const_write,
    input  logic                           const_bank,
    input  logic        [             7:0] const_pitch,
    input  logic        [            16:0] const_dx_pitch,
    output lane_ctl_t                      ctl,
    output logic        [   ReadAddrW-1:0] even_addr,
    output logic        [   ReadAddrW-1:0] odd_addr
);

  localparam int unsigned PitchW = 15;
  localparam int unsigned MagnitudeW = OffsetW - 1;
  localparam logic [RangeW-1:0] SearchSpan = RangeW'(256);

  typedef struct packed {
    logic signed [RemainderW-1:0] rem;
    range_t root;
  } search_t;

  // one radix-4 digit of the search: take the largest m in 0..3 with root + m*2^b still in range
  function automatic search_t digit4(search_t value, int unsigned position);
    logic signed [RemainderW-1:0] twice;
    logic signed [RemainderW-1:0] four;
    logic signed [RemainderW-1:0] trial1;
    logic signed [RemainderW-1:0] trial2;
    logic signed [RemainderW-1:0] trial3;
    longint step;
    search_t result;
    step   = longint'(1) << position;
    twice  = RemainderW'(value.root) <<< (position + 1);
    four   = RemainderW'(value.root) <<< (position + 2);
    trial1 = value.rem - twice - RemainderW'(step * step - step);
    trial2 = value.rem - four - RemainderW'(4 * step * step - 2 * step);
    trial3 = value.rem - twice - four - RemainderW'(9 * step * step - 3 * step);
    result = value;
    if (trial3 >= 0) begin
      result.rem  = trial3;
      result.root = value.root + RangeW'(3 * step);
    end else if (trial2 >= 0) begin
      result.rem  = trial2;
      result.root = value.root + RangeW'(2 * step);
    end else if (trial1 >= 0) begin
      result.rem  = trial1;
      result.root = value.root + RangeW'(step);
    end
    return result;
  endfunction

  function automatic search_t digit2(search_t value, int unsigned position);
    logic signed [RemainderW-1:0] trial;
    longint step;
    search_t result;
    step = longint'(1) << position;
    trial = value.rem - (RemainderW'(value.root) <<< (position + 1)) - RemainderW'(step * step - step);
    result = value;
    if (trial >= 0) begin
      result.rem  = trial;
      result.root = value.root + RangeW'(step);
    end
    return result;
  endfunction

  // lane constants for both banks
  logic [PitchW-1:0] pitch_product;
  logic [LaneConstW-1:0] lateral_product;
  logic [PitchW-1:0] lane_pitch[2];
  logic [LaneConstW-1:0] lane_lateral[2];

  always_ff @(posedge clk) begin
    pitch_product   <= PitchW'(Lane) * PitchW'(const_pitch);
    lateral_product <= LaneConstW'(Lane) * LaneConstW'(const_dx_pitch);
    if (const_write) begin
      lane_pitch[const_bank]   <= pitch_product;
      lane_lateral[const_bank] <= lateral_product;
    end
  end

  // start values of the group and row-0 values of the column group
  range_t start_range_q[SlotCount];
  residue_t start_residue_q[SlotCount];
  range_t side_range[SlotCount];
  residue_t side_residue[SlotCount];

  always_ff @(posedge clk) begin
    if (start_write) begin
      start_range_q[start_slot]   <= start_range;
      start_residue_q[start_slot] <= start_residue;
    end
  end

  // step preparation
  range_t prep_range;
  residue_t prep_residue;
  logic signed [StepW-1:0] prep_step;
  range_t entry_range;
  residue_t entry_residue;
  logic signed [StepW-1:0] entry_step;
  logic entry_from_loop;
  logic entry_side_write;
  logic [SlotIndexW-1:0] entry_slot;

  always_comb begin
    prep_range   = (prep_kind == StepStart) ? start_range_q[prep_slot] : side_range[prep_slot];
    prep_residue = (prep_kind == StepStart) ? start_residue_q[prep_slot] : side_residue[prep_slot];
    unique case (prep_kind)
      StepLateral: prep_step = prep_lateral_step - StepW'(lane_lateral[prep_bank]);
      StepDepth: prep_step = StepW'(prep_depth_step);
      default: prep_step = '0;
    endcase
  end

  // pixel marks of the passes, for the checks below
  logic pass_pixel[0:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= 8; stage++) begin
        pass_pixel[stage] <= 1'b0;
      end
    end else if (advance) begin
      pass_pixel[0] <= prep_pixel;
      for (int stage = 1; stage <= 8; stage++) begin
        pass_pixel[stage] <= pass_pixel[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      entry_range <= prep_range;
      entry_residue <= prep_residue;
      entry_step <= prep_step;
      entry_from_loop <= prep_from_loop;
      entry_side_write <= prep_side_write;
      entry_slot <= prep_slot;
    end
  end

  // recurrence: eight passes in flight, one per interleaved column
  range_t loop_range;
  residue_t loop_residue;
  range_t old_range;
  residue_t old_residue;
  logic near;
  range_t base_next;
  logic signed [RemainderW-1:0] correction_next;

  range_t base_q;
  residue_t residue_q;
  logic signed [StepW-1:0] step_q;
  logic signed [RemainderW-1:0] correction_q;
  search_t search_q[1:6];
  logic side_write_q[0:6];
  logic [SlotIndexW-1:0] slot_q[0:6];
  search_t search_start;

  assign old_range = entry_from_loop ? loop_range : entry_range;
  assign old_residue = entry_from_loop ? loop_residue : entry_residue;
  assign near = old_range < SearchSpan;

  // the search covers base to base+511; below 256 it starts from zero and needs the small square
  always_comb begin
    if (near) begin
      base_next = '0;
      correction_next = RemainderW'(old_range[7:0] * old_range[7:0]);
    end else begin
      base_next = old_range - SearchSpan;
      correction_next = RemainderW'(old_range - RangeW'(128)) <<< 9;
    end
  end

  assign search_start.rem = RemainderW'(residue_q) + RemainderW'(step_q) + correction_q +
      RemainderW'(base_q) - RemainderW'(1);
  assign search_start.root = base_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      base_q <= base_next;
      residue_q <= old_residue;
      step_q <= entry_step;
      correction_q <= correction_next;
      side_write_q[0] <= entry_side_write;
      slot_q[0] <= entry_slot;

      search_q[1] <= search_start;
      search_q[2] <= digit2(search_q[1], 8);
      search_q[3] <= digit4(search_q[2], 6);
      search_q[4] <= digit4(search_q[3], 4);
      search_q[5] <= digit4(search_q[4], 2);
      search_q[6] <= digit4(search_q[5], 0);
      for (int stage = 1; stage <= 6; stage++) begin
        side_write_q[stage] <= side_write_q[stage-1];
        slot_q[stage] <= slot_q[stage-1];
      end

      loop_range   <= search_q[6].root;
      loop_residue <= ResidueW'(search_q[6].rem - RemainderW'(search_q[6].root) + RemainderW'(1));
      if (side_write_q[6]) begin
        side_range[slot_q[6]] <= search_q[6].root;
        side_residue[slot_q[6]] <=
            ResidueW'(search_q[6].rem - RemainderW'(search_q[6].root) + RemainderW'(1));
      end
    end
  end

  // aperture offset
  logic signed [OffsetW:0] offset;
  logic [MagnitudeW-1:0] magnitude;

  assign offset = (OffsetW + 1)'(apod_offset) - (OffsetW + 1)'(lane_pitch[apod_bank]);

  always_ff @(posedge clk) begin
    if (advance) begin
      magnitude <= offset[OffsetW] ? MagnitudeW'(-offset) : MagnitudeW'(offset);
    end
  end

  // delay and window index products
  logic signed [DelayFullW-1:0] delay;
  logic [MagnitudeW+12:0] index_low;
  logic [MagnitudeW+11:0] index_high;

  always_ff @(posedge clk) begin
    if (advance) begin
      delay <= DelayFullW'(loop_range) + delay_tx;
      index_low <= (MagnitudeW + 13)'(magnitude) * (MagnitudeW + 13)'(delay_gain[12:0]);
      index_high <= (MagnitudeW + 12)'(magnitude) * (MagnitudeW + 12)'(delay_gain[GainW-1:13]);
    end
  end

  // validity, phase, window index
  logic [MagnitudeW+GainW:0] index_product;
  logic [SampleW-1:0] sample;
  logic [PhaseW-1:0] phase_turns;
  logic [15-PhaseW:0] unused_phase_low;
  logic in_record;
  logic lane_valid;
  logic index_inside;
  logic [WindowW-1:0] index;
  logic [SampleW-1:0] sample_q;
  logic [DelayFracW-1:0] frac_q;
  logic [PhaseW-1:0] phase_q;

  assign index_product = (MagnitudeW + GainW + 1)'(index_low) +
      ((MagnitudeW + GainW + 1)'(index_high) << 13);
  assign sample = delay[SampleW+DelayFracW-1:DelayFracW];
  assign {phase_turns, unused_phase_low} = 16'(delay[15:0] * check_demod_step);
  assign in_record = !delay[DelayFullW-1] &&
      ((delay >>> DelayFracW) + DelayFullW'(2) <= DelayFullW'(check_samples));

  always_ff @(posedge clk) begin
    if (advance) begin
      lane_valid <= check_pixel && in_record && (ChanCountW'(Lane) < check_channels);
      index_inside <= index_product < (MagnitudeW + GainW + 1)'(1 << 24);
      index <= index_product[23:18];
      sample_q <= sample;
      frac_q <= delay[DelayFracW-1:0];
      phase_q <= phase_turns;
    end
  end

  // outputs
  always_ff @(posedge clk) begin
    if (advance) begin
      ctl.valid  <= lane_valid;
      ctl.sample <= sample_q;
      ctl.frac   <= frac_q;
      ctl.phase  <= phase_q;
      ctl.weight <= (lane_valid && index_inside) ? weight_window[index] : '0;
      // a lane outside the record reads word 0, so no array is addressed past its depth
      even_addr  <= lane_valid ? ReadAddrW'((sample_q + 1'b1) >> 1) : '0;
      odd_addr   <= lane_valid ? ReadAddrW'(sample_q >> 1) : '0;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) pass_pixel[1] |-> search_start.rem >= 0)
  else $error("recurrence search started above the rounded root");
  assert property (@(posedge clk) disable iff (!rst_n) pass_pixel[8] |-> loop_residue <= $signed(
      ResidueW'(loop_range)
  ))
  else $error("receive distance below the rounded root");
  assert property (@(posedge clk) disable iff (!rst_n) pass_pixel[8] |-> loop_residue > -$signed(
      ResidueW'(loop_range)
  ))
  else $error("receive distance above the rounded root");

endmodule
