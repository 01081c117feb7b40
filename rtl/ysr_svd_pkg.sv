package ysr_svd_pkg;

  import ysr_pkg::*;

  // per-context SVD settings as the registers present them
  typedef struct packed {
    logic [FrameCountW-1:0] frames;
    logic [FrameCountW-1:0] hop;
    logic [FrameCountW-1:0] lo;
    logic [FrameCountW-1:0] hi;
    logic [Fp32W-1:0] threshold;
    logic [Fp32W-1:0] tolerance;
    logic [4:0] sweeps;
  } svd_cfg_t;

  // adaptive cutoffs: log2 codes in 1/16 octave, phases with pi at 2^15
  localparam int unsigned LogCodeW = 12;
  localparam int unsigned PhaseMagW = 17;
  localparam int unsigned FloorDepthMax = 320;
  localparam int unsigned RecordHeaderBytes = 64;
  localparam int unsigned RecordEntryBytes = 8;

  // per-context adaptive cutoff settings as the registers present them
  typedef struct packed {
    logic depth_en;
    logic doppler_en;
    logic floor_en;
    logic [FrameCountW-1:0] lo_max;
    logic [LogCodeW-1:0] clutter_depth;
    logic [LogCodeW-1:0] floor_depth;
    logic [LogCodeW-1:0] noise_margin;
    logic [15:0] doppler_threshold;
  } adapt_cfg_t;

  localparam int unsigned TileCountW = TileW + 1;
  localparam int unsigned TagCount = 2 ** JobTagW;
  localparam int unsigned FrameNumberW = 32;
  localparam int unsigned VirtualTimeW = 48;
  localparam int unsigned StrideW = 17;

  // store ports: two request stages, the bank read and the output register
  localparam int unsigned StorePortStages = 2;
  localparam int unsigned GramReadLatency = StorePortStages + 2;
  localparam int unsigned GramWriteLatency = StorePortStages;

  // multiplier operand and product widths of the MAC array
  localparam int unsigned PixelCompW = SampleDataW;
  localparam int unsigned ProductW = PixelCompW + CoefW;
  localparam int unsigned GramTermW = 2 * PixelCompW + 1;
  localparam int unsigned GramTreeW = GramTermW + 6;
  localparam int unsigned ProjTermW = ProductW + 1;
  localparam int unsigned ProjAccW = GramW;

  // cycles from a coefficient request to its converted coefficients: the request register, the store read
  // and the conversion
  localparam int unsigned CoefConvertLatency = 2;
  localparam int unsigned CoefLatency = 1 + GramReadLatency + CoefConvertLatency;

  // power lanes that drain one projection bank
  localparam int unsigned PowerLanes = 4;

  typedef struct packed {
    logic signed [CoefW-1:0] im;
    logic signed [CoefW-1:0] re;
  } coef_t;

  typedef struct packed {
    logic signed [ProjAccW-1:0] im;
    logic signed [ProjAccW-1:0] re;
  } proj_acc_t;

  typedef enum logic [1:0] {
    ModeGram = 2'd0,
    ModeProject = 2'd1,
    ModeReconstruct = 2'd2,
    ModeRestore = 2'd3
  } gram_mode_e;

  // reconstruction: 16-bit eigenvector entries, one pass per frame pair
  localparam int unsigned VectorFractionBits = 15;
  localparam int unsigned ReconPassMin = 128;
  localparam int unsigned ReconSlots = 8;
  localparam int unsigned ReconBeatPixels = AxiDataW / 32;

  // save and restore of a preempted job
  localparam int unsigned SaveWritesMin = 2;
  localparam int unsigned SaveHeaderBeats = 4;
  localparam int unsigned SaveBlockBytes = 32;
  localparam int unsigned SaveChunkW = 14;

  // solver registers that the next sweep reads, as the save header carries them
  typedef struct packed {
    logic [4:0] sweeps;
    logic [Fp32W-1:0] trace;
    logic [Fp32W-1:0] skip_level;
    logic [Fp32W-1:0] stop_level;
    logic [31:0] steps;
    logic [31:0] skips;
    logic [31:0] equal;
  } solver_state_t;

  // 256-byte chunks of the save area of an ensemble of the given size, header included
  function automatic logic [SaveChunkW-1:0] save_chunks(logic [FrameCountW-1:0] frames);
    logic [2*FrameCountW:0] half;
    logic [2*FrameCountW:0] blocks;
    half = ((2 * FrameCountW + 1)'(frames) + (2 * FrameCountW + 1)'(1)) >> 1;
    blocks = ((half * (half + 1'b1)) >> 1) + half * half;
    return SaveChunkW'(((blocks + (2 * FrameCountW + 1)'(7)) >> 3) + (2 * FrameCountW + 1)'(1));
  endfunction

  // virtual time added per served cycle: round(2^16 / weight), weight 0 counts as 1
  function automatic logic [StrideW-1:0] stride_of(int unsigned weight);
    int unsigned divisor;
    divisor = (weight == 0) ? 1 : weight;
    return StrideW'((65536 + divisor / 2) / divisor);
  endfunction

endpackage
