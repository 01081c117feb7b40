package ysr_jacobi_pkg;

  import ysr_pkg::*;

  // cell latencies beyond the add and multiply
  localparam int unsigned FpRecipLatency = 20;
  localparam int unsigned FpRsqrtLatency = 26;
  localparam int unsigned FpFromFixedLatency = 3;
  localparam int unsigned ParamLatency = 73;

  // solver pipeline: bank read, select of A or V, crossbar, two lane ranks, write-back in place
  localparam int unsigned SolverReadLatency = 4;
  localparam int unsigned LaneLatency = FpMulLatency + 2 * FpAddLatency;
  // the second rank takes its operands from registers, one cycle after the first rank's results
  localparam int unsigned RankHandoff = 1;
  localparam int unsigned ApplyLatency = 2 * LaneLatency + RankHandoff;
  // lane results are registered once more before the crossbar to the banks
  localparam int unsigned WriteStage = 1;
  localparam int unsigned WriteLatency = SolverReadLatency + ApplyLatency + WriteStage;
  localparam int unsigned LandGuard = WriteLatency + 1;
  // the diagonal write-back is registered twice on its way to the banks
  localparam int unsigned DiagWriteDelay = 2;
  localparam int unsigned ReserveAhead = ParamLatency + DiagWriteDelay - WriteLatency;

  // a restored block reaches its banks two cycles after it is taken, well inside this drain
  localparam int unsigned RestoreDrain = 4;

  // store layout: 2x2 blocks, four quarter banks times sixteen groups
  localparam int unsigned BankGroups = 16;
  localparam int unsigned Quarters = 4;
  localparam int unsigned Banks = Quarters * BankGroups;
  localparam int unsigned BlockW = 7;
  localparam int unsigned BankAddrW = 10;
  localparam int unsigned StoreEntryW = 2 * GramW;
  localparam int unsigned SizeW = 9;

  // block units of four lanes, each with one column pair of an item
  localparam int unsigned LanesPerUnit = 4;
  localparam int unsigned EntriesPerUnit = 8;

  localparam logic [31:0] FpOne = 32'h3F800000;
  localparam logic [31:0] FpHalfSqrt2 = 32'h3F3504F3;

  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [StoreEntryW-1:0] store_word_t;

  // solver side of the store, one request per bank
  typedef struct packed {
    logic [Banks-1:0] rd_en;
    bank_addr_t [Banks-1:0] rd_addr;
    logic [Banks-1:0] wr_en;
    bank_addr_t [Banks-1:0] wr_addr;
    store_word_t [Banks-1:0] wr_data;
  } bank_req_t;

  typedef struct packed {store_word_t [Banks-1:0] rd_data;} bank_rsp_t;

  typedef enum logic [3:0] {
    StIdle,
    StConvert,
    StTrace,
    StParam,
    StParamWait,
    StStep,
    StDrain,
    StDiagOut,
    StCopy,
    StFinish,
    StHold,
    StRestore
  } state_e;

  // solver items
  typedef enum logic [3:0] {
    KindConvert,
    KindDiag,
    KindA1,
    KindA,
    KindV,
    KindDiagOut,
    KindCopy,
    KindEdgeRow,
    KindEdgeCol,
    KindSaveA,
    KindSaveV
  } kind_e;

  // an item carries the pair count of its step, because its writes may land after the next step began
  typedef struct packed {
    logic valid;
    kind_e kind;
    logic odd;
    logic forward;
    logic [BlockW-1:0] pairs;
    logic [BlockW-1:0] row;
    logic [BlockW-1:0] col;
  } item_t;

  typedef struct packed {
    logic valid;
    logic [$clog2(Banks)-1:0] bank;
    bank_addr_t addr;
  } entry_t;

  // block of the save image: the upper triangle of A row by row, then V row by row
  typedef struct packed {
    logic in_v;
    logic [BlockW-1:0] row;
    logic [BlockW-1:0] col;
  } image_block_t;

  // one 512-bit beat holds two blocks of four FP32 complex entries
  localparam int unsigned ImageWordW = 64;
  localparam int unsigned ImageHalfW = Quarters * ImageWordW;

  // group of block (row, col)
  function automatic logic [3:0] group_of(logic [3:0] row, logic [3:0] col);
    return row + 4'(3 * col);
  endfunction

  // block after the given one in the save image of a store of count x count blocks
  function automatic image_block_t next_block(image_block_t at, logic [BlockW-1:0] count);
    image_block_t after;
    after = at;
    if (at.col == count - 1'b1) begin
      if (!at.in_v && at.row == count - 1'b1) begin
        after = '{in_v: 1'b1, row: '0, col: '0};
      end else begin
        after.row = at.row + 1'b1;
        after.col = at.in_v ? '0 : at.row + 1'b1;
      end
    end else begin
      after.col = at.col + 1'b1;
    end
    return after;
  endfunction

  function automatic logic last_block(image_block_t at, logic [BlockW-1:0] count);
    return at.in_v && (at.row == count - 1'b1) && (at.col == count - 1'b1);
  endfunction

  function automatic bank_addr_t addr_of(logic [BlockW-1:0] row, logic [BlockW-1:0] col,
                                         int unsigned col_groups);
    return bank_addr_t'(32'(row) * col_groups + 32'(col >> 4));
  endfunction

  function automatic entry_t index_entry(logic [SizeW-1:0] row, logic [SizeW-1:0] col, logic enable,
                                         int unsigned col_groups);
    entry_t entry;
    logic [BlockW-1:0] row_block;
    logic [BlockW-1:0] col_block;
    row_block   = BlockW'(row >> 1);
    col_block   = BlockW'(col >> 1);
    entry.valid = enable;
    entry.bank  = {row[0], col[0], group_of(row_block[3:0], col_block[3:0])};
    entry.addr  = addr_of(row_block, col_block, col_groups);
    return entry;
  endfunction

  // entry of one slot of one block unit for an item, which does not depend on its forward flag
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t item_entry(item_t item, int unsigned unit_count, int unsigned unit,
                                        int unsigned slot, logic [SizeW-1:0] padded,
                                        int unsigned col_groups);
    entry_t entry;
    logic [SizeW-1:0] first;
    logic [SizeW-1:0] row;
    logic [SizeW-1:0] col;
    logic [BlockW-1:0] partner;
    entry   = '0;
    first   = SizeW'(item.odd);
    partner = BlockW'(unit_count * 32'(item.col) + unit);
    unique case (item.kind)
      KindConvert: begin
        if (unit == 0 && slot < 4) begin
          row   = SizeW'({item.row, 1'b0}) + SizeW'(slot >> 1);
          col   = SizeW'({item.col, 1'b0}) + SizeW'(slot & 1);
          entry = index_entry(row, col, item.valid, col_groups);
        end
      end
      KindDiag: begin
        if (unit == 0 && slot < 3) begin
          row   = SizeW'({item.row, 1'b0}) + first + SizeW'(slot == 2);
          col   = SizeW'({item.row, 1'b0}) + first + SizeW'(slot != 0);
          entry = index_entry(row, col, item.valid, col_groups);
        end
      end
      KindA1: begin
        if (slot < 4) begin
          row = SizeW'({partner, 1'b0}) + first + SizeW'(slot >> 1);
          col = SizeW'({partner, 1'b0}) + SizeW'(2) + first + SizeW'(slot & 1);
          entry =
              index_entry(row, col, item.valid && (32'(partner) + 1 < 32'(item.pairs)), col_groups);
        end
      end
      KindA: begin
        if (slot < 4) begin
          row = SizeW'({item.row, 1'b0}) + first + SizeW'(slot >> 1);
          col = SizeW'({partner, 1'b0}) + first + SizeW'(slot & 1);
          entry = index_entry(
              row,
              col,
              item.valid && (32'(partner) > 32'(item.row) + 1) && (partner < item.pairs),
              col_groups
          );
        end
      end
      KindV: begin
        row = SizeW'({item.row, 2'b00}) + SizeW'(slot >> 1);
        col = SizeW'({partner, 1'b0}) + first + SizeW'(slot & 1);
        entry = index_entry(row, col, item.valid && (partner < item.pairs) && (row < padded),
                            col_groups);
      end
      KindEdgeRow: begin
        if (slot < 2) begin
          col   = SizeW'({partner, 1'b0}) + first + SizeW'(slot);
          entry = index_entry('0, col, item.valid && (partner < item.pairs), col_groups);
        end
      end
      KindEdgeCol: begin
        if (slot < 2) begin
          row   = SizeW'({partner, 1'b0}) + first + SizeW'(slot);
          entry = index_entry(row, padded - 1, item.valid && (partner < item.pairs), col_groups);
        end
      end
      KindDiagOut: begin
        if (unit == 0 && slot < 2) begin
          row   = SizeW'({item.row, 1'b0}) + SizeW'(slot);
          entry = index_entry(row, row, item.valid, col_groups);
        end
      end
      default: entry = '0;
    endcase
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [31:0] fp_negate(logic [31:0] value);
    return {~value[31], value[30:0]};
  endfunction

  function automatic logic [31:0] fp_abs(logic [31:0] value);
    return value & 32'h7FFFFFFF;
  endfunction

  // exact scaling by a power of two, zero and overflow handled
  function automatic logic [31:0] fp_scale(logic [31:0] value, int signed steps);
    int signed exponent;
    exponent = int'(value[30:23]) + steps;
    if (value[30:23] == 8'd0) return {value[31], 31'd0};
    if (value[30:23] == 8'hFF) return value;
    if (exponent >= 255) return {value[31], 8'hFF, 23'd0};
    if (exponent <= 0) return {value[31], 31'd0};
    return {value[31], 8'(exponent), value[22:0]};
  endfunction

  // ordering of non-negative values
  function automatic logic fp_less(logic [31:0] left, logic [31:0] right);
    return (left & 32'h7FFFFFFF) < (right & 32'h7FFFFFFF);
  endfunction

endpackage
