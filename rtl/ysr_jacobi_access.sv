module ysr_jacobi_access #(
    parameter int unsigned ColGroups = 8,
    parameter int unsigned Units = 4,
    parameter type bank_req_t = ysr_jacobi_pkg::bank_req_t,
    parameter type bank_rsp_t = ysr_jacobi_pkg::bank_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic bank_rst_n,
    input logic kill,
    input logic idle,
    input logic [ysr_jacobi_pkg::SizeW-1:0] size,
    input logic [ysr_jacobi_pkg::SizeW-1:0] size_padded,
    // only the kind, position and valid of the issued item are read here
    // verilator lint_off UNUSEDSIGNAL
    input ysr_jacobi_pkg::item_t issue,
    // verilator lint_on UNUSEDSIGNAL
    input ysr_jacobi_pkg::item_t item_data,
    input ysr_jacobi_pkg::entry_t read_entry[Units][ysr_jacobi_pkg::EntriesPerUnit],
    input logic [ysr_jacobi_pkg::Banks-1:0] read_a,
    input logic [ysr_jacobi_pkg::Banks-1:0] read_v,
    input logic [ysr_jacobi_pkg::Banks-1:0] copy_read,
    input ysr_jacobi_pkg::bank_addr_t copy_read_addr,
    input ysr_jacobi_pkg::item_t applied,
    input ysr_pkg::cfp32_t result[Units][ysr_jacobi_pkg::EntriesPerUnit],
    input logic param_valid,
    input logic [ysr_jacobi_pkg::BlockW:0] param_index,
    input logic [31:0] param_app,
    input logic [31:0] param_aqq,
    input ysr_pkg::cfp32_t param_offdiag,
    input logic restore_write,
    input ysr_jacobi_pkg::image_block_t restore_block,
    input logic [ysr_jacobi_pkg::ImageHalfW-1:0] restore_words,
    output ysr_jacobi_pkg::store_word_t data[Units][ysr_jacobi_pkg::EntriesPerUnit],
    output logic [31:0] trace,
    output bank_req_t a_req,
    input bank_rsp_t a_rsp,
    output bank_req_t v_req,
    input bank_rsp_t v_rsp,
    output logic d_wr_valid,
    output logic [ysr_jacobi_pkg::BlockW-1:0] d_wr_block,
    output logic [31:0] d_wr_data[2]
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Entries = Units * EntriesPerUnit;

  typedef logic [BankW-1:0] bank_index_t;

  // crossbar from the banks to the block units, one cycle behind the select of each bank
  bank_index_t read_bank_early[Units][EntriesPerUnit];
  bank_index_t read_bank_held[Units][EntriesPerUnit];

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        read_bank_early[unit][slot] <= read_entry[unit][slot].bank;
      end
    end
    read_bank_held <= read_bank_early;
  end

  // store of each bank's read word, one flag per bank
  // the flags are kept apart in synthesis, because a single flag in front of every read word misses the clock
  (* keep *) logic [Banks-1:0] read_from_v;
  store_word_t selected_word[Banks];
  store_word_t read_word[Banks];

  always_ff @(posedge clk) begin
    if (!bank_rst_n || kill) begin
      read_from_v <= '0;
    end else begin
      read_from_v <= read_v;
    end
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      selected_word[bank] = read_from_v[bank] ? v_rsp.rd_data[bank] : a_rsp.rd_data[bank];
    end
  end

  // the selected word is registered in its bank, so that the wire to the crossbar starts at a register
  always_ff @(posedge clk) begin
    read_word <= selected_word;
  end

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        data[unit][slot] <= read_word[read_bank_held[unit][slot]];
      end
    end
  end

  // copy of V into A, one flag per bank
  // the word read from V is registered before it is written, so that no path runs from one store port to another
  (* keep *) logic [Banks-1:0] copy_read_done;
  (* keep *) logic [Banks-1:0] copy_write;
  bank_addr_t copy_addr_held;
  bank_addr_t copy_write_addr;
  logic [2*Fp32W-1:0] copy_word[Banks];

  always_ff @(posedge clk) begin
    if (!bank_rst_n || kill) begin
      copy_read_done <= '0;
      copy_write <= '0;
    end else begin
      copy_read_done <= copy_read;
      copy_write <= copy_read_done;
    end
  end

  always_ff @(posedge clk) begin
    copy_addr_held  <= copy_read_addr;
    copy_write_addr <= copy_addr_held;
    for (int bank = 0; bank < Banks; bank++) begin
      copy_word[bank] <= v_rsp.rd_data[bank][2*Fp32W-1:0];
    end
  end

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_fixed <= '0;
      diag_pair <= '0;
      diag_pair_valid <= 1'b0;
    end else begin
      diag_pair_valid <= 1'b0;
      if (idle) begin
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

  // writes, registered so that the crossbar sees registered selects and words
  entry_t entry_next[Units][EntriesPerUnit];
  store_word_t word_next[Units][EntriesPerUnit];
  logic to_v_next[Units][EntriesPerUnit];
  entry_t write_entry[Units][EntriesPerUnit];
  store_word_t write_word[Units][EntriesPerUnit];
  logic write_to_v[Units][EntriesPerUnit];
  logic [Banks-1:0] a_select_next[Units][EntriesPerUnit];
  logic [Banks-1:0] v_select_next[Units][EntriesPerUnit];
  logic [Banks-1:0] a_select[Units][EntriesPerUnit];
  logic [Banks-1:0] v_select[Units][EntriesPerUnit];
  logic write_from_lanes;
  logic applied_is_v;
  logic [SizeW-1:0] convert_row;
  logic [SizeW-1:0] convert_col;
  kind_e write_kind;

  assign applied_is_v = (applied.kind == KindV) || (applied.kind == KindEdgeRow) || (applied.kind == KindEdgeCol);

  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        entry_next[unit][slot] = '0;
        word_next[unit][slot]  = '0;
        to_v_next[unit][slot]  = 1'b0;
      end
    end

    // identity into V while A converts, on the upper slots of the first unit
    if (issue.valid && issue.kind == KindConvert) begin
      for (int slot = 0; slot < 4; slot++) begin
        entry_next[0][4+slot] = index_entry(
          SizeW'({issue.row, 1'b0}) + SizeW'(slot >> 1),
          SizeW'({issue.col, 1'b0}) + SizeW'(slot & 1),
          1'b1,
          ColGroups
        );
        to_v_next[0][4+slot] = 1'b1;
        word_next[0][4+slot] = ((issue.row == issue.col) && (slot == 0 || slot == 3)) ?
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
        entry_next[0][slot] = index_entry(convert_row, convert_col, 1'b1, ColGroups);
        if (convert_row < size && convert_col < size) begin
          word_next[0][slot] = StoreEntryW'({
            (convert_row == convert_col) ? 32'd0 : converted[slot][1], converted[slot][0]
          });
        end
      end
    end

    // restored block, A on the lower slots and V on the upper ones as in the conversion
    if (restore_write) begin
      for (int slot = 0; slot < 4; slot++) begin
        entry_next[0][restore_block.in_v ? 4 + slot : slot] = index_entry(
          SizeW'({restore_block.row, 1'(slot >> 1)}),
          SizeW'({restore_block.col, 1'(slot & 1)}),
          1'b1,
          ColGroups
        );
        to_v_next[0][restore_block.in_v ? 4 + slot : slot] = restore_block.in_v;
        word_next[0][restore_block.in_v ? 4 + slot : slot] =
            StoreEntryW'(restore_words[slot*ImageWordW+:ImageWordW]);
      end
    end

    // rotated blocks, exchanged
    if (applied.valid) begin
      for (int unit = 0; unit < Units; unit++) begin
        for (int slot = 0; slot < EntriesPerUnit; slot++) begin
          entry_next[unit][slot] = item_entry(applied, Units, unit, slot, size_padded, ColGroups);
          to_v_next[unit][slot]  = (applied.kind == KindV);
          word_next[unit][slot]  = StoreEntryW'(result[unit][applied_is_v?(slot^1) : (slot^3)]);
        end
      end
    end
  end

  // bank selects decoded ahead of the crossbar, one-hot per store
  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        a_select_next[unit][slot] = '0;
        v_select_next[unit][slot] = '0;
        if (entry_next[unit][slot].valid) begin
          if (to_v_next[unit][slot]) begin
            v_select_next[unit][slot][entry_next[unit][slot].bank] = 1'b1;
          end else begin
            a_select_next[unit][slot][entry_next[unit][slot].bank] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unit = 0; unit < Units; unit++) begin
        for (int slot = 0; slot < EntriesPerUnit; slot++) begin
          write_entry[unit][slot] <= '0;
          a_select[unit][slot] <= '0;
          v_select[unit][slot] <= '0;
        end
      end
      write_from_lanes <= 1'b0;
    end else if (kill) begin
      for (int unit = 0; unit < Units; unit++) begin
        for (int slot = 0; slot < EntriesPerUnit; slot++) begin
          write_entry[unit][slot] <= '0;
          a_select[unit][slot] <= '0;
          v_select[unit][slot] <= '0;
        end
      end
      write_from_lanes <= 1'b0;
    end else begin
      write_entry <= entry_next;
      a_select <= a_select_next;
      v_select <= v_select_next;
      write_from_lanes <= applied.valid;
    end
  end

  always_ff @(posedge clk) begin
    write_word <= word_next;
    write_to_v <= to_v_next;
    write_kind <= applied.kind;
  end

  // diagonal blocks, exchanged, on write entries of their own because they share cycles with V items
  logic diag_valid_held;
  logic [BlockW:0] diag_index_held;
  store_word_t diag_held[3];
  logic [SizeW-1:0] diag_first;
  entry_t diag_entry_next[3];
  entry_t diag_entry[3];
  logic [Banks-1:0] diag_select_next[3];
  logic [Banks-1:0] diag_select[3];
  store_word_t diag_word[3];

  assign diag_first = SizeW'({diag_index_held[BlockW-1:0], 1'b0}) + SizeW'(diag_index_held[BlockW]);

  always_comb begin
    diag_entry_next[0] = index_entry(diag_first, diag_first, diag_valid_held, ColGroups);
    diag_entry_next[1] = index_entry(diag_first, diag_first + 1, diag_valid_held, ColGroups);
    diag_entry_next[2] = index_entry(diag_first + 1, diag_first + 1, diag_valid_held, ColGroups);
    for (int slot = 0; slot < 3; slot++) begin
      diag_select_next[slot] = '0;
      diag_select_next[slot][diag_entry_next[slot].bank] = diag_entry_next[slot].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_valid_held <= 1'b0;
      for (int slot = 0; slot < 3; slot++) begin
        diag_entry[slot]  <= '0;
        diag_select[slot] <= '0;
      end
    end else if (kill) begin
      diag_valid_held <= 1'b0;
      for (int slot = 0; slot < 3; slot++) begin
        diag_entry[slot]  <= '0;
        diag_select[slot] <= '0;
      end
    end else begin
      diag_valid_held <= param_valid;
      diag_entry <= diag_entry_next;
      diag_select <= diag_select_next;
    end
  end

  always_ff @(posedge clk) begin
    diag_index_held <= param_index;
    diag_held[0] <= StoreEntryW'(param_aqq);
    diag_held[1] <= StoreEntryW'(param_offdiag);
    diag_held[2] <= StoreEntryW'(param_app);
    diag_word <= diag_held;
  end

  // the entries of a read meet in an or, because they come from one item and so fall in different banks
  logic [Banks-1:0] read_hit;
  bank_addr_t read_addr[Banks];

  always_comb begin
    read_hit = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      read_addr[bank] = '0;
    end
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        for (int bank = 0; bank < Banks; bank++) begin
          if (read_entry[unit][slot].valid && (read_entry[unit][slot].bank == BankW'(bank))) begin
            read_hit[bank] = 1'b1;
            read_addr[bank] |= read_entry[unit][slot].addr;
          end
        end
      end
    end
  end

  // bank requests
  always_comb begin
    a_req = '0;
    v_req = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      a_req.rd_en[bank]   = read_a[bank] && read_hit[bank];
      a_req.rd_addr[bank] = read_addr[bank];
      v_req.rd_en[bank]   = (read_v[bank] && read_hit[bank]) || copy_read[bank];
      v_req.rd_addr[bank] = read_addr[bank] | (copy_read[bank] ? copy_read_addr : '0);
    end

    // writes meet in an or, which holds because no two writers share a bank in a cycle
    for (int bank = 0; bank < Banks; bank++) begin
      for (int unit = 0; unit < Units; unit++) begin
        for (int slot = 0; slot < EntriesPerUnit; slot++) begin
          a_req.wr_en[bank] |= a_select[unit][slot][bank];
          a_req.wr_addr[bank] |= a_select[unit][slot][bank] ? write_entry[unit][slot].addr : '0;
          a_req.wr_data[bank] |= a_select[unit][slot][bank] ? write_word[unit][slot] : '0;
          v_req.wr_en[bank] |= v_select[unit][slot][bank];
          v_req.wr_addr[bank] |= v_select[unit][slot][bank] ? write_entry[unit][slot].addr : '0;
          v_req.wr_data[bank] |= v_select[unit][slot][bank] ? write_word[unit][slot] : '0;
        end
      end
      for (int slot = 0; slot < 3; slot++) begin
        a_req.wr_en[bank] |= diag_select[slot][bank];
        a_req.wr_addr[bank] |= diag_select[slot][bank] ? diag_entry[slot].addr : '0;
        a_req.wr_data[bank] |= diag_select[slot][bank] ? diag_word[slot] : '0;
      end
    end

    // eigenvectors copied into A for the second projection read
    for (int bank = 0; bank < Banks; bank++) begin
      if (copy_write[bank]) begin
        a_req.wr_en[bank]   = 1'b1;
        a_req.wr_addr[bank] = copy_write_addr;
        a_req.wr_data[bank] = StoreEntryW'(copy_word[bank]);
      end
    end
  end

  // eigenvalues into the diagonal store
  always_comb begin
    d_wr_valid   = item_data.valid && (item_data.kind == KindDiagOut);
    d_wr_block   = item_data.row;
    d_wr_data[0] = data[0][0][31:0];
    d_wr_data[1] = data[0][1][31:0];
  end

  // every bank sees at most one read and one write per cycle
  typedef logic [$clog2(Entries+1)-1:0] count_t;
  count_t a_read_count  [Banks];
  count_t v_read_count  [Banks];
  count_t a_write_count [Banks];
  count_t v_write_count [Banks];
  logic   bank_conflict;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      a_read_count[bank]  = '0;
      v_read_count[bank]  = '0;
      a_write_count[bank] = '0;
      v_write_count[bank] = '0;
    end
    bank_conflict = 1'b0;
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        if (read_entry[unit][slot].valid && (read_a[0] || read_v[0])) begin
          if (read_v[0]) begin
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

  // the one-hot selects follow the write entries
  logic [Banks-1:0] expected_select;
  logic select_mismatch;

  always_comb begin
    select_mismatch = 1'b0;
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        expected_select = write_entry[unit][slot].valid ? (Banks'(1) << write_entry[unit][slot].bank) : '0;
        if (write_to_v[unit][slot]) begin
          select_mismatch |= (v_select[unit][slot] != expected_select) || (a_select[unit][slot] != '0);
        end else begin
          select_mismatch |= (a_select[unit][slot] != expected_select) || (v_select[unit][slot] != '0);
        end
      end
    end
    for (int slot = 0; slot < 3; slot++) begin
      expected_select = diag_entry[slot].valid ? (Banks'(1) << diag_entry[slot].bank) : '0;
      select_mismatch |= (diag_select[slot] != expected_select);
    end
  end

  // the diagonal write-back shares the A write ports with the lanes only in reserved slots
  diagonal_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_entry[0].valid |-> !(write_from_lanes && write_kind != KindV))
  else $error("ysr_jacobi_access: diagonal write-back met a lane write");

  copy_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((copy_write == '0) || (copy_write == '1)) && ((read_from_v == '0) || (read_from_v == '1)))
  else $error("ysr_jacobi_access: the copy or read flags of the banks differ");

  // no entry is read while the copy reads every bank of V
  copy_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n) copy_read[0] |-> (read_hit == '0))
  else $error("ysr_jacobi_access: an entry was read during the copy");

  selects_follow_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !select_mismatch)
  else $error("ysr_jacobi_access: a write select differs from its entry");

  no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict)
  else $error("ysr_jacobi_access: two requests to one bank in a cycle");

endmodule
