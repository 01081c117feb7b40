module ysr_dma_filtered_check
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter  int unsigned Contexts  = 8,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input logic                      clk,
    input logic                      rst_n,
    input ctx_t                      filt_ctx,
    input logic                      start_valid,
    input ctx_t                      start_ctx,
    input logic    [FrameCountW-1:0] start_frames,
    input logic                      abort_valid,
    input ctx_t                      abort_ctx,
    input logic    [   Contexts-1:0] kill,
    input logic    [   Contexts-1:0] run_set,
    input logic    [   Contexts-1:0] head_valid,
    input buffer_t                   head          [Contexts],
    input logic    [   Contexts-1:0] head_pop,
    input logic                      wr_valid,
    input logic                      wr_ready,
    input ctx_t                      wr_ctx,
    input logic    [   AxiAddrW-1:0] wr_addr,
    input logic                      wr_discard,
    input logic    [   Contexts-1:0] blocks_dropped,
    input logic                      block_open,
    input logic    [      PageW-1:0] open_page
);

  // frames per block of each context's job
  logic [FrameCountW-1:0] frames[Contexts];
  logic [Contexts-1:0] job_first;

  // pages of the current buffer taken by whole blocks
  logic [CountW-1:0] used[Contexts];

  // block being written, until its last burst leaves or it is cut
  logic live;
  logic [CtxIndexW-1:0] live_ctx;
  logic [CountW-1:0] live_before;

  // bursts of the last block opened, as the write port must see them
  logic port_open;
  ctx_t port_ctx;
  logic [PageW-1:0] port_page;
  logic [FrameCountW-1:0] port_left;

  logic [CtxIndexW-1:0] open_ctx;
  logic [CountW:0] open_end;
  logic burst_taken;
  logic burst_last;

  // an abort frees only the pages of its own job, because a job that has placed no block may follow a job
  // whose buffer is still to be retired
  logic [Contexts-1:0] abort_placed;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      abort_placed[c] = abort_valid && (abort_ctx == ctx_t'(c)) && !job_first[c];
    end
  end

  assign open_ctx = filt_ctx[CtxIndexW-1:0];
  assign open_end = (CountW + 1)'(used[open_ctx]) + (CountW + 1)'(frames[open_ctx]);
  assign burst_taken = wr_valid && wr_ready && !wr_discard;
  assign burst_last = burst_taken && port_open && (port_left == FrameCountW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        frames[c] <= '0;
        used[c]   <= '0;
      end
      job_first <= '0;
      live <= 1'b0;
      live_ctx <= '0;
      live_before <= '0;
      port_open <= 1'b0;
      port_ctx <= '0;
      port_page <= '0;
      port_left <= '0;
    end else begin
      if (block_open) begin
        used[open_ctx] <= open_end[CountW-1:0];
        job_first[open_ctx] <= 1'b0;
        live <= 1'b1;
        live_ctx <= open_ctx;
        live_before <= used[open_ctx];
        port_open <= 1'b1;
        port_ctx <= filt_ctx;
        port_page <= head[open_ctx].page + PageW'(used[open_ctx]);
        port_left <= frames[open_ctx];
      end else if (burst_taken) begin
        port_page <= port_page + 1'b1;
        port_left <= port_left - 1'b1;
        if (burst_last) begin
          port_open <= 1'b0;
          live <= 1'b0;
        end
      end

      // a cut block gives its pages back
      if (live && blocks_dropped[live_ctx] && !block_open) begin
        used[live_ctx] <= live_before;
        live <= 1'b0;
      end

      for (int c = 0; c < Contexts; c++) begin
        if (start_valid && start_ctx == ctx_t'(c)) begin
          frames[c] <= start_frames;
          job_first[c] <= 1'b1;
        end
        if (head_pop[c] || kill[c] || run_set[c] || abort_placed[c]) begin
          used[c] <= '0;
        end
        if ((kill[c] || run_set[c] || abort_placed[c]) &&
            (block_open ? open_ctx == CtxIndexW'(c) : live && live_ctx == CtxIndexW'(c))) begin
          live <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // the placement is proved under any bus, so a hold run leaves it out
`ifndef HOLD_CHECK
  always_comb begin
    if (rst_n) begin
      block_fits_buffer :
      assert (!block_open || (head_valid[open_ctx] && open_end <= (CountW + 1)'(head[open_ctx].count)));
      job_starts_buffer : assert (!block_open || !job_first[open_ctx] || used[open_ctx] == '0);
      block_placed_in_order :
      assert (!block_open || open_page == head[open_ctx].page + PageW'(used[open_ctx]));
      burst_in_place :
      assert (!burst_taken || (port_open && wr_ctx == port_ctx && wr_addr == {port_page, 8'h00}));
      block_before_retire : assert (!(live && head_pop[live_ctx]));
    end
  end
`endif
`else
  block_fits_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_open |-> head_valid[open_ctx] && open_end <= (CountW + 1)'(head[open_ctx].count))
  else $error("ysr_dma_filtered_check: block opened beyond its buffer");

  job_starts_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_open && job_first[open_ctx] |-> used[open_ctx] == '0)
  else $error("ysr_dma_filtered_check: first block of a job not at a buffer start");

  block_placed_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_open |-> open_page == head[open_ctx].page + PageW'(used[open_ctx]))
  else $error("ysr_dma_filtered_check: block not placed behind the blocks of its buffer");

  burst_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_taken |-> port_open && wr_ctx == port_ctx && wr_addr == {port_page, 8'h00})
  else $error("ysr_dma_filtered_check: filtered burst out of place");

  block_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> !head_pop[live_ctx])
  else $error("ysr_dma_filtered_check: buffer retired under a block");
`endif

endmodule
