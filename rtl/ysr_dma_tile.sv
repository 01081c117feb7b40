module ysr_dma_tile
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned RingIndexW = clog2_min1(Cfg.ring_frames),
    localparam int unsigned TableAddrW = CtxIndexW + RingIndexW,
    localparam int unsigned FrameShift = clog2_min1(Cfg.max_frames)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          tile_req_valid,
    output logic                          tile_req_ready,
    input  tile_req_t                     tile_req,
    input  logic                          start_valid,
    input  ctx_t                          start_ctx,
    input  logic         [  Contexts-1:0] dead,
    input  logic         [  Contexts-1:0] kill,
    input  logic         [     PageW-1:0] save_page       [Contexts],
    output logic                          table_read,
    output logic         [TableAddrW-1:0] table_read_addr,
    input  frame_entry_t                  table_read_entry,
    output logic         [  Contexts-1:0] rd_valid,
    input  logic         [  Contexts-1:0] rd_ready,
    output dma_req_t                      rd_req          [Contexts],
    input  logic                          r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rsp_t                      r_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  AxiDataW-1:0] r_data,
    output logic                          r_hold,
    output logic                          tile_rsp_valid,
    output tile_rsp_t                     tile_rsp,
    output logic         [  Contexts-1:0] gap_seen,
    output logic         [  Contexts-1:0] busy
);

  localparam int unsigned TagPtrW = $clog2(TileTagDepth);

  typedef struct packed {
    logic restore;
    logic [JobTagW-1:0] tag;
    logic [FrameW-1:0] row;
  } tag_entry_t;

  // frame table lookup
  logic s1_valid;
  tile_req_t s1_req;
  logic s1_move;
  logic s1_flush;
  logic s1_leave;
  logic [CtxIndexW-1:0] s1_ctx;
  logic [CtxIndexW-1:0] in_ctx;
  logic take;
  logic [PageW-1:0] s1_save_page;
  logic [PageW-1:0] s1_base;
  logic [PageW-1:0] s1_offset;

  // one issue slot per context, so a context at its read limit holds only its own slot
  logic [Contexts-1:0] slot_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  tile_req_t slot_req[Contexts];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PageW-1:0] slot_page[Contexts];
  logic [Contexts-1:0] slot_leave;

  // a live request is taken only while its own context's slot is free, so the lookup stage never waits
  // on another context, and a request of a dead context is flushed from the lookup stage
  assign s1_ctx = s1_req.ctx[CtxIndexW-1:0];
  assign in_ctx = tile_req.ctx[CtxIndexW-1:0];
  assign s1_move = s1_valid && !dead[s1_ctx] && !slot_valid[s1_ctx];
  assign s1_leave = s1_move || s1_flush;
  assign tile_req_ready = rst_n && (!s1_valid || s1_leave) &&
      (dead[in_ctx] || (!slot_valid[in_ctx] && !(s1_valid && (s1_ctx == in_ctx))));
  assign take = tile_req_valid && tile_req_ready;
  assign table_read = take;
  assign table_read_addr = {tile_req.ctx[CtxIndexW-1:0], tile_req.ring_index[RingIndexW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      slot_valid <= '0;
    end else begin
      if (take) begin
        s1_valid <= 1'b1;
      end else if (s1_leave) begin
        s1_valid <= 1'b0;
      end
      for (int c = 0; c < Contexts; c++) begin
        if (s1_move && (s1_ctx == CtxIndexW'(c))) begin
          slot_valid[c] <= 1'b1;
        end else if (slot_leave[c]) begin
          slot_valid[c] <= 1'b0;
        end
      end
    end
  end

  // a restore read takes request tile x max_frames + row of the save area instead of a frame table entry
  assign s1_base = s1_req.restore ? s1_save_page : table_read_entry.page;
  assign s1_offset = s1_req.restore ?
      ((PageW'(s1_req.tile) << FrameShift) | PageW'(s1_req.row[FrameShift-1:0])) : PageW'(s1_req.tile);

  always_ff @(posedge clk) begin
    if (take) begin
      s1_req <= tile_req;
      s1_save_page <= save_page[in_ctx];
    end
    if (s1_move) begin
      slot_req[s1_ctx]  <= s1_req;
      slot_page[s1_ctx] <= s1_base + s1_offset;
    end
  end

  // gap of the frames after the first, per image
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (start_valid && (start_ctx == ctx_t'(c))) begin
          gap_seen[c] <= 1'b0;
        end else if (s1_move && (s1_ctx == CtxIndexW'(c)) && !s1_req.restore && (s1_req.row != '0) &&
                     table_read_entry.gap) begin
          gap_seen[c] <= 1'b1;
        end
      end
    end
  end

  // issue
  tag_entry_t tags[Contexts][TileTagDepth];
  logic [TagPtrW-1:0] tag_head[Contexts];
  logic [TagPtrW-1:0] tag_tail[Contexts];
  logic [TagPtrW:0] tag_count[Contexts];
  logic [1:0] beat_count[Contexts];
  logic [Contexts-1:0] flushing;
  logic [Contexts-1:0] push;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      rd_valid[c] = slot_valid[c] && !dead[c] && (32'(tag_count[c]) < TileTagDepth);
      push[c] = rd_valid[c] && rd_ready[c];
      rd_req[c] = '0;
      rd_req[c].ctx = ctx_t'(c);
      rd_req[c].cls = slot_req[c].restore ? TcRestore : TcTile;
      rd_req[c].addr = {slot_page[c], 8'h00};
      rd_req[c].len = 8'(TileBeats - 1);
      rd_req[c].size = BeatSize;
    end
  end

  // responses, data before flushes
  logic [CtxIndexW-1:0] r_ctx;
  logic forward;
  logic [CtxIndexW-1:0] flush_index;
  logic flush_fifo;
  logic flush_slot;
  logic [CtxIndexW-1:0] flush_slot_index;
  logic [Contexts-1:0] pop;
  tag_entry_t forward_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t flush_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_ctx = r_info.ctx[CtxIndexW-1:0];
  assign forward = r_valid && !r_info.error && !dead[r_ctx] && (tag_count[r_ctx] != '0);
  assign forward_entry = tags[r_ctx][tag_head[r_ctx]];

  always_comb begin
    flush_fifo  = 1'b0;
    flush_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (flushing[c] && (tag_count[c] != '0)) begin
        flush_fifo  = !forward;
        flush_index = CtxIndexW'(c);
      end
    end
  end

  assign flush_entry = tags[flush_index][tag_head[flush_index]];

  always_comb begin
    flush_slot = 1'b0;
    flush_slot_index = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (slot_valid[c] && dead[c]) begin
        flush_slot = !forward && !flush_fifo;
        flush_slot_index = CtxIndexW'(c);
      end
    end
    for (int c = 0; c < Contexts; c++) begin
      slot_leave[c] = push[c] || (flush_slot && (flush_slot_index == CtxIndexW'(c)));
    end
  end

  assign s1_flush = s1_valid && dead[s1_ctx] && !forward && !flush_fifo && !flush_slot;
  logic [Contexts-1:0] tag_empty;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      tag_empty[c] = (tag_count[c] == '0);
    end
  end

  assign r_hold = (|(flushing & ~tag_empty)) || (|(slot_valid & dead)) || (s1_valid && dead[s1_ctx]);

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      pop[c] = (forward && r_info.last && (r_ctx == CtxIndexW'(c))) ||
          (flush_fifo && (flush_index == CtxIndexW'(c)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        tag_head[c]   <= '0;
        tag_tail[c]   <= '0;
        tag_count[c]  <= '0;
        beat_count[c] <= '0;
      end
      flushing <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (push[c]) begin
          tag_tail[c] <= tag_tail[c] + 1'b1;
        end
        if (pop[c]) begin
          tag_head[c] <= tag_head[c] + 1'b1;
        end
        tag_count[c] <= tag_count[c] + (TagPtrW + 1)'(push[c]) - (TagPtrW + 1)'(pop[c]);
        if (kill[c]) begin
          beat_count[c] <= '0;
          flushing[c]   <= 1'b1;
        end else begin
          if (forward && (r_ctx == CtxIndexW'(c))) begin
            beat_count[c] <= r_info.last ? '0 : beat_count[c] + 1'b1;
          end
          if (flushing[c] && ((tag_count[c] == '0) ||
                              ((tag_count[c] == (TagPtrW + 1)'(1)) && pop[c]))) begin
            flushing[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Contexts; c++) begin
      if (push[c]) begin
        tags[c][tag_tail[c]] <= '{
            restore: slot_req[c].restore,
            tag: slot_req[c].tag,
            row: slot_req[c].row
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_rsp_valid <= 1'b0;
    end else begin
      tile_rsp_valid <= forward || flush_fifo || flush_slot || s1_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (forward) begin
      tile_rsp <= '{
          tag: forward_entry.tag,
          row: forward_entry.row,
          beat: beat_count[r_ctx],
          flushed: 1'b0,
          data: r_data
      };
    end else if (flush_fifo) begin
      tile_rsp <= '{
          tag: flush_entry.tag,
          row: flush_entry.row,
          beat: 2'(TileBeats - 1),
          flushed: 1'b1,
          data: '0
      };
    end else if (flush_slot) begin
      tile_rsp <= '{
          tag: slot_req[flush_slot_index].tag,
          row: slot_req[flush_slot_index].row,
          beat: 2'(TileBeats - 1),
          flushed: 1'b1,
          data: '0
      };
    end else if (s1_flush) begin
      tile_rsp <= '{
          tag: s1_req.tag,
          row: s1_req.row,
          beat: 2'(TileBeats - 1),
          flushed: 1'b1,
          data: '0
      };
    end
  end

  // a completion on the output register still belongs to its context
  logic [Contexts-1:0] presented;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        presented[c] <= (forward && (r_ctx == CtxIndexW'(c))) ||
            (flush_fifo && (flush_index == CtxIndexW'(c))) ||
            (flush_slot && (flush_slot_index == CtxIndexW'(c))) ||
            (s1_flush && (s1_ctx == CtxIndexW'(c)));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      busy[c] = (tag_count[c] != '0) || flushing[c] || presented[c] ||
          (s1_valid && (s1_ctx == CtxIndexW'(c))) || slot_valid[c];
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < Contexts; c++) begin : g_tags
    tags_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count[c]) <= TileTagDepth)
    else $error("ysr_dma_tile: tag overflow on context %0d", c);
  end

  // a waiting request keeps its slot and address
  for (genvar c = 0; c < Contexts; c++) begin : g_slots
    logic waited;
    logic [PageW-1:0] waited_page;

    always_ff @(posedge clk) begin
      waited <= rd_valid[c] && !rd_ready[c];
      waited_page <= slot_page[c];
    end

    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited |-> slot_valid[c] && (slot_page[c] == waited_page))
    else $error("ysr_dma_tile: read request of context %0d changed while waiting", c);
  end

  lookup_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && !dead[s1_ctx] |-> s1_move)
  else $error("ysr_dma_tile: lookup stage held by a full slot");

  one_issue_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push))
  else $error("ysr_dma_tile: two tile reads issued in one cycle");

  flush_only_when_dead :
  assert property (@(posedge clk) disable iff (!rst_n) flush_fifo |-> dead[flush_index])
  else $error("ysr_dma_tile: flushed completion for a live context");

  // tile and restore reads of one context never overlap, because their responses may pass each other
  data_of_its_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward |-> forward_entry.restore == (r_info.cls == TcRestore))
  else $error("ysr_dma_tile: read data of another class than the head read");

  data_has_a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && !r_info.error && !dead[r_ctx] |-> tag_count[r_ctx] != '0)
  else $error("ysr_dma_tile: read data without an outstanding read");

  // reads of a killed context, issued or in its slot, complete within 20 cycles, and 18 more for each
  // other context flushing
  localparam int unsigned FlushCycles = 20 + 18 * (Contexts - 1);

  logic [Contexts-1:0][7:0] flush_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_age <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (kill[c]) begin
          flush_age[c] <= 8'd1;
        end else if (tag_count[c] == '0 && !slot_valid[c]) begin
          flush_age[c] <= '0;
        end else if (flush_age[c] != '0 && flush_age[c] != '1) begin
          flush_age[c] <= flush_age[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_flush_checks
    flush_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tag_count[c] != '0 || slot_valid[c]) && flush_age[c] != '0 |-> 32'(flush_age[c]) <= FlushCycles)
    else $error("ysr_dma_tile: reads of killed context %0d not flushed in time", c);
  end

`endif

endmodule
