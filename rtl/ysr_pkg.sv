package ysr_pkg;

  // build configuration
  typedef struct packed {
    int unsigned num_contexts;
    int unsigned num_channels;
    int unsigned num_samples;
    int unsigned max_pixels;
    int unsigned max_angles;
    int unsigned max_frames;
    int unsigned ring_frames;
    int unsigned rot_lanes;
    int unsigned tile_pixels;
    int unsigned rf_slots;
    int unsigned column_interleave;
    int unsigned out_fifo_depth;
  } ysr_cfg_t;

  localparam ysr_cfg_t YsrDefaultCfg = '{
    num_contexts: 8,
    num_channels: 128,
    num_samples: 384,
    max_pixels: 32768,
    max_angles: 16,
    max_frames: 256,
    ring_frames: 512,
    rot_lanes: 16,
    tile_pixels: 64,
    rf_slots: 3,
    column_interleave: 8,
    out_fifo_depth: 64
  };

  // reduced build for top-level simulation; the run-time test sizes fit inside it
  localparam ysr_cfg_t YsrSimCfg = '{
    num_contexts: 8,
    num_channels: 32,
    num_samples: 384,
    max_pixels: 4096,
    max_angles: 16,
    max_frames: 32,
    ring_frames: 64,
    rot_lanes: 16,
    tile_pixels: 64,
    rf_slots: 3,
    column_interleave: 8,
    out_fifo_depth: 64
  };

  // smallest build for the formal proofs
  localparam ysr_cfg_t YsrFormalCfg = '{
    num_contexts: 2,
    num_channels: 32,
    num_samples: 8,
    max_pixels: 64,
    max_angles: 3,
    max_frames: 4,
    ring_frames: 6,
    rot_lanes: 16,
    tile_pixels: 64,
    rf_slots: 3,
    column_interleave: 8,
    out_fifo_depth: 4
  };

  // reduced build for place and route; the tile stays at 64 pixels because a tile is one 256-byte burst, and
  // the sample count stays at full size so that the RF banks map to SRAM macros as in the full build
  localparam ysr_cfg_t YsrLayoutCfg = '{
    num_contexts: 2,
    num_channels: 16,
    num_samples: 384,
    max_pixels: 1024,
    max_angles: 4,
    max_frames: 16,
    ring_frames: 32,
    rot_lanes: 4,
    tile_pixels: 64,
    rf_slots: 3,
    column_interleave: 8,
    out_fifo_depth: 64
  };

  // The layout build of the Gram accumulator takes a tile of 16 pixels, because its multiply array at 64 pixels
  // does not fit the memory of the layout flow. A tile is then a quarter of a DMA burst, so this build serves
  // the layout alone.
  localparam ysr_cfg_t YsrLayoutGramCfg = '{
    num_contexts: 2,
    num_channels: 16,
    num_samples: 384,
    max_pixels: 1024,
    max_angles: 4,
    max_frames: 16,
    ring_frames: 32,
    rot_lanes: 16,
    tile_pixels: 16,
    rf_slots: 3,
    column_interleave: 8,
    out_fifo_depth: 64
  };

  // field widths, fixed at full size so that reduced builds share every type
  localparam int unsigned CtxW = 3;
  localparam int unsigned AngleW = 4;
  localparam int unsigned AngleCountW = 5;
  localparam int unsigned ChanW = 7;
  localparam int unsigned ChanCountW = 8;
  localparam int unsigned SampleW = 9;
  localparam int unsigned SampleCountW = 10;
  localparam int unsigned PixelW = 15;
  localparam int unsigned PixelCountW = 16;
  localparam int unsigned GridDimW = 9;
  localparam int unsigned FrameW = 8;
  localparam int unsigned FrameCountW = 9;
  localparam int unsigned RingW = 9;
  localparam int unsigned RingCountW = 10;
  localparam int unsigned SlotW = 2;
  localparam int unsigned TileW = 9;
  localparam int unsigned JobTagW = 4;
  localparam int unsigned WeightW = 8;
  localparam int unsigned WindowW = 6;
  localparam int unsigned WindowEntries = 64;
  localparam int unsigned FilterShiftW = 5;

  // numeric formats at unit boundaries
  localparam int unsigned SampleDataW = 16;
  localparam int unsigned DelayW = 14;
  localparam int unsigned DelayFracW = 4;
  localparam int unsigned TxDelayW = 24;
  localparam int unsigned PhaseW = 10;
  localparam int unsigned ApodW = 16;
  localparam int unsigned InterpW = 20;
  localparam int unsigned LaneSumW = 21;
  localparam int unsigned TreeSumW = 28;
  localparam int unsigned AccumW = 24;
  localparam int unsigned OutW = 16;
  localparam int unsigned GramW = 48;
  localparam int unsigned CoefW = 24;
  localparam int unsigned Fp32W = 32;

  // bus widths
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned RfUserW = CtxW + AngleW;
  localparam int unsigned BeatChannels = AxiDataW / (2 * SampleDataW);
  localparam int unsigned BeatPixels = AxiDataW / 32;
  localparam int unsigned TileBytes = 256;
  localparam int unsigned TileBeats = TileBytes / AxiStrbW;

  // fixed latencies that units agree on
  localparam int unsigned RfReadLatency = 2;
  localparam int unsigned FpAddLatency = 3;
  localparam int unsigned FpMulLatency = 3;
  localparam int unsigned BfPipeMax = 48;
  localparam int unsigned HoldSpareBeats = 8;
  localparam int unsigned MinGridPixels = 64;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [AngleW-1:0] angle_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    logic signed [SampleDataW-1:0] q;
    logic signed [SampleDataW-1:0] i;
  } iq16_t;

  typedef struct packed {
    logic signed [AccumW-1:0] q;
    logic signed [AccumW-1:0] i;
  } iq24_t;

  typedef struct packed {
    logic signed [TreeSumW-1:0] q;
    logic signed [TreeSumW-1:0] i;
  } iq_tree_t;

  typedef struct packed {
    logic signed [GramW-1:0] im;
    logic signed [GramW-1:0] re;
  } gram_entry_t;

  typedef struct packed {
    logic [Fp32W-1:0] im;
    logic [Fp32W-1:0] re;
  } cfp32_t;

  // AXI4 traffic classes carried in the low ID bits
  typedef enum logic [2:0] {
    TcDescriptor = 3'd0,
    TcStatus = 3'd1,
    TcFrame = 3'd2,
    TcTile = 3'd3,
    TcImage = 3'd4,
    TcFiltered = 3'd5,
    TcSave = 3'd6,
    TcRestore = 3'd7
  } traffic_class_e;

  // ContextControl event codes
  typedef enum logic [4:0] {
    EvtNone = 5'h00,
    EvtDescriptorRead = 5'h01,
    EvtDataRead = 5'h02,
    EvtDataWrite = 5'h03,
    EvtStatusWrite = 5'h04,
    EvtWindow = 5'h05,
    EvtProgram = 5'h06,
    EvtSaveWrite = 5'h07,
    EvtRestoreRead = 5'h08,
    EvtSaveWindow = 5'h09,
    EvtRestoreWindow = 5'h0A,
    EvtSaveHeader = 5'h0B
  } event_e;

  // AXI4 master, as request and response structs
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    axi_b_t b;
    logic b_valid;
    logic ar_ready;
    axi_r_t r;
    logic r_valid;
  } axi_rsp_t;

  // AXI4-Lite slave, as request and response structs
  typedef struct packed {
    logic [AxilAddrW-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic aw_valid;
    logic [AxilDataW-1:0] w_data;
    logic [AxilDataW/8-1:0] w_strb;
    logic w_valid;
    logic b_ready;
    logic [AxilAddrW-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic ar_valid;
    logic r_ready;
  } axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [AxilDataW-1:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } axil_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // AXI4-Stream channel data beat
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [RfUserW-1:0] user;
    logic last;
  } rf_beat_t;

  // firing grant on the fire port
  typedef struct packed {
    ctx_t ctx;
    angle_t angle;
  } fire_grant_t;

  // scheduler to ingress: one record per firing of an admitted group, in grant order
  typedef struct packed {
    ctx_t ctx;
    angle_t angle;
    logic first;
    logic last;
    logic empty;
    slot_t slot;
  } issue_t;

  // ingress to delay generator: one token per issue record, in the same order
  typedef struct packed {
    ctx_t ctx;
    angle_t angle;
    logic first;
    logic last;
    logic full;
    logic broken;
    slot_t slot;
  } token_t;

  // acquisition parameters of one context, as the regs present them
  typedef struct packed {
    logic [ChanCountW-1:0] channels;
    logic [SampleCountW-1:0] samples;
    logic [GridDimW-1:0] cols;
    logic [GridDimW-1:0] rows;
    logic [AngleCountW-1:0] angles;
    logic signed [15:0] grid_x0;
    logic [15:0] grid_z0;
    logic [4:0] grid_dx;
    logic [4:0] grid_dz;
    logic signed [15:0] elem_x0;
    logic [7:0] elem_pitch;
    logic [7:0] fnum;
    logic [15:0] demod_step;
    logic [2:0] sum_shift;
    logic [3:0] out_shift;
  } acq_cfg_t;

  typedef struct packed {
    logic signed [TxDelayW-1:0] origin;
    logic signed [TxDelayW-1:0] dcol;
    logic signed [TxDelayW-1:0] drow;
  } angle_entry_t;

  // delay generator to datapath, per lane
  typedef struct packed {
    logic valid;
    logic [SampleW-1:0] sample;
    logic [DelayFracW-1:0] frac;
    logic [PhaseW-1:0] phase;
    logic [ApodW-1:0] weight;
  } lane_ctl_t;

  // pixel tag that travels down the acquisition pipeline
  typedef struct packed {
    ctx_t ctx;
    angle_t angle;
    slot_t slot;
    logic first_angle;
    logic last_angle;
    logic first_pixel;
    logic last_pixel;
    logic broken;
    logic idle;
    logic [PixelW-1:0] pixel;
  } pixel_tag_t;

  // compound accumulator to DMA: one 512-bit beat of 16 output pixels
  typedef struct packed {
    ctx_t ctx;
    logic [AxiDataW-1:0] data;
    logic last;
    logic drop;
  } frame_beat_t;

  // DMA to SVD engine
  typedef struct packed {
    ctx_t ctx;
    logic [RingW-1:0] ring_index;
  } frame_event_t;

  // with restore set, row and tile address the save area: request tile * max_frames + row of it
  typedef struct packed {
    logic restore;
    ctx_t ctx;
    logic [JobTagW-1:0] tag;
    logic [RingW-1:0] ring_index;
    logic [FrameW-1:0] row;
    logic [TileW-1:0] tile;
  } tile_req_t;

  typedef struct packed {
    logic [JobTagW-1:0] tag;
    logic [FrameW-1:0] row;
    logic [1:0] beat;
    logic flushed;
    logic [AxiDataW-1:0] data;
  } tile_rsp_t;

  // beats of a cutoff record on the image stream
  localparam int unsigned RecordBeatsW = 6;

  // a velocity beat goes behind the power image; power and velocity beats keep their own order, and the beats of a cutoff record follow both
  typedef struct packed {
    ctx_t ctx;
    logic [AxiDataW-1:0] data;
    logic record;
    logic velocity;
    logic last;
  } image_beat_t;

  // SVD engine to DMA: filtered ensemble, one block of N x 4 beats per tile
  typedef struct packed {
    ctx_t ctx;
    logic [AxiDataW-1:0] data;
    logic block_last;
    logic last;
  } filt_beat_t;

  // SVD engine to DMA: save image of a preempted job, header then store blocks, padded to whole bursts
  typedef struct packed {
    ctx_t ctx;
    logic [AxiDataW-1:0] data;
    logic last;
  } save_beat_t;

  // filtered ensemble and velocity settings of one context
  typedef struct packed {
    logic ensemble;
    logic velocity;
    logic signed [FilterShiftW-1:0] shift;
  } filter_cfg_t;

  // ring frame release to the firing-credit scheduler
  typedef struct packed {
    ctx_t ctx;
    logic [RingCountW-1:0] count;
  } ring_release_t;

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
