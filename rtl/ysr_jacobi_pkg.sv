package ysr_jacobi_pkg;

  import ysr_pkg::*;

  // cell latencies beyond the add and multiply
  localparam int unsigned FpRecipLatency = 20;
  localparam int unsigned FpRsqrtLatency = 26;
  localparam int unsigned FpFromFixedLatency = 3;
  localparam int unsigned ParamLatency = 73;

  // store layout: 2x2 blocks, four quarter banks times sixteen groups
  localparam int unsigned BankGroups = 16;
  localparam int unsigned Quarters = 4;
  localparam int unsigned Banks = Quarters * BankGroups;
  localparam int unsigned BlockW = 7;
  localparam int unsigned BankAddrW = 10;
  localparam int unsigned StoreEntryW = 2 * GramW;
  localparam int unsigned SizeW = 9;

  localparam int unsigned BlockUnits = 4;
  localparam int unsigned EntriesPerUnit = 8;
  localparam int unsigned Entries = BlockUnits * EntriesPerUnit;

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

  // group of block (row, col)
  function automatic logic [3:0] group_of(logic [3:0] row, logic [3:0] col);
    return row + 4'(3 * col);
  endfunction

  function automatic bank_addr_t addr_of(logic [BlockW-1:0] row, logic [BlockW-1:0] col,
                                         int unsigned col_groups);
    return bank_addr_t'(32'(row) * col_groups + 32'(col >> 4));
  endfunction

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
