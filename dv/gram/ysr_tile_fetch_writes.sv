// the tile fetch as the tile buffer sees it: the row fields count only in a cycle that writes
module ysr_tile_fetch_writes
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    localparam ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned RowW = Cfg.tile_pixels * 32,
    localparam int unsigned RowAddrW = $clog2(Cfg.max_frames)
) (
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   cancel,
    input ctx_t                   job_ctx,
    input logic [    JobTagW-1:0] job_tag,
    input logic [      RingW-1:0] ring_base,
    input logic [ RingCountW-1:0] ring_frames,
    input logic [FrameCountW-1:0] frames,
    input logic [ TileCountW-1:0] tiles,

    output logic      tile_req_valid,
    input  logic      tile_req_ready,
    output tile_req_t tile_req,
    input  logic      tile_rsp_valid,
    input  tile_rsp_t tile_rsp,

    output logic [         1:0] write_enable,
    output logic [RowAddrW-1:0] write_row,
    output logic [    RowW-1:0] write_data,
    output logic [         1:0] half_full,
    input  logic [         1:0] half_release,

    output logic [Contexts-1:0] reads_pending,
    output logic [TagCount-1:0] tag_pending
);

  logic                wr_valid;
  logic                wr_half;
  logic [RowAddrW-1:0] wr_row;
  logic [    RowW-1:0] wr_data;

  ysr_tile_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cancel(cancel),
      .job_ctx(job_ctx),
      .job_tag(job_tag),
      .ring_base(ring_base),
      .ring_frames(ring_frames),
      .frames(frames),
      .tiles(tiles),
      .tile_req_valid(tile_req_valid),
      .tile_req_ready(tile_req_ready),
      .tile_req(tile_req),
      .tile_rsp_valid(tile_rsp_valid),
      .tile_rsp(tile_rsp),
      .wr_valid(wr_valid),
      .wr_half(wr_half),
      .wr_row(wr_row),
      .wr_data(wr_data),
      .half_full(half_full),
      .half_release(half_release),
      .reads_pending(reads_pending),
      .tag_pending(tag_pending)
  );

  // write enables per half, address and data of ysr_tile_buffer
  assign write_enable = {wr_valid && wr_half, wr_valid && !wr_half};
  assign write_row = wr_valid ? wr_row : '0;
  assign write_data = wr_valid ? wr_data : '0;

endmodule
