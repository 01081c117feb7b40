package ysr_dma_pkg;
  import ysr_pkg::*;

  localparam int unsigned ProgramKinds = 3;
  localparam int unsigned ProgramRing = 0;
  localparam int unsigned ProgramImage = 1;
  localparam int unsigned ProgramFiltered = 2;
  localparam int unsigned BlockMax = 8;
  localparam int unsigned DescZW = 4;
  localparam int unsigned DescAddrW = AxiAddrW - 4;
  localparam int unsigned PageW = AxiAddrW - 8;
  localparam int unsigned CountW = 16;
  localparam int unsigned TilesW = 12;
  localparam int unsigned BurstCountW = TilesW + 1;
  localparam int unsigned LimitW = 5;
  localparam int unsigned ReadMax = 16;
  localparam int unsigned TileTagDepth = ReadMax;
  localparam int unsigned BytesW = 16;
  localparam int unsigned StatusWordW = 32;
  localparam int unsigned KillPorts = 4;
  localparam int unsigned HoldW = 9;
  localparam int unsigned SourceFieldW = 4;
  localparam int unsigned StreamHoldMax = 256;
  localparam int unsigned StatusVelocitySkipped = 27;
  localparam int unsigned StatusRecordSkipped = 28;
  localparam logic [2:0] BeatSize = 3'd6;
  localparam logic [2:0] WordSize = 3'd2;

  // states of the frame, image and filtered intakes
  typedef enum logic [2:0] {
    IntakeIdle,
    IntakeDecide,
    IntakeWrite,
    IntakeDrain,
    IntakeDiscard
  } intake_e;

  // one bus request before arbitration
  typedef struct packed {
    ctx_t ctx;
    traffic_class_e cls;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [SourceFieldW-1:0] source;
    logic discard;
  } dma_req_t;

  // response beat or write response after ID routing
  typedef struct packed {
    ctx_t ctx;
    traffic_class_e cls;
    logic last;
    logic error;
  } dma_rsp_t;

  typedef struct packed {
    ctx_t   ctx;
    event_e code;
  } kill_t;

  // buffer taken from a program, addresses in 16-byte and 256-byte units
  typedef struct packed {
    logic [DescAddrW-1:0] desc;
    logic [PageW-1:0] page;
    logic [CountW-1:0] count;
    logic irq;
  } buffer_t;

  // descriptor fields kept in the prefetch banks
  typedef struct packed {
    logic bad;
    logic irq;
    logic [PageW-1:0] page;
    logic [CountW-1:0] count;
  } desc_entry_t;

  typedef struct packed {
    ctx_t ctx;
    logic [DescAddrW-1:0] desc;
    logic [StatusWordW-1:0] word;
    logic irq;
    logic image;
    logic filtered;
    logic skipped;
    logic record_skipped;
  } status_req_t;

  typedef struct packed {
    logic gap;
    logic [PageW-1:0] page;
  } frame_entry_t;

  function automatic logic [StatusWordW-1:0] status_word(logic [CountW-1:0] residue, logic complete,
                                                         logic drop_before, logic gap);
    return {5'd0, gap, drop_before, complete, residue, 8'd0};
  endfunction

endpackage
