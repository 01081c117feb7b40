package ysr_delay_pkg;

  import ysr_pkg::*;

  // internal number formats
  localparam int unsigned RangeW = 18;
  localparam int unsigned ResidueW = 20;
  localparam int unsigned RemainderW = 32;
  localparam int unsigned StepW = 30;
  localparam int unsigned OffsetW = 19;
  localparam int unsigned DepthW = 17;
  localparam int unsigned DepthStepW = 24;
  localparam int unsigned TxFullW = 36;
  localparam int unsigned DelayFullW = 34;
  localparam int unsigned GainW = 25;
  localparam int unsigned LaneConstW = 25;
  localparam int unsigned SquareW = 36;
  localparam int unsigned ColumnGroupW = 6;
  localparam int unsigned SlotCount = 8;
  localparam int unsigned SlotIndexW = 3;
  localparam int unsigned StartLanesPerUnit = 8;
  localparam int unsigned StartLaneW = $clog2(StartLanesPerUnit);
  localparam int unsigned ReadAddrW = SampleW - 1;
  localparam int unsigned RecipLatency = 17;

  typedef logic [RangeW-1:0] range_t;
  typedef logic signed [ResidueW-1:0] residue_t;

  // kind of recurrence step a pass takes
  typedef enum logic [1:0] {
    StepStart   = 2'd0,
    StepLateral = 2'd1,
    StepDepth   = 2'd2
  } step_kind_e;

  // per-context parameters held in one bank
  typedef struct packed {
    logic [ChanCountW-1:0] channels;
    logic [SampleCountW-1:0] samples;
    logic [GridDimW-1:0] rows;
    logic [ColumnGroupW-1:0] column_groups;
    logic [7:0] fnum;
    logic [15:0] demod_step;
    logic [DepthW-1:0] z0;
    logic [4:0] dz;
    logic [4:0] dx;
    logic signed [OffsetW-1:0] b0;
    logic [DepthStepW-1:0] dz_first;
    logic [DepthStepW-1:0] dz_inc;
    logic signed [StepW-1:0] lateral_first;
    logic [StepW-1:0] lateral_inc;
    logic [StepW-1:0] lateral_group_inc;
  } bank_cfg_t;

  // one walk position as the sequencer issues it
  typedef struct packed {
    logic pixel;
    logic tag;
    logic bank;
    step_kind_e kind;
    logic from_loop;
    logic side_write;
    logic [SlotIndexW-1:0] slot;
    logic signed [TxFullW-1:0] tx;
    logic signed [OffsetW-1:0] column_offset;
    logic [DepthW-1:0] depth;
    logic [DepthStepW-1:0] depth_step;
    logic signed [StepW-1:0] lateral_step;
    pixel_tag_t info;
  } walk_step_t;

  // start value of one lane and slot from the loader
  typedef struct packed {
    logic valid;
    logic [StartLaneW-1:0] lane;
    logic [SlotIndexW-1:0] slot;
    range_t range;
    residue_t residue;
  } start_value_t;

endpackage
