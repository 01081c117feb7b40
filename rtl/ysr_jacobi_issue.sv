module ysr_jacobi_issue #(
    parameter int unsigned ColGroups = 8,
    parameter int unsigned Units = 4
) (
    input logic clk,
    input logic rst_n,
    input logic bank_rst_n,
    input logic kill,
    input ysr_jacobi_pkg::state_e state,
    input logic restart,
    input logic [ysr_jacobi_pkg::SizeW-1:0] size_padded,
    input logic [ysr_jacobi_pkg::BlockW-1:0] blocks,
    input logic odd,
    input logic [ysr_jacobi_pkg::BlockW-1:0] pairs,
    input logic forward,
    input logic reserve,
    input ysr_jacobi_pkg::item_t save_item,
    input ysr_jacobi_pkg::entry_t save_entry[ysr_jacobi_pkg::EntriesPerUnit],
    output ysr_jacobi_pkg::item_t issue,
    output ysr_jacobi_pkg::item_t item_return,
    output ysr_jacobi_pkg::item_t item_data,
    output ysr_jacobi_pkg::entry_t read_entry[Units][ysr_jacobi_pkg::EntriesPerUnit],
    output logic [ysr_jacobi_pkg::Banks-1:0] read_a,
    output logic [ysr_jacobi_pkg::Banks-1:0] read_v,
    output logic [ysr_jacobi_pkg::Banks-1:0] copy_read,
    output ysr_jacobi_pkg::bank_addr_t copy_read_addr,
    output logic phase_last,
    output logic step_issued,
    output logic param_reads_idle,
    output logic a_landed,
    output logic v_landed
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned SinceW = 7;
  localparam int unsigned UnitShift = $clog2(Units);
  localparam int unsigned GapW = (Units > 1) ? UnitShift : 1;
  // first column item of a block row that holds a pair at distance 2 or more
  localparam int unsigned FirstBlockCol = 2 >> UnitShift;

  typedef logic [BlockW-1:0] block_t;

  typedef enum logic [1:0] {
    RestEdgeRow,
    RestEdgeCol,
    RestBlock,
    RestDone
  } rest_e;

  // first phase at or after the given one that has items
  function automatic rest_e rest_from(rest_e phase, logic odd_step, block_t edge_count,
                                      block_t pair_count);
    if (phase == RestEdgeRow && odd_step && edge_count > 1) return RestEdgeRow;
    if (phase <= RestEdgeCol && odd_step && edge_count > 1) return RestEdgeCol;
    if (phase <= RestBlock && pair_count > 2) return RestBlock;
    return RestDone;
  endfunction

  // a cursor reads as zero in the first cycle of its phase
  state_e state_last;
  logic   fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last <= StIdle;
    end else begin
      state_last <= state;
    end
  end

  assign fresh = (state != state_last) || restart;

  // step sizes
  block_t col_count;
  block_t row_count;
  block_t a1_count;
  block_t edge_items;
  block_t near_total;

  assign col_count  = block_t'((32'(pairs) + Units - 1) >> UnitShift);
  assign row_count  = block_t'((32'(size_padded) + 3) / 4);
  assign a1_count   = (pairs != 0) ? block_t'((32'(pairs) + Units - 2) >> UnitShift) : '0;
  assign edge_items = (odd && pairs != 0) ? block_t'(2) : '0;
  assign near_total = edge_items + a1_count;

  // cursors
  block_t row_q;
  block_t col_q;
  block_t near_q;
  logic [GapW-1:0] gap_q;
  rest_e rest_q;
  block_t rest_row_q;
  block_t rest_col_q;
  block_t v_row_q;
  block_t v_col_q;
  logic v_done_q;
  logic v_first_q;

  block_t row;
  block_t col;
  block_t near;
  logic [GapW-1:0] gap;
  rest_e rest;
  block_t rest_row;
  block_t rest_col;
  block_t v_row;
  block_t v_col;
  logic v_done;
  logic v_first;

  always_comb begin
    row = fresh ? '0 : row_q;
    col = fresh ? '0 : col_q;
    near = fresh ? '0 : near_q;
    gap = fresh ? '0 : gap_q;
    v_row = fresh ? '0 : v_row_q;
    v_col = fresh ? '0 : v_col_q;
    v_done = fresh ? (pairs == 0) : v_done_q;
    v_first = fresh ? 1'b1 : v_first_q;
    if (fresh) begin
      rest = rest_from(RestEdgeRow, odd, col_count, pairs);
      rest_row = '0;
      rest_col = (rest == RestEdgeRow) ? block_t'(1) : ((rest == RestBlock) ? block_t'(FirstBlockCol) : '0);
    end else begin
      rest = rest_q;
      rest_row = rest_row_q;
      rest_col = rest_col_q;
    end
  end

  // landing guards
  logic [SinceW-1:0] a_since;
  logic [SinceW-1:0] v_since;
  logic [ReserveAhead-1:0] reserved;

  assign a_landed = (a_since >= SinceW'(LandGuard));
  assign v_landed = (v_since >= SinceW'(LandGuard));

  // step candidates
  item_t near_item;
  item_t rest_item;
  item_t v_item;
  logic near_ok;
  logic rest_ok;
  logic v_ok;
  logic rest_phase_last;
  logic v_last;
  logic [GapW-1:0] near_gap;

  always_comb begin
    near_item = '0;
    near_item.valid = 1'b1;
    near_item.odd = odd;
    near_item.forward = forward;
    near_item.pairs = pairs;
    near_gap = '0;
    if (near < edge_items) begin
      near_item.kind = (near == 0) ? KindEdgeRow : KindEdgeCol;
      near_item.col  = (near == 0) ? '0 : col_count - 1'b1;
    end else begin
      near_item.kind = KindA1;
      near_item.col  = near - edge_items;
      // the next feeding item waits until this one's elements have entered the parameter unit
      if (32'(pairs) >= Units * 32'(near_item.col) + Units + 1) begin
        near_gap = GapW'(Units - 1);
      end else begin
        near_gap = GapW'(32'(pairs) - 2 - Units * 32'(near_item.col));
      end
    end

    rest_item = '0;
    rest_item.valid = 1'b1;
    rest_item.odd = odd;
    rest_item.forward = forward;
    rest_item.pairs = pairs;
    rest_item.row = rest_row;
    rest_item.col = rest_col;
    unique case (rest)
      RestEdgeRow: begin
        rest_item.kind  = KindEdgeRow;
        rest_phase_last = (rest_col == col_count - 1);
      end
      RestEdgeCol: begin
        rest_item.kind  = KindEdgeCol;
        rest_phase_last = (rest_col == col_count - 2);
      end
      default: begin
        rest_item.kind  = KindA;
        rest_phase_last = (32'(rest_row) + 3 >= 32'(pairs)) && (rest_col == col_count - 1);
      end
    endcase

    v_item = '0;
    v_item.valid = 1'b1;
    v_item.kind = KindV;
    v_item.odd = odd;
    v_item.forward = forward;
    v_item.pairs = pairs;
    v_item.row = v_row;
    v_item.col = v_col;
    v_last = (v_row == row_count - 1) && (v_col == col_count - 1);

    // the diagonal write-back owns the A write ports in a reserved slot, and V items may fill it
    near_ok = (near < near_total) && (gap == 0) && !reserved[0];
    rest_ok = (rest != RestDone) && !reserved[0];
    v_ok = !v_done && !(v_first && !v_landed);
  end

  // phase after the last rest item of this one
  rest_e rest_next;

  always_comb begin
    unique case (rest)
      RestEdgeRow: rest_next = rest_from(RestEdgeCol, odd, col_count, pairs);
      RestEdgeCol: rest_next = rest_from(RestBlock, odd, col_count, pairs);
      default: rest_next = RestDone;
    endcase
  end

  // issue
  logic pick_near;
  logic pick_rest;
  logic pick_v;

  always_comb begin
    issue = '0;
    issue.odd = odd;
    issue.pairs = pairs;
    issue.row = row;
    issue.col = col;
    phase_last = 1'b0;
    pick_near = 1'b0;
    pick_rest = 1'b0;
    pick_v = 1'b0;
    unique case (state)
      StConvert: begin
        issue.valid = 1'b1;
        issue.kind  = KindConvert;
        phase_last  = (row == blocks - 1) && (col == blocks - 1);
      end
      StParam: begin
        issue.valid = (pairs != 0);
        issue.kind  = KindDiag;
        phase_last  = (pairs == 0) || (row == pairs - 1);
      end
      StStep: begin
        if (near_ok) begin
          pick_near = 1'b1;
          issue = near_item;
        end else if (rest_ok) begin
          pick_rest = 1'b1;
          issue = rest_item;
        end else if (v_ok) begin
          pick_v = 1'b1;
          issue  = v_item;
        end
      end
      StDiagOut: begin
        issue.valid = 1'b1;
        issue.kind  = KindDiagOut;
        phase_last  = (row == blocks - 1);
      end
      StCopy: begin
        issue.valid = 1'b1;
        issue.kind  = KindCopy;
        phase_last  = (row == blocks - 1) && (32'(col) == ColGroups - 1);
      end
      StHold: issue = save_item;
      default: issue = '0;
    endcase
  end

  assign step_issued = (state == StStep) && (near >= near_total) && (rest == RestDone) && v_done;

  // cursor updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      col_q <= '0;
      near_q <= '0;
      gap_q <= '0;
      rest_q <= RestDone;
      rest_row_q <= '0;
      rest_col_q <= '0;
      v_row_q <= '0;
      v_col_q <= '0;
      v_done_q <= 1'b1;
      v_first_q <= 1'b0;
    end else begin
      row_q <= row;
      col_q <= col;
      near_q <= near;
      gap_q <= (gap != 0) ? gap - 1'b1 : '0;
      rest_q <= rest;
      rest_row_q <= rest_row;
      rest_col_q <= rest_col;
      v_row_q <= v_row;
      v_col_q <= v_col;
      v_done_q <= v_done;
      v_first_q <= v_first;
      unique case (state)
        StConvert: begin
          if (col == blocks - 1) begin
            col_q <= '0;
            row_q <= row + 1'b1;
          end else begin
            col_q <= col + 1'b1;
          end
        end
        StParam, StDiagOut: row_q <= row + 1'b1;
        StCopy: begin
          if (32'(col) == ColGroups - 1) begin
            col_q <= '0;
            row_q <= row + 1'b1;
          end else begin
            col_q <= col + 1'b1;
          end
        end
        StStep: begin
          if (pick_near) begin
            near_q <= near + 1'b1;
            gap_q  <= forward ? near_gap : '0;
          end
          if (pick_rest) begin
            if (rest_phase_last) begin
              rest_q <= rest_next;
              rest_row_q <= '0;
              rest_col_q <= (rest_next == RestBlock) ? block_t'(FirstBlockCol) : '0;
            end else if (rest == RestBlock && rest_col == col_count - 1) begin
              rest_row_q <= rest_row + 1'b1;
              rest_col_q <= block_t'((32'(rest_row) + 3) >> UnitShift);
            end else begin
              rest_col_q <= rest_col + 1'b1;
            end
          end
          if (pick_v) begin
            v_first_q <= 1'b0;
            if (v_last) begin
              v_done_q <= 1'b1;
            end else if (v_col == col_count - 1) begin
              v_col_q <= '0;
              v_row_q <= v_row + 1'b1;
            end else begin
              v_col_q <= v_col + 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // guards and reserved write-back slots
  logic issue_writes_a;

  assign issue_writes_a = issue.valid && ((issue.kind == KindA1) || (issue.kind == KindA)
      || (issue.kind == KindEdgeRow) || (issue.kind == KindEdgeCol));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_since  <= '1;
      v_since  <= '1;
      reserved <= '0;
    end else if (kill || state == StIdle) begin
      a_since  <= '1;
      v_since  <= '1;
      reserved <= '0;
    end else begin
      reserved <= {1'b0, reserved[ReserveAhead-1:1]};
      if (reserve) begin
        reserved[ReserveAhead-1] <= 1'b1;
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
    end
  end

  // read stages: bank read, select of A or V per bank, return to the crossbar
  item_t item_read;
  item_t item_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_read   <= '0;
      item_select <= '0;
      item_return <= '0;
      item_data   <= '0;
    end else if (kill) begin
      item_read   <= '0;
      item_select <= '0;
      item_return <= '0;
      item_data   <= '0;
    end else begin
      item_read   <= issue;
      item_select <= item_read;
      item_return <= item_select;
      item_data   <= item_return;
    end
  end

  // the store side of a read is decided here and held once per bank, so that no flag drives every bank
  (* keep *) logic [Banks-1:0] a_read_held;
  (* keep *) logic [Banks-1:0] v_read_held;
  (* keep *) logic [Banks-1:0] copy_read_held;
  logic issue_reads_a;
  logic issue_reads_v;
  logic issue_copies;

  assign issue_reads_v = issue.valid && ((issue.kind == KindV) || (issue.kind == KindSaveV));
  assign issue_copies  = issue.valid && (issue.kind == KindCopy);
  assign issue_reads_a = issue.valid && !issue_reads_v && !issue_copies;

  always_ff @(posedge clk) begin
    if (!bank_rst_n || kill) begin
      a_read_held <= '0;
      v_read_held <= '0;
      copy_read_held <= '0;
    end else begin
      a_read_held <= {Banks{issue_reads_a}};
      v_read_held <= {Banks{issue_reads_v}};
      copy_read_held <= {Banks{issue_copies}};
    end
  end

  assign read_a = a_read_held;
  assign read_v = v_read_held;
  assign copy_read = copy_read_held;

  always_ff @(posedge clk) begin
    copy_read_addr <= bank_addr_t'(32'(issue.row) * ColGroups + 32'(issue.col));
  end

  // the save read-out forms its own entries, two blocks on the first unit
  always_ff @(posedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      for (int slot = 0; slot < EntriesPerUnit; slot++) begin
        if (issue.kind == KindSaveA || issue.kind == KindSaveV) begin
          read_entry[unit][slot] <= (unit == 0) ? save_entry[slot] : '0;
        end else begin
          read_entry[unit][slot] <= item_entry(issue, Units, unit, slot, size_padded, ColGroups);
        end
      end
    end
  end

  assign param_reads_idle = !((item_read.valid && item_read.kind == KindDiag)
      || (item_select.valid && item_select.kind == KindDiag)
      || (item_return.valid && item_return.kind == KindDiag)
      || (item_data.valid && item_data.kind == KindDiag));

  read_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((a_read_held == '0) || (a_read_held == '1)) && ((v_read_held == '0) || (v_read_held == '1))
      && ((copy_read_held == '0) || (copy_read_held == '1)) && !((a_read_held[0] || copy_read_held[0]) && v_read_held[0])
      && !(a_read_held[0] && copy_read_held[0]))
  else $error("ysr_jacobi_issue: the read flags of the banks differ or overlap");

  no_a_write_in_reserved_slot :
  assert property (@(posedge clk) disable iff (!rst_n) reserved[0] |-> !issue_writes_a)
  else $error("ysr_jacobi_issue: an A write was issued into a reserved slot");

endmodule
