module ysr_jacobi #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type bank_req_t = ysr_jacobi_pkg::bank_req_t,
    parameter type bank_rsp_t = ysr_jacobi_pkg::bank_rsp_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // job
    input  logic                                   start_valid,
    output logic                                   start_ready,
    input  logic [     ysr_jacobi_pkg::SizeW-1:0]  start_size,
    input  logic [                         31:0]   start_threshold,
    input  logic [                         31:0]   start_tolerance,
    input  logic [                          4:0]   start_sweep_limit,
    input  logic                                   kill,
    input  logic                                   abandon,
    output logic                                   done,
    output logic [                          4:0]   done_sweeps,
    output logic [                         31:0]   done_offdiag,
    output logic                                   stopped,
    output logic                                   busy,
    // store
    output logic                                   solver_active,
    output bank_req_t                              a_req,
    input  bank_rsp_t                              a_rsp,
    output bank_req_t                              v_req,
    input  bank_rsp_t                              v_rsp,
    output logic                                   d_wr_valid,
    output logic [    ysr_jacobi_pkg::BlockW-1:0]  d_wr_block,
    output logic [                         31:0]   d_wr_data  [2],
    output logic                                   map_reverse,
    output logic [     ysr_jacobi_pkg::SizeW-1:0]  map_size,
    // statistics
    output logic [                         31:0]   stat_steps,
    output logic [                         31:0]   stat_skips,
    output logic [                         31:0]   stat_cycles,
    output logic [                         31:0]   stat_equal
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned BlocksMax = Cfg.max_frames / 2;
  localparam int unsigned ColGroups = (BlocksMax + BankGroups - 1) / BankGroups;
  localparam int unsigned LaneLatency = FpMulLatency + 2 * FpAddLatency;
  localparam int unsigned ApplyLatency = 2 * LaneLatency;
  localparam int unsigned ReadLatency = 3;
  localparam int unsigned BankW = $clog2(Banks);

  typedef logic [BlockW-1:0] block_t;
  typedef logic [BankW-1:0] bank_index_t;

  typedef enum logic [3:0] {
    KindConvert,
    KindDiag,
    KindA1,
    KindA,
    KindV,
    KindDiagOut,
    KindCopy,
    KindEdgeRow,
    KindEdgeCol
  } kind_e;

  // an item carries the pair count of its step, because its writes may land after the next step began
  typedef struct packed {
    logic valid;
    kind_e kind;
    logic odd;
    block_t pairs;
    block_t row;
    block_t col;
  } item_t;

  typedef struct packed {
    logic valid;
    bank_index_t bank;
    bank_addr_t addr;
  } entry_t;

  typedef enum logic [3:0] {
    StIdle,
    StConvert,
    StTrace,
    StParam,
    StParamWait,
    StNear,
    StEdgeRow,
    StEdgeCol,
    StRest,
    StStepEnd,
    StDrain,
    StDiagOut,
    StCopy,
    StFinish
  } state_e;

  // job registers
  state_e state;
  state_e after_drain;
  logic [SizeW-1:0] size;
  logic [SizeW-1:0] size_padded;
  block_t blocks;
  logic [31:0] threshold;
  logic [31:0] tolerance;
  logic [4:0] sweep_limit;
  logic [4:0] sweeps;
  logic [SizeW-1:0] step;
  logic odd;
  block_t pairs;
  block_t row_count;
  block_t col_count;
  logic [31:0] skip_level;
  logic [31:0] stop_level;
  logic [31:0] sweep_max;
  logic abandon_pending;
  logic [7:0] drain_count;

  function automatic entry_t index_entry(logic [SizeW-1:0] row, logic [SizeW-1:0] col, logic enable);
    entry_t entry;
    block_t row_block;
    block_t col_block;
    row_block = block_t'(row >> 1);
    col_block = block_t'(col >> 1);
    entry.valid = enable;
    entry.bank = bank_index_t'({row[0], col[0], group_of(row_block[3:0], col_block[3:0])});
    entry.addr = addr_of(row_block, col_block, ColGroups);
    return entry;
  endfunction

  // entry e of block unit u for an item
  function automatic entry_t item_entry(item_t item, int unsigned unit, int unsigned slot,
                                        logic [SizeW-1:0] padded);
    entry_t entry;
    logic [SizeW-1:0] first;
    logic [SizeW-1:0] row;
    logic [SizeW-1:0] col;
    block_t partner;
    block_t pair_count;
    entry = '0;
    pair_count = item.pairs;
    first = SizeW'(item.odd);
    partner = block_t'(4 * 32'(item.col) + unit);
    unique case (item.kind)
      KindConvert: begin
        if (unit == 0 && slot < 4) begin
          row = SizeW'({item.row, 1'b0}) + SizeW'(slot >> 1);
          col = SizeW'({item.col, 1'b0}) + SizeW'(slot & 1);
          entry = index_entry(row, col, item.valid);
        end
      end
      KindDiag: begin
        if (unit == 0 && slot < 3) begin
          row = SizeW'({item.row, 1'b0}) + first + SizeW'(slot == 2);
          col = SizeW'({item.row, 1'b0}) + first + SizeW'(slot != 0);
          entry = index_entry(row, col, item.valid);
        end
      end
      KindA1: begin
        if (slot < 4) begin
          row = SizeW'({partner, 1'b0}) + first + SizeW'(slot >> 1);
          col = SizeW'({partner, 1'b0}) + SizeW'(2) + first + SizeW'(slot & 1);
          entry = index_entry(row, col, item.valid && (32'(partner) + 1 < 32'(pair_count)));
        end
      end
      KindA: begin
        if (slot < 4) begin
          row = SizeW'({item.row, 1'b0}) + first + SizeW'(slot >> 1);
          col = SizeW'({partner, 1'b0}) + first + SizeW'(slot & 1);
          entry = index_entry(row, col, item.valid && (32'(partner) > 32'(item.row) + 1)
                              && (partner < pair_count));
        end
      end
      KindV: begin
        row = SizeW'({item.row, 2'b00}) + SizeW'(slot >> 1);
        col = SizeW'({partner, 1'b0}) + first + SizeW'(slot & 1);
        entry = index_entry(row, col, item.valid && (partner < pair_count) && (row < padded));
      end
      KindEdgeRow: begin
        if (slot < 2) begin
          col = SizeW'({partner, 1'b0}) + first + SizeW'(slot);
          entry = index_entry('0, col, item.valid && (partner < pair_count));
        end
      end
      KindEdgeCol: begin
        if (slot < 2) begin
          row = SizeW'({partner, 1'b0}) + first + SizeW'(slot);
          entry = index_entry(row, padded - 1, item.valid && (partner < pair_count));
        end
      end
      KindDiagOut: begin
        if (unit == 0 && slot < 2) begin
          row = SizeW'({item.row, 1'b0}) + SizeW'(slot);
          entry = index_entry(row, row, item.valid);
        end
      end
      default: entry = '0;
    endcase
    return entry;
  endfunction

  // issue
  localparam int unsigned WriteLatency = ReadLatency + ApplyLatency;
  localparam int unsigned Guard = WriteLatency + 1;
  localparam int unsigned ReserveAhead = ParamLatency - ApplyLatency;
  localparam int unsigned SinceW = 7;

  item_t issue;
  block_t issue_row;
  block_t issue_col;
  logic issue_last;
  logic issue_stall;
  logic issue_writes_a;
  logic issue_next_diag;
  block_t next_pairs;
  block_t diag_row;
  logic diag_enabled;
  logic diag_issued_all;
  logic rest_v;
  logic rest_done;
  logic v_first;
  logic [SinceW-1:0] near_since;
  logic [SinceW-1:0] a_since;
  logic [SinceW-1:0] v_since;
  logic [ReserveAhead-1:0] reserved;
  logic [BlockW:0] pending;

  assign next_pairs = odd ? blocks : blocks - 1'b1;

  always_comb begin
    issue = '0;
    issue.odd = odd;
    issue.pairs = pairs;
    issue.row = issue_row;
    issue.col = issue_col;
    issue_last = 1'b0;
    issue_stall = 1'b0;
    issue_next_diag = 1'b0;
    unique case (state)
      StConvert: begin
        issue.valid = 1'b1;
        issue.kind = KindConvert;
        issue_last = (issue_row == blocks - 1) && (issue_col == blocks - 1);
      end
      StParam: begin
        issue.valid = (pairs != 0);
        issue.kind = KindDiag;
        issue_last = (pairs == 0) || (issue_row == pairs - 1);
      end
      StNear: begin
        issue.valid = 1'b1;
        issue.kind = KindA1;
        issue_stall = reserved[0];
        issue_last = (issue_col == col_count - 1);
      end
      StEdgeRow: begin
        issue.valid = 1'b1;
        issue.kind = KindEdgeRow;
        issue_stall = reserved[0];
        issue_last = (issue_col == col_count - 1);
      end
      StEdgeCol: begin
        issue.valid = 1'b1;
        issue.kind = KindEdgeCol;
        issue_stall = reserved[0];
        issue_last = (issue_col == col_count - 1);
      end
      StRest: begin
        // the next step's diagonal blocks go first, once the near-diagonal writes have landed
        if (diag_enabled && !diag_issued_all && (near_since >= SinceW'(Guard))) begin
          issue_next_diag = 1'b1;
          issue.valid = (diag_row < next_pairs);
          issue.kind = KindDiag;
          issue.odd = ~odd;
          issue.pairs = next_pairs;
          issue.row = diag_row;
          issue.col = '0;
        end else if (rest_done) begin
          issue.valid = 1'b0;
        end else if (!rest_v) begin
          issue.valid = (pairs > 2);
          issue.kind = KindA;
          issue_stall = reserved[0];
          issue_last = (pairs <= 2) || ((32'(issue_row) + 3 >= 32'(pairs)) && (issue_col == col_count - 1));
        end else begin
          issue.valid = (pairs != 0);
          issue.kind = KindV;
          issue_stall = v_first && (v_since < SinceW'(Guard));
          issue_last = (pairs == 0) || ((issue_row == row_count - 1) && (issue_col == col_count - 1));
        end
      end
      StDiagOut: begin
        issue.valid = 1'b1;
        issue.kind = KindDiagOut;
        issue_last = (issue_row == blocks - 1);
      end
      StCopy: begin
        issue.valid = 1'b1;
        issue.kind = KindCopy;
        issue_last = (issue_row == blocks - 1) && (32'(issue_col) == ColGroups - 1);
      end
      default: issue = '0;
    endcase
    if (issue_stall) begin
      issue.valid = 1'b0;
    end
  end

  assign issue_writes_a = issue.valid && ((issue.kind == KindA1) || (issue.kind == KindA)
      || (issue.kind == KindEdgeRow) || (issue.kind == KindEdgeCol));

  // read stage
  item_t item_read;
  entry_t read_entry[BlockUnits][EntriesPerUnit];
  item_t item_return;
  item_t item_data;
  store_word_t data[BlockUnits][EntriesPerUnit];
  bank_index_t read_bank_held[BlockUnits][EntriesPerUnit];
  bank_addr_t copy_addr_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_read <= '0;
      item_return <= '0;
      item_data <= '0;
    end else if (kill) begin
      item_read <= '0;
      item_return <= '0;
      item_data <= '0;
    end else begin
      item_read <= issue;
      item_return <= item_read;
      item_data <= item_return;
    end
  end

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < BlockUnits; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        read_entry[unit][slot] <= item_entry(issue, unit, slot, size_padded);
        read_bank_held[unit][slot] <= read_entry[unit][slot].bank;
      end
    end
    copy_addr_held <= bank_addr_t'(32'(item_read.row) * ColGroups + 32'(item_read.col));
  end

  logic item_data_next_is_v;

  assign item_data_next_is_v = (item_return.kind == KindV);

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < BlockUnits; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        if (item_data_next_is_v) begin
          data[unit][slot] <= v_rsp.rd_data[read_bank_held[unit][slot]];
        end else begin
          data[unit][slot] <= a_rsp.rd_data[read_bank_held[unit][slot]];
        end
      end
    end
  end

  // rotation tables, one per step parity, so the next step's rotations land while this step applies its own
  logic [31:0] rot_cos[2][BlocksMax];
  cfp32_t rot_sin[2][BlocksMax];

  // parameter unit
  logic param_valid;
  logic [BlockW:0] param_index;
  logic [31:0] param_cos;
  cfp32_t param_sin;
  logic [31:0] param_app;
  logic [31:0] param_aqq;
  logic [31:0] param_magnitude;
  cfp32_t param_offdiag;
  logic param_skip;
  logic param_equal;

  ysr_jacobi_param #(
      .IndexW(BlockW + 1)
  ) u_param (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (kill || (state == StIdle)),
      .in_valid     (item_data.valid && (item_data.kind == KindDiag)),
      .in_index     ({item_data.odd, item_data.row}),
      .in_app       (data[0][0][31:0]),
      .in_aqq       (data[0][2][31:0]),
      .in_apq       (data[0][1][63:0]),
      .skip_level   (skip_level),
      .out_valid    (param_valid),
      .out_index    (param_index),
      .out_cosine   (param_cos),
      .out_sine     (param_sin),
      .out_app      (param_app),
      .out_aqq      (param_aqq),
      .out_magnitude(param_magnitude),
      .out_offdiag  (param_offdiag),
      .out_skip     (param_skip),
      .out_equal    (param_equal)
  );

  always_ff @(posedge clk) begin
    if (param_valid) begin
      rot_cos[param_index[BlockW]][param_index[BlockW-1:0]] <= param_cos;
      rot_sin[param_index[BlockW]][param_index[BlockW-1:0]] <= param_sin;
    end
  end

  // block units
  logic [31:0] unit_cos[BlockUnits];
  cfp32_t unit_sin[BlockUnits];
  logic [31:0] row_cos[BlockUnits];
  cfp32_t row_sin[BlockUnits];
  logic data_is_v;

  // V and the unpaired edges of an odd step use the first rank only
  assign data_is_v = (item_data.kind == KindV) || (item_data.kind == KindEdgeRow)
      || (item_data.kind == KindEdgeCol);
  for (genvar unit = 0; unit < BlockUnits; unit++) begin : g_unit
    block_t row_pair;
    block_t col_pair;
    cfp32_t col_sin;
    cfp32_t row_pair_sin;

    // near-diagonal items pair 4j+u with the next pair
    assign row_pair = (item_data.kind == KindA1) ? block_t'(4 * 32'(item_data.col) + unit) : item_data.row;
    assign col_pair = block_t'(4 * 32'(item_data.col) + unit + ((item_data.kind == KindA1) ? 1 : 0));
    assign col_sin = rot_sin[item_data.odd][col_pair];
    assign row_pair_sin = rot_sin[item_data.odd][row_pair];
    assign unit_cos[unit] = rot_cos[item_data.odd][col_pair];
    assign unit_sin[unit] = (item_data.kind == KindEdgeCol) ? '{re: col_sin.re, im: fp_negate(col_sin.im)} : col_sin;
    assign row_cos[unit] = rot_cos[item_data.odd][row_pair];
    assign row_sin[unit] = '{re: row_pair_sin.re, im: fp_negate(row_pair_sin.im)};
  end

  cfp32_t result[BlockUnits][EntriesPerUnit];
  logic is_v_result;

  for (genvar unit = 0; unit < BlockUnits; unit++) begin : g_units
    cfp32_t unit_data[EntriesPerUnit];

    for (genvar slot = 0; slot < EntriesPerUnit; slot++) begin : g_slot
      assign unit_data[slot] = data[unit][slot][2*Fp32W-1:0];
    end

    ysr_jacobi_unit u_unit (
        .clk       (clk),
        .direct    (data_is_v),
        .col_cosine(unit_cos[unit]),
        .col_sine  (unit_sin[unit]),
        .row_cosine(row_cos[unit]),
        .row_sine  (row_sin[unit]),
        .data      (unit_data),
        .result    (result[unit])
    );
  end

  // item at the lane outputs
  item_t apply_line[ApplyLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= '0;
      end
    end else if (kill) begin
      for (int stage = 0; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= '0;
      end
    end else begin
      apply_line[0] <= ((item_data.kind == KindA) || (item_data.kind == KindA1) || data_is_v) ? item_data : '0;
      for (int stage = 1; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= apply_line[stage-1];
      end
    end
  end

  item_t applied;

  assign applied = apply_line[ApplyLatency-1];
  assign is_v_result = (applied.kind == KindV) || (applied.kind == KindEdgeRow)
      || (applied.kind == KindEdgeCol);

  // conversion
  logic [31:0] converted[4][2];
  item_t convert_line[FpFromFixedLatency];

  for (genvar slot = 0; slot < 4; slot++) begin : g_convert
    for (genvar part = 0; part < 2; part++) begin : g_part
      ysr_fp_from_fixed #(
          .Width(GramW)
      ) u_convert (
          .clk(clk),
          .a  (data[0][slot][part*GramW+:GramW]),
          .y  (converted[slot][part])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FpFromFixedLatency; stage++) begin
        convert_line[stage] <= '0;
      end
    end else if (kill) begin
      for (int stage = 0; stage < FpFromFixedLatency; stage++) begin
        convert_line[stage] <= '0;
      end
    end else begin
      convert_line[0] <= (item_data.kind == KindConvert) ? item_data : '0;
      for (int stage = 1; stage < FpFromFixedLatency; stage++) begin
        convert_line[stage] <= convert_line[stage-1];
      end
    end
  end

  // only the position and valid of the item are needed after the conversion
  /* verilator lint_off UNUSEDSIGNAL */
  item_t converted_item;
  /* verilator lint_on UNUSEDSIGNAL */

  assign converted_item = convert_line[FpFromFixedLatency-1];

  // trace, exact, from the diagonal of the Gram matrix
  localparam int unsigned TraceW = 64;
  logic signed [TraceW-1:0] trace_fixed;
  logic signed [GramW:0] diag_pair;
  logic diag_pair_valid;
  logic [31:0] trace;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_fixed <= '0;
      diag_pair <= '0;
      diag_pair_valid <= 1'b0;
    end else begin
      diag_pair_valid <= 1'b0;
      if (state == StIdle) begin
        trace_fixed <= '0;
      end
      if (item_data.valid && (item_data.kind == KindConvert) && (item_data.row == item_data.col)) begin
        diag_pair_valid <= 1'b1;
        diag_pair <= ((SizeW'({item_data.row, 1'b0}) < size) ?
            {data[0][0][GramW-1], data[0][0][GramW-1:0]} : '0)
            + ((SizeW'({item_data.row, 1'b1}) < size) ? {data[0][3][GramW-1], data[0][3][GramW-1:0]} : '0);
      end
      if (diag_pair_valid) begin
        trace_fixed <= trace_fixed + TraceW'(diag_pair);
      end
    end
  end

  ysr_fp_from_fixed #(
      .Width(TraceW)
  ) u_trace (
      .clk(clk),
      .a  (trace_fixed),
      .y  (trace)
  );

  logic [31:0] skip_product;
  logic [31:0] stop_product;

  ysr_fp_mul u_skip_level (
      .clk(clk),
      .a  (threshold),
      .b  (trace),
      .y  (skip_product)
  );

  ysr_fp_mul u_stop_level (
      .clk(clk),
      .a  (tolerance),
      .b  (trace),
      .y  (stop_product)
  );

  // writes
  entry_t write_entry[BlockUnits][EntriesPerUnit];
  store_word_t write_word[BlockUnits][EntriesPerUnit];
  logic write_to_v[BlockUnits][EntriesPerUnit];
  logic [SizeW-1:0] convert_row;
  logic [SizeW-1:0] convert_col;
  logic [SizeW-1:0] diag_first;
  entry_t diag_entry[3];
  store_word_t diag_word[3];

  // diagonal blocks, exchanged, on write entries of their own because they share cycles with V items
  always_comb begin
    diag_first = SizeW'({param_index[BlockW-1:0], 1'b0}) + SizeW'(param_index[BlockW]);
    diag_entry[0] = index_entry(diag_first, diag_first, param_valid);
    diag_word[0] = StoreEntryW'(param_aqq);
    diag_entry[1] = index_entry(diag_first, diag_first + 1, param_valid);
    diag_word[1] = StoreEntryW'(param_offdiag);
    diag_entry[2] = index_entry(diag_first + 1, diag_first + 1, param_valid);
    diag_word[2] = StoreEntryW'(param_app);
  end

  always_comb begin
    for (int unit = 0; unit < BlockUnits; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        write_entry[unit][slot] = '0;
        write_word[unit][slot] = '0;
        write_to_v[unit][slot] = 1'b0;
      end
    end

    // identity into V while A converts
    if (issue.valid && issue.kind == KindConvert && state == StConvert) begin
      for (int slot = 0; slot < 4; slot++) begin
        write_entry[1][slot] = index_entry(SizeW'({issue.row, 1'b0}) + SizeW'(slot >> 1),
                                           SizeW'({issue.col, 1'b0}) + SizeW'(slot & 1), 1'b1);
        write_to_v[1][slot] = 1'b1;
        write_word[1][slot] = ((issue.row == issue.col) && (slot == 0 || slot == 3)) ?
            StoreEntryW'(FpOne) : '0;
      end
    end

    // converted upper triangle of A
    convert_row = '0;
    convert_col = '0;
    if (converted_item.valid && (converted_item.row <= converted_item.col)) begin
      for (int slot = 0; slot < 4; slot++) begin
        convert_row = SizeW'({converted_item.row, 1'b0}) + SizeW'(slot >> 1);
        convert_col = SizeW'({converted_item.col, 1'b0}) + SizeW'(slot & 1);
        write_entry[0][slot] = index_entry(convert_row, convert_col, 1'b1);
        if (convert_row < size && convert_col < size) begin
          write_word[0][slot] = StoreEntryW'({(convert_row == convert_col) ? 32'd0 : converted[slot][1],
                                              converted[slot][0]});
        end
      end
    end

    // rotated blocks, exchanged
    if (applied.valid) begin
      for (int unit = 0; unit < BlockUnits; unit++) begin
        for (int slot = 0; slot < EntriesPerUnit; slot++) begin
          write_entry[unit][slot] = item_entry(applied, unit, slot, size_padded);
          write_to_v[unit][slot] = (applied.kind == KindV);
          write_word[unit][slot] = StoreEntryW'(result[unit][is_v_result ? (slot ^ 1) : (slot ^ 3)]);
        end
      end
    end
  end

  // bank requests
  always_comb begin
    a_req = '0;
    v_req = '0;
    for (int unit = 0; unit < BlockUnits; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        if (read_entry[unit][slot].valid && item_read.valid && item_read.kind != KindCopy) begin
          if (item_read.kind == KindV) begin
            v_req.rd_en[read_entry[unit][slot].bank] = 1'b1;
            v_req.rd_addr[read_entry[unit][slot].bank] = read_entry[unit][slot].addr;
          end else begin
            a_req.rd_en[read_entry[unit][slot].bank] = 1'b1;
            a_req.rd_addr[read_entry[unit][slot].bank] = read_entry[unit][slot].addr;
          end
        end
        if (write_entry[unit][slot].valid) begin
          if (write_to_v[unit][slot]) begin
            v_req.wr_en[write_entry[unit][slot].bank] = 1'b1;
            v_req.wr_addr[write_entry[unit][slot].bank] = write_entry[unit][slot].addr;
            v_req.wr_data[write_entry[unit][slot].bank] = write_word[unit][slot];
          end else begin
            a_req.wr_en[write_entry[unit][slot].bank] = 1'b1;
            a_req.wr_addr[write_entry[unit][slot].bank] = write_entry[unit][slot].addr;
            a_req.wr_data[write_entry[unit][slot].bank] = write_word[unit][slot];
          end
        end
      end
    end

    for (int slot = 0; slot < 3; slot++) begin
      if (diag_entry[slot].valid) begin
        a_req.wr_en[diag_entry[slot].bank] = 1'b1;
        a_req.wr_addr[diag_entry[slot].bank] = diag_entry[slot].addr;
        a_req.wr_data[diag_entry[slot].bank] = diag_word[slot];
      end
    end

    // eigenvectors copied into A for the second projection read
    if (item_read.valid && item_read.kind == KindCopy) begin
      for (int bank = 0; bank < Banks; bank++) begin
        v_req.rd_en[bank] = 1'b1;
        v_req.rd_addr[bank] = bank_addr_t'(32'(item_read.row) * ColGroups + 32'(item_read.col));
      end
    end
    if (item_return.valid && item_return.kind == KindCopy) begin
      for (int bank = 0; bank < Banks; bank++) begin
        a_req.wr_en[bank] = 1'b1;
        a_req.wr_addr[bank] = copy_addr_held;
        a_req.wr_data[bank] = v_rsp.rd_data[bank];
      end
    end
  end

  // eigenvalues into the diagonal store
  always_comb begin
    d_wr_valid = item_data.valid && (item_data.kind == KindDiagOut);
    d_wr_block = item_data.row;
    d_wr_data[0] = data[0][0][31:0];
    d_wr_data[1] = data[0][1][31:0];
  end

  // sequencing
  logic drain_done;
  logic last_step;

  assign drain_done = (drain_count == 0);
  assign last_step = (step == size_padded - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_since <= '1;
      a_since <= '1;
      v_since <= '1;
      reserved <= '0;
      pending <= '0;
    end else if (kill || state == StIdle) begin
      near_since <= '1;
      a_since <= '1;
      v_since <= '1;
      reserved <= '0;
      pending <= '0;
    end else begin
      reserved <= {1'b0, reserved[ReserveAhead-1:1]};
      if (issue_next_diag && issue.valid) begin
        reserved[ReserveAhead-1] <= 1'b1;
      end
      if (issue.valid && (issue.kind == KindA1 || issue.kind == KindEdgeRow || issue.kind == KindEdgeCol)) begin
        near_since <= '0;
      end else if (near_since != '1) begin
        near_since <= near_since + 1'b1;
      end
      if (issue_writes_a) begin
        a_since <= '0;
      end else if (a_since != '1) begin
        a_since <= a_since + 1'b1;
      end
      if (issue.valid && issue.kind == KindV) begin
        v_since <= '0;
      end else if (v_since != '1) begin
        v_since <= v_since + 1'b1;
      end
      pending <= pending + (BlockW + 1)'(issue.valid && issue.kind == KindDiag) - (BlockW + 1)'(param_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      after_drain <= StIdle;
      size <= '0;
      size_padded <= '0;
      blocks <= '0;
      threshold <= '0;
      tolerance <= '0;
      sweep_limit <= '0;
      sweeps <= '0;
      step <= '0;
      odd <= 1'b0;
      pairs <= '0;
      row_count <= '0;
      col_count <= '0;
      skip_level <= '0;
      stop_level <= '0;
      sweep_max <= '0;
      abandon_pending <= 1'b0;
      drain_count <= '0;
      issue_row <= '0;
      issue_col <= '0;
      diag_row <= '0;
      diag_enabled <= 1'b0;
      diag_issued_all <= 1'b0;
      rest_v <= 1'b0;
      rest_done <= 1'b0;
      v_first <= 1'b0;
      done <= 1'b0;
      done_sweeps <= '0;
      done_offdiag <= '0;
      stopped <= 1'b0;
      map_reverse <= 1'b0;
      map_size <= '0;
      stat_steps <= '0;
      stat_skips <= '0;
      stat_cycles <= '0;
      stat_equal <= '0;
    end else begin
      done <= 1'b0;
      stopped <= 1'b0;
      if (drain_count != 0) begin
        drain_count <= drain_count - 1'b1;
      end
      if (abandon && state != StIdle) begin
        abandon_pending <= 1'b1;
      end
      if (state != StIdle) begin
        stat_cycles <= stat_cycles + 1;
      end
      if (param_valid) begin
        if (param_skip) begin
          stat_skips <= stat_skips + 1;
        end
        if (param_equal) begin
          stat_equal <= stat_equal + 1;
        end
        if (fp_less(sweep_max, param_magnitude)) begin
          sweep_max <= param_magnitude;
        end
      end

      unique case (state)
        StIdle: begin
          if (start_valid && start_ready) begin
            size <= start_size;
            size_padded <= start_size + SizeW'(start_size[0]);
            blocks <= block_t'((32'(start_size) + 1) >> 1);
            threshold <= start_threshold;
            tolerance <= start_tolerance;
            sweep_limit <= start_sweep_limit;
            sweeps <= '0;
            step <= '0;
            odd <= 1'b0;
            sweep_max <= '0;
            issue_row <= '0;
            issue_col <= '0;
            abandon_pending <= 1'b0;
            stat_steps <= '0;
            stat_skips <= '0;
            stat_cycles <= '0;
            stat_equal <= '0;
            state <= StConvert;
          end
        end

        StConvert: begin
          if (issue_col == blocks - 1) begin
            issue_col <= '0;
            issue_row <= issue_row + 1'b1;
          end else begin
            issue_col <= issue_col + 1'b1;
          end
          if (issue_last) begin
            drain_count <= 8'(ReadLatency + FpFromFixedLatency + 2 * FpMulLatency + 8);
            after_drain <= StTrace;
            state <= StDrain;
          end
        end

        StTrace: begin
          skip_level <= skip_product;
          stop_level <= stop_product;
          pairs <= blocks;
          issue_row <= '0;
          issue_col <= '0;
          state <= StParam;
        end

        StParam: begin
          issue_row <= issue_row + 1'b1;
          if (issue_last) begin
            state <= StParamWait;
          end
        end

        StParamWait: begin
          if (pending == 0 && !(issue.valid && issue.kind == KindDiag)) begin
            state <= StStepEnd;
            after_drain <= StNear;
          end
        end

        StNear: begin
          if (!issue_stall) begin
            issue_col <= issue_col + 1'b1;
            if (issue_last) begin
              issue_col <= '0;
              state <= (odd && pairs != 0) ? StEdgeRow : StRest;
            end
          end
        end

        StEdgeRow: begin
          if (!issue_stall) begin
            issue_col <= issue_col + 1'b1;
            if (issue_last) begin
              issue_col <= '0;
              state <= StEdgeCol;
            end
          end
        end

        StEdgeCol: begin
          if (!issue_stall) begin
            issue_col <= issue_col + 1'b1;
            if (issue_last) begin
              issue_col <= '0;
              state <= StRest;
            end
          end
        end

        StRest: begin
          if (issue_next_diag) begin
            diag_row <= diag_row + 1'b1;
            if (diag_row + 1'b1 >= next_pairs) begin
              diag_issued_all <= 1'b1;
            end
          end else if (!rest_done && !issue_stall) begin
            if (!rest_v) begin
              if (issue_last) begin
                rest_v <= 1'b1;
                issue_row <= '0;
                issue_col <= '0;
              end else if (issue_col == col_count - 1) begin
                issue_row <= issue_row + 1'b1;
                issue_col <= block_t'((32'(issue_row) + 3) / 4);
              end else begin
                issue_col <= issue_col + 1'b1;
              end
            end else begin
              v_first <= 1'b0;
              if (issue_last) begin
                rest_done <= 1'b1;
              end else if (issue_col == col_count - 1) begin
                issue_col <= '0;
                issue_row <= issue_row + 1'b1;
              end else begin
                issue_col <= issue_col + 1'b1;
              end
            end
          end
          if (rest_done && (!diag_enabled || diag_issued_all)) begin
            state <= StStepEnd;
          end
        end

        StStepEnd: begin
          // the step ends when its writes have landed and the next step's rotations are in the table
          if (pending == 0 && a_since >= SinceW'(Guard) && (!last_step || v_since >= SinceW'(Guard))) begin
            issue_row <= '0;
            issue_col <= '0;
            diag_row <= '0;
            diag_issued_all <= 1'b0;
            rest_v <= 1'b0;
            rest_done <= 1'b0;
            v_first <= 1'b1;
            if (after_drain == StNear) begin
              // entry from the parameter phase at the start of a sweep
              after_drain <= StIdle;
              diag_enabled <= !last_step;
              col_count <= block_t'((32'(pairs) + 3) / 4);
              row_count <= block_t'((32'(size_padded) + 3) / 4);
              state <= StNear;
            end else begin
              stat_steps <= stat_steps + 1;
              if (abandon_pending) begin
                stopped <= 1'b1;
                state <= StIdle;
              end else if (last_step) begin
                step <= '0;
                odd <= 1'b0;
                pairs <= blocks;
                sweeps <= sweeps + 1'b1;
                sweep_max <= '0;
                if ((sweep_max[30:0] == '0) || fp_less(sweep_max, stop_level)
                    || (sweeps + 1'b1 >= sweep_limit)) begin
                  done_sweeps <= sweeps + 1'b1;
                  done_offdiag <= sweep_max;
                  map_reverse <= ~sweeps[0];
                  map_size <= size_padded;
                  state <= StDiagOut;
                end else begin
                  state <= StParam;
                end
              end else begin
                step <= step + 1'b1;
                odd <= ~odd;
                pairs <= next_pairs;
                col_count <= block_t'((32'(next_pairs) + 3) / 4);
                diag_enabled <= (step + 1'b1 != size_padded - 1);
                state <= StNear;
              end
            end
          end
        end

        StDrain: begin
          if (drain_done) begin
            state <= after_drain;
            issue_row <= '0;
            issue_col <= '0;
            if (abandon_pending && after_drain != StTrace) begin
              stopped <= 1'b1;
              state <= StIdle;
            end
          end
        end

        StDiagOut: begin
          issue_row <= issue_row + 1'b1;
          if (issue_last) begin
            issue_row <= '0;
            issue_col <= '0;
            state <= StCopy;
          end
        end

        StCopy: begin
          if (32'(issue_col) == ColGroups - 1) begin
            issue_col <= '0;
            issue_row <= issue_row + 1'b1;
          end else begin
            issue_col <= issue_col + 1'b1;
          end
          if (issue_last) begin
            drain_count <= 8'(ReadLatency + 4);
            after_drain <= StFinish;
            state <= StDrain;
          end
        end

        StFinish: begin
          done <= 1'b1;
          state <= StIdle;
        end

        default: state <= StIdle;
      endcase

      if (kill && state != StIdle) begin
        state <= StIdle;
        stopped <= 1'b1;
        drain_count <= '0;
      end
    end
  end

  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign start_ready = out_of_reset && (state == StIdle);
  assign busy = (state != StIdle);
  assign solver_active = busy;

  // every bank sees at most one read and one write per cycle
  typedef logic [$clog2(Entries+1)-1:0] count_t;
  count_t a_read_count[Banks];
  count_t v_read_count[Banks];
  count_t a_write_count[Banks];
  count_t v_write_count[Banks];
  logic bank_conflict;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      a_read_count[bank] = '0;
      v_read_count[bank] = '0;
      a_write_count[bank] = '0;
      v_write_count[bank] = '0;
    end
    bank_conflict = 1'b0;
    for (int unit = 0; unit < BlockUnits; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        if (read_entry[unit][slot].valid && item_read.valid && item_read.kind != KindCopy) begin
          if (item_read.kind == KindV) begin
            v_read_count[read_entry[unit][slot].bank] += 1'b1;
          end else begin
            a_read_count[read_entry[unit][slot].bank] += 1'b1;
          end
        end
        if (write_entry[unit][slot].valid) begin
          if (write_to_v[unit][slot]) begin
            v_write_count[write_entry[unit][slot].bank] += 1'b1;
          end else begin
            a_write_count[write_entry[unit][slot].bank] += 1'b1;
          end
        end
      end
    end
    for (int slot = 0; slot < 3; slot++) begin
      if (diag_entry[slot].valid) begin
        a_write_count[diag_entry[slot].bank] += 1'b1;
      end
    end
    for (int bank = 0; bank < Banks; bank++) begin
      if (a_read_count[bank] > 1 || v_read_count[bank] > 1 || a_write_count[bank] > 1
          || v_write_count[bank] > 1) begin
        bank_conflict = 1'b1;
      end
    end
  end

  // the diagonal write-back shares the A write ports with the lanes only in reserved slots
  diagonal_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      param_valid |-> !(applied.valid && applied.kind != KindV))
  else $error("ysr_jacobi: diagonal write-back met a lane write");

  no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict)
  else $error("ysr_jacobi: two requests to one bank in a cycle");

  ready_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_ready |-> !busy);

  one_ending_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && stopped));

  kill_stops_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) (kill && busy) |=> !busy && stopped);

  size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_valid && start_ready) |-> (start_size >= 2) && (32'(start_size) <= Cfg.max_frames));

endmodule
