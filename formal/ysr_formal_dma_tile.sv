module ysr_formal_dma_tile
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         tile_req_valid,
    input tile_req_t                                    tile_req,
    input logic                                         start_valid,
    input ctx_t                                         start_ctx,
    input logic         [YsrFormalCfg.num_contexts-1:0] kill_now,
    input frame_entry_t                                 table_read_entry,
    input logic         [                    PageW-1:0] save_page[YsrFormalCfg.num_contexts],
    input logic         [YsrFormalCfg.num_contexts-1:0] rd_ready,
    input logic                                         r_valid,
    input dma_rsp_t                                     r_info,
    input logic         [                 AxiDataW-1:0] r_data
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned CtxIndexW = clog2_min1(Contexts);
  localparam int unsigned RingIndexW = clog2_min1(Cfg.ring_frames);
  localparam int unsigned TableAddrW = CtxIndexW + RingIndexW;
  // one context's reads, issued or waiting in its slot, are all answered within 20 cycles of its kill,
  // and each other context killed while it flushes adds up to 18
  localparam int unsigned FlushBound = 20;
  localparam int unsigned FlushExtra = 18;

  logic [Contexts-1:0] dead;
  logic [Contexts-1:0] kill;
  logic tile_req_ready;
  logic table_read;
  logic [TableAddrW-1:0] table_read_addr;
  logic [Contexts-1:0] rd_valid;
  dma_req_t rd_req[Contexts];
  logic r_hold;
  logic tile_rsp_valid;
  tile_rsp_t tile_rsp;
  logic [Contexts-1:0] gap_seen;
  logic [Contexts-1:0] busy;

  assign kill = kill_now & ~dead;

  ysr_dma_tile #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tile_req_valid(tile_req_valid),
      .tile_req_ready(tile_req_ready),
      .tile_req(tile_req),
      .start_valid(start_valid),
      .start_ctx(start_ctx),
      .dead(dead),
      .kill(kill),
      .save_page(save_page),
      .table_read(table_read),
      .table_read_addr(table_read_addr),
      .table_read_entry(table_read_entry),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_req(rd_req),
      .r_valid(r_valid),
      .r_info(r_info),
      .r_data(r_data),
      .r_hold(r_hold),
      .tile_rsp_valid(tile_rsp_valid),
      .tile_rsp(tile_rsp),
      .gap_seen(gap_seen),
      .busy(busy)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // dead as the engine keeps it, set by a kill; a context is killed at most once in a run of the proof, because
  // clearing dead takes a register write and a new run, far longer than any flush
  logic r_hold_last;
  logic [Contexts-1:0][7:0] age;
  logic [Contexts-1:0] shared;
  logic [Contexts-1:0] flushing_any;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      flushing_any[c] = 1'b0;
      for (int o = 0; o < int'(Contexts); o++) begin
        if (o != c && (dut.flushing[o] || kill[o])) begin
          flushing_any[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead <= '0;
      r_hold_last <= 1'b0;
      age <= '0;
      shared <= '0;
    end else begin
      r_hold_last <= r_hold;
      for (int c = 0; c < int'(Contexts); c++) begin
        if (kill[c]) begin
          dead[c] <= 1'b1;
        end
        if (kill[c]) begin
          age[c] <= 8'd1;
          shared[c] <= flushing_any[c];
        end else if (age[c] != '0 && age[c] != '1) begin
          age[c] <= age[c] + 1'b1;
          shared[c] <= shared[c] || flushing_any[c];
        end
      end
    end
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!tile_req_valid || 32'(tile_req.ctx) < Contexts);
      assume (!start_valid || 32'(start_ctx) < Contexts);
      // read data carries the class of its context's head read, as the engine routes it
      assume (!r_valid || dead[r_info.ctx] || (r_info.cls == (dut.tags[r_info.ctx[CtxIndexW-1:0]][
              dut.tag_head[r_info.ctx[CtxIndexW-1:0]]].restore ? TcRestore : TcTile)));
      // the bus answers only open reads, and sends no new beat the cycle after it was held
      assume (!r_valid || (32'(r_info.ctx) < Contexts && !r_hold_last &&
                           (dut.tag_count[r_info.ctx[CtxIndexW-1:0]] != '0 || dead[r_info.ctx])));
    end
  end

  // proof
  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    always_comb begin
      if (rst_n) begin
        flush_within_bound :
        assert (!dead[c] || age[c] == '0 || (dut.tag_count[c] == '0 && !dut.slot_valid[c]) ||
                32'(age[c]) <= FlushBound + (shared[c] ? FlushExtra * (Contexts - 1) : 0));
        no_read_after_kill : assert (!rd_valid[c] || (rd_req[c].ctx == ctx_t'(c) && !dead[c]));
      end
    end
  end

endmodule
