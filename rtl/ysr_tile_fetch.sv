module ysr_tile_fetch
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type tile_req_t = ysr_pkg::tile_req_t,
    parameter type tile_rsp_t = ysr_pkg::tile_rsp_t,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned RowW = Cfg.tile_pixels * 32,
    localparam int unsigned RowAddrW = $clog2(Cfg.max_frames),
    localparam int unsigned PendingW = RingCountW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   restore,
    input logic                   cancel,
    input ctx_t                   job_ctx,
    input logic [    JobTagW-1:0] job_tag,
    input logic [      RingW-1:0] ring_base,
    input logic [ RingCountW-1:0] ring_frames,
    input logic [FrameCountW-1:0] frames,
    input logic [ TileCountW-1:0] tiles,

    // DMA tile port
    output logic      tile_req_valid,
    input  logic      tile_req_ready,
    output tile_req_t tile_req,
    input  logic      tile_rsp_valid,
    input  tile_rsp_t tile_rsp,

    // tile buffer writes and half status
    output logic                wr_valid,
    output logic                wr_half,
    output logic [RowAddrW-1:0] wr_row,
    output logic [    RowW-1:0] wr_data,
    output logic [         1:0] half_full,
    input  logic [         1:0] half_release,

    output logic [Contexts-1:0] reads_pending,
    output logic [TagCount-1:0] tag_pending
);

  localparam int unsigned BeatW = AxiDataW;
  localparam logic [1:0] LastBeat = 2'(TileBeats - 1);
  localparam logic [RowAddrW-1:0] LastRow = RowAddrW'(Cfg.max_frames - 1);

  // half states: free, filling, full
  logic [            1:0] half_busy_q;
  logic [            1:0] half_full_q;

  // a restore reads save_chunks(frames) rows of 256 bytes, max_frames rows per tile
  logic                   restore_q;
  logic [ SaveChunkW-1:0] chunks_q;
  logic [ SaveChunkW-1:0] issue_chunk_q;
  logic [ SaveChunkW-1:0] recv_chunk_q;
  logic                   issue_row_last;
  logic                   recv_row_last;
  logic                   issue_more;
  logic                   recv_more;

  // request side
  logic                   issuing_q;
  logic [ TileCountW-1:0] tiles_q;
  logic [ TileCountW-1:0] issue_tile_q;
  logic [FrameCountW-1:0] issue_row_q;
  logic [      RingW-1:0] issue_ring_q;
  logic                   issue_half;
  logic                   issue_ok;
  logic                   issue_fire;

  // response side
  logic                   accepting_q;
  logic [ TileCountW-1:0] recv_tile_q;
  logic [FrameCountW-1:0] recv_rows_q;
  logic [      BeatW-1:0] stage_q      [TileBeats-1];
  logic                   rsp_ours;
  logic                   rsp_last;
  logic                   complete_q;

  assign issue_half = issue_tile_q[0];
  assign issue_row_last = restore_q ?
      (RowAddrW'(issue_row_q) == LastRow || issue_chunk_q + 1'b1 == chunks_q) : (issue_row_q + 1'b1 == frames);
  assign recv_row_last = restore_q ?
      (RowAddrW'(recv_rows_q) == LastRow || recv_chunk_q + 1'b1 == chunks_q) : (recv_rows_q + 1'b1 == frames);
  assign issue_more = restore_q ? (issue_chunk_q < chunks_q) : (issue_tile_q < tiles_q);
  assign recv_more = restore_q ? (recv_chunk_q < chunks_q) : (recv_tile_q < tiles_q);
  assign issue_ok = issuing_q && issue_more && (issue_row_q != '0 || !half_busy_q[issue_half]);
  assign tile_req_valid = issue_ok;
  assign issue_fire = tile_req_valid && tile_req_ready;

  always_comb begin
    tile_req = '0;
    tile_req.restore = restore_q;
    tile_req.ctx = job_ctx;
    tile_req.tag = job_tag;
    tile_req.ring_index = issue_ring_q;
    tile_req.row = FrameW'(issue_row_q);
    tile_req.tile = TileW'(issue_tile_q);
  end

  assign rsp_ours = tile_rsp_valid && accepting_q && (tile_rsp.tag == job_tag);
  assign rsp_last = (tile_rsp.beat == LastBeat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      accepting_q <= 1'b0;
      restore_q <= 1'b0;
      chunks_q <= '0;
      issue_chunk_q <= '0;
      recv_chunk_q <= '0;
      tiles_q <= '0;
      issue_tile_q <= '0;
      issue_row_q <= '0;
      issue_ring_q <= '0;
      recv_tile_q <= '0;
      recv_rows_q <= '0;
      half_busy_q <= '0;
      half_full_q <= '0;
    end else if (cancel) begin
      issuing_q   <= 1'b0;
      accepting_q <= 1'b0;
      half_busy_q <= '0;
      half_full_q <= '0;
    end else if (start) begin
      issuing_q <= 1'b1;
      accepting_q <= 1'b1;
      restore_q <= restore;
      chunks_q <= save_chunks(frames);
      issue_chunk_q <= '0;
      recv_chunk_q <= '0;
      tiles_q <= tiles;
      issue_tile_q <= '0;
      issue_row_q <= '0;
      issue_ring_q <= ring_base;
      recv_tile_q <= '0;
      recv_rows_q <= '0;
      half_busy_q <= '0;
      half_full_q <= '0;
    end else begin
      // one row of one frame per request, frames of a tile in order
      if (issue_fire) begin
        if (issue_row_q == '0) begin
          half_busy_q[issue_half] <= 1'b1;
        end
        issue_chunk_q <= issue_chunk_q + 1'b1;
        if (issue_row_last) begin
          issue_row_q  <= '0;
          issue_tile_q <= issue_tile_q + 1'b1;
          issue_ring_q <= ring_base;
        end else begin
          issue_row_q <= issue_row_q + 1'b1;
          issue_ring_q <= (RingCountW'(issue_ring_q) + 1'b1 == ring_frames) ? '0 : issue_ring_q + 1'b1;
        end
      end

      // returns of one tag arrive in request order
      if (rsp_ours && rsp_last) begin
        recv_chunk_q <= recv_chunk_q + 1'b1;
        if (recv_row_last) begin
          recv_rows_q <= '0;
          recv_tile_q <= recv_tile_q + 1'b1;
        end else begin
          recv_rows_q <= recv_rows_q + 1'b1;
        end
      end

      // the half is full once its last row is in the array
      if (complete_q) begin
        half_full_q[wr_half] <= 1'b1;
      end

      for (int h = 0; h < 2; h++) begin
        if (half_release[h]) begin
          half_busy_q[h] <= 1'b0;
          half_full_q[h] <= 1'b0;
        end
      end

      if (!issue_more && !recv_more) begin
        issuing_q <= 1'b0;
      end
    end
  end

  // row staging: three beats are held, the fourth completes the row
  always_ff @(posedge clk) begin
    if (rsp_ours && !rsp_last) begin
      stage_q[tile_rsp.beat] <= tile_rsp.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid   <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      wr_valid   <= rsp_ours && rsp_last && !tile_rsp.flushed && !cancel;
      complete_q <= rsp_ours && rsp_last && recv_row_last && !cancel && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_ours && rsp_last) begin
      wr_half <= recv_tile_q[0];
      wr_row  <= RowAddrW'(tile_rsp.row);
      wr_data <= {tile_rsp.data, stage_q[2], stage_q[1], stage_q[0]};
    end
  end

  assign half_full = half_full_q;

  // issues and returns are counted one cycle after they happen
  logic               issued_q;
  logic [JobTagW-1:0] issued_tag_q;
  ctx_t               issued_ctx_q;
  logic               returned_q;
  logic [JobTagW-1:0] returned_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= 1'b0;
      returned_q <= 1'b0;
    end else begin
      issued_q   <= issue_fire;
      returned_q <= tile_rsp_valid && rsp_last;
    end
  end

  always_ff @(posedge clk) begin
    issued_tag_q   <= job_tag;
    issued_ctx_q   <= job_ctx;
    returned_tag_q <= tile_rsp.tag;
  end

  // outstanding reads per tag, counted down by every return including dropped ones
  logic [PendingW-1:0] pending_q[TagCount];
  ctx_t                tag_ctx_q[TagCount];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TagCount; t++) begin
        pending_q[t] <= '0;
        tag_ctx_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TagCount; t++) begin
        logic up;
        logic down;
        up   = issued_q && (issued_tag_q == JobTagW'(t));
        down = returned_q && (returned_tag_q == JobTagW'(t)) && (pending_q[t] != '0);
        if (up && !down) begin
          pending_q[t] <= pending_q[t] + 1'b1;
        end else if (down && !up) begin
          pending_q[t] <= pending_q[t] - 1'b1;
        end
        if (up) begin
          tag_ctx_q[t] <= issued_ctx_q;
        end
      end
    end
  end

  // A tag shows as pending from the cycle after its issue, as if the count had no delay, so that its frames
  // are never released under a read. It is shown one cycle longer after its last return.
  always_comb begin
    reads_pending = '0;
    for (int t = 0; t < TagCount; t++) begin
      tag_pending[t] = (pending_q[t] != '0);
      if (tag_pending[t]) begin
        reads_pending[tag_ctx_q[t]] = 1'b1;
      end
    end
    if (issued_q) begin
      tag_pending[issued_tag_q]   = 1'b1;
      reads_pending[issued_ctx_q] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_req_valid && !tile_req_ready && !cancel |=> tile_req_valid && $stable(
      tile_req
  ));

  return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) returned_q |-> pending_q[returned_tag_q] != '0);

  tiles_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuing_q && !restore_q && !start && !cancel |-> tiles == tiles_q);

  frames_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuing_q && restore_q && !start && !cancel |-> save_chunks(frames) == chunks_q);

  restore_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_req_valid && restore_q |-> {issue_tile_q, RowAddrW'(issue_row_q)} == (TileCountW + RowAddrW)'(issue_chunk_q));

  beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_rsp_valid |-> 32'(tile_rsp.beat) < TileBeats);

  fill_only_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !half_full_q[wr_half]);
`endif

endmodule
