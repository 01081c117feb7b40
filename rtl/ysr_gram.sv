module ysr_gram
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type tile_req_t = ysr_pkg::tile_req_t,
    parameter type tile_rsp_t = ysr_pkg::tile_rsp_t,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Pixels = Cfg.tile_pixels,
    localparam int unsigned RowW = Pixels * 32,
    localparam int unsigned RowAddrW = $clog2(Cfg.max_frames)
) (
    input logic clk,
    input logic rst_n,

    // job and phase control
    input  logic                         start,
    input  gram_mode_e                   mode,
    input  logic                         cancel,
    input  ctx_t                         job_ctx,
    input  logic       [    JobTagW-1:0] job_tag,
    input  logic       [      RingW-1:0] ring_base,
    input  logic       [ RingCountW-1:0] ring_frames,
    input  logic       [FrameCountW-1:0] frames,
    input  logic       [ TileCountW-1:0] tiles,
    input  logic       [     FrameW-1:0] pairs,
    input  logic                         reconstruct,
    input  logic       [FrameCountW-1:0] columns,
    input  logic                         proj_hold,
    output logic                         done,
    output logic                         tile_done,

    // DMA tile port
    output logic                     tile_req_valid,
    input  logic                     tile_req_ready,
    output tile_req_t                tile_req,
    input  logic                     tile_rsp_valid,
    input  tile_rsp_t                tile_rsp,
    output logic      [Contexts-1:0] reads_pending,
    output logic      [TagCount-1:0] tag_pending,

    // store Gram port
    output logic                     g_rd_valid,
    output logic        [FrameW-1:0] g_rd_row,
    output logic        [FrameW-1:0] g_rd_col,
    input  gram_entry_t              g_rd_data [2],
    output logic                     g_wr_valid,
    output logic        [FrameW-1:0] g_wr_row,
    output logic        [FrameW-1:0] g_wr_col,
    output logic        [       1:0] g_wr_mask,
    output gram_entry_t              g_wr_data [2],

    // coefficient supply
    output logic               coef_req_valid,
    output logic  [FrameW-1:0] coef_req_pair,
    output logic  [FrameW-1:0] coef_req_row,
    input  coef_t              coef          [2],

    // reconstruction operands
    output logic               recon_req_valid,
    output logic               recon_req_first,
    output logic  [FrameW-1:0] recon_req_row,
    output logic  [FrameW-1:0] recon_req_column,
    input  coef_t              coef_row        [Pixels],
    input  iq16_t              vector          [     2],
    input  logic               recon_pass_ready,
    input  logic               recon_tile_ready,

    // projection results, one bank per pass
    output logic                   proj_valid,
    output logic                   proj_first_pass,
    output logic                   proj_last_pass,
    output logic                   proj_last_tile,
    output logic      [FrameW-1:0] proj_pair,
    output proj_acc_t              proj_acc       [2][Pixels],
    input  logic                   proj_bank_free,

    // reconstructed frame pairs in the same accumulators
    output logic              recon_valid,
    output logic [FrameW-1:0] recon_row,
    output logic              recon_last_tile,

    // save image read back in restore mode
    output logic                restore_valid,
    input  logic                restore_ready,
    output logic [AxiDataW-1:0] restore_data
);

  localparam int unsigned MacSumLatency = 12;
  localparam int unsigned MacAccLatency = 6;
  localparam int unsigned StoreReadTap = 1 + MacSumLatency - GramReadLatency;
  localparam int unsigned SumTap = 1 + MacSumLatency;
  localparam int unsigned TileReadTap = CoefLatency - 1;
  localparam int unsigned AccTap = CoefLatency + MacAccLatency;
  localparam int unsigned PipeDepth = (SumTap > AccTap) ? SumTap : AccTap;
  localparam int unsigned MinTileCycles = 16;
  localparam int unsigned PeriodW = $clog2(MinTileCycles + 1);
  localparam int unsigned PassTimerW = $clog2(ReconPassMin + 1);

  typedef struct packed {
    logic valid;
    logic recon;
    logic [FrameW-1:0] outer;
    logic [FrameW-1:0] inner;
    logic mask_low;
    logic first_tile;
    logic first;
    logic last;
    logic first_pass;
    logic last_pass;
    logic last_tile;
  } side_t;

  typedef enum logic [3:0] {
    StIdle,
    StWait,
    StLoadHeld0,
    StLoadHeld1,
    StStream,
    StTail,
    StReconWait,
    StRecon,
    StRestore,
    StDrain
  } state_e;

  state_e                       state_q;
  gram_mode_e                   mode_q;
  logic       [ TileCountW-1:0] tile_q;
  logic       [FrameCountW-1:0] outer_q;
  logic       [FrameCountW-1:0] inner_q;
  logic       [    PeriodW-1:0] period_q;
  logic       [            1:0] credits_q;
  logic                         recon_q;
  logic       [ PassTimerW-1:0] pass_timer_q;
  logic                         last_column;
  logic                         pass_start_ok;
  logic                         proj_pass_start;
  logic       [            1:0] half_full;
  logic       [            1:0] half_release;
  logic                         half;
  logic                         last_inner;
  logic                         outer_has_pair;
  logic                         pass_credit;
  side_t                        issue;
  side_t                        pipe            [PipeDepth+1];
  logic                         pipe_busy;
  logic                         rmw_valid;
  logic                         reads_behind;
  logic                         held_load       [          2];

  // restore read-out: one buffer row per 256-byte chunk, four beats each
  localparam logic [RowAddrW-1:0] LastRow = RowAddrW'(Cfg.max_frames - 1);

  logic       [ SaveChunkW-1:0] chunks_q;
  logic       [ SaveChunkW-1:0] chunk_q;
  logic       [   RowAddrW-1:0] chunk_row;
  logic       [            1:0] beat_q;
  logic                         loaded_q;
  logic                         chunk_read;
  logic                         beat_taken;
  logic                         last_chunk;
  logic                         half_end;

  assign half = tile_q[0];
  assign last_inner = (inner_q + 1'b1 == frames);
  assign outer_has_pair = (outer_q + 1'b1 < frames);
  assign pass_credit = (inner_q != '0) || (credits_q != '0);
  assign last_column = (inner_q + 1'b1 >= columns);
  assign pass_start_ok = (pass_timer_q == PassTimerW'(ReconPassMin)) && recon_pass_ready &&
      ((outer_q != '0) || recon_tile_ready);

  // issue record of this cycle
  always_comb begin
    issue = '0;
    issue.outer = FrameW'(outer_q);
    issue.inner = FrameW'(inner_q);
    issue.mask_low = outer_has_pair && (inner_q != outer_q);
    issue.first_tile = (tile_q == '0);
    issue.first = (inner_q == '0);
    issue.last = last_inner;
    issue.first_pass = (outer_q == '0);
    issue.last_pass = (outer_q + 1'b1 == FrameCountW'(pairs));
    issue.last_tile = (tile_q + 1'b1 == tiles);
    if (state_q == StStream) begin
      issue.valid = (mode_q == ModeGram) || pass_credit;
    end

    // a reconstruction pass covers frames t and t + 1, one selected column per cycle
    if (state_q == StRecon) begin
      issue.valid = (inner_q != '0) || pass_start_ok;
      issue.recon = 1'b1;
      issue.mask_low = 1'b0;
      issue.last = last_column;
      issue.first_pass = 1'b0;
      issue.last_pass = (outer_q + FrameCountW'(2) >= frames);
    end
  end

  assign proj_pass_start = issue.valid && issue.first && !issue.recon && (mode_q == ModeProject);

  always_comb begin
    pipe_busy = 1'b0;
    reads_behind = 1'b0;
    for (int k = 1; k <= PipeDepth; k++) begin
      pipe_busy |= pipe[k].valid;
      if (k < TileReadTap) begin
        reads_behind |= pipe[k].valid;
      end
    end
  end

  assign chunk_row = RowAddrW'(chunk_q);
  assign last_chunk = (chunk_q + 1'b1 == chunks_q);
  assign half_end = (chunk_row == LastRow) || last_chunk;
  assign beat_taken = restore_valid && restore_ready;

  // the buffer output holds a row until the next read of its half, so the beats are taken from it directly
  assign chunk_read = (state_q == StRestore) &&
      (!loaded_q || (beat_taken && beat_q == 2'(TileBeats - 1) && !half_end));

  assign held_load[0] = (state_q == StLoadHeld0);
  assign held_load[1] = (state_q == StLoadHeld1) && outer_has_pair;

  // sequencing of one tile: Gram loads two held rows and streams the rest, projection streams
  // every frame once per pair of selected columns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      mode_q <= ModeGram;
      tile_q <= '0;
      outer_q <= '0;
      inner_q <= '0;
      period_q <= '0;
      credits_q <= '0;
      recon_q <= 1'b0;
      pass_timer_q <= '0;
      done <= 1'b0;
      tile_done <= 1'b0;
      half_release <= '0;
      chunks_q <= '0;
      chunk_q <= '0;
      beat_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      done <= 1'b0;
      tile_done <= 1'b0;
      half_release <= '0;

      if (period_q != PeriodW'(MinTileCycles)) begin
        period_q <= period_q + 1'b1;
      end

      if (proj_bank_free && !proj_pass_start) begin
        credits_q <= credits_q + 1'b1;
      end else if (!proj_bank_free && proj_pass_start) begin
        credits_q <= credits_q - 1'b1;
      end

      if (issue.valid && issue.recon && issue.first) begin
        pass_timer_q <= PassTimerW'(1);
      end else if (pass_timer_q != PassTimerW'(ReconPassMin)) begin
        pass_timer_q <= pass_timer_q + 1'b1;
      end

      if (cancel) begin
        state_q  <= StIdle;
        loaded_q <= 1'b0;
      end else if (start) begin
        state_q <= StWait;
        mode_q <= mode;
        chunks_q <= save_chunks(frames);
        chunk_q <= '0;
        beat_q <= '0;
        loaded_q <= 1'b0;
        recon_q <= reconstruct && (mode == ModeProject);
        tile_q <= '0;
        credits_q <= 2'd2;
        pass_timer_q <= PassTimerW'(ReconPassMin);
        period_q <= PeriodW'(MinTileCycles);
      end else begin
        unique case (state_q)
          StIdle: ;
          StWait: begin
            // the first projection tile is fetched while the cutoffs are chosen, and held until they are
            if (mode_q == ModeRestore) begin
              if (half_full[half]) begin
                state_q <= StRestore;
              end
            end else if (half_full[half] &&
                         (mode_q == ModeProject ? !proj_hold : period_q == PeriodW'(MinTileCycles))) begin
              outer_q  <= '0;
              inner_q  <= '0;
              period_q <= '0;
              state_q  <= (mode_q == ModeGram) ? StLoadHeld0 : StStream;
            end
          end
          StLoadHeld0: state_q <= StLoadHeld1;
          StLoadHeld1: begin
            inner_q <= outer_q;
            state_q <= StStream;
          end
          StStream: begin
            if (issue.valid) begin
              inner_q <= inner_q + 1'b1;
              if (last_inner) begin
                if (mode_q == ModeGram && outer_q + FrameCountW'(2) < frames) begin
                  outer_q <= outer_q + FrameCountW'(2);
                  state_q <= StLoadHeld0;
                end else if (mode_q == ModeProject && !issue.last_pass) begin
                  outer_q <= outer_q + 1'b1;
                  inner_q <= '0;
                end else begin
                  state_q <= StTail;
                end
              end
            end
          end
          StTail: begin
            // the projection reads the tile a few cycles behind its coefficient requests
            if (mode_q == ModeGram || !reads_behind) begin
              half_release[half] <= 1'b1;
              if (recon_q) begin
                outer_q <= '0;
                inner_q <= '0;
                state_q <= StReconWait;
              end else begin
                tile_done <= 1'b1;
                tile_q <= tile_q + 1'b1;
                state_q <= (tile_q + 1'b1 == tiles) ? StDrain : StWait;
              end
            end
          end
          // the last projection pass writes its coefficients before the first column is read
          StReconWait: begin
            if (!pipe_busy) begin
              state_q <= StRecon;
            end
          end
          StRecon: begin
            if (issue.valid) begin
              inner_q <= inner_q + 1'b1;
              if (last_column) begin
                inner_q <= '0;
                if (issue.last_pass) begin
                  tile_done <= 1'b1;
                  tile_q <= tile_q + 1'b1;
                  state_q <= (tile_q + 1'b1 == tiles) ? StDrain : StWait;
                end else begin
                  outer_q <= outer_q + FrameCountW'(2);
                end
              end
            end
          end
          StRestore: begin
            if (chunk_read) begin
              loaded_q <= 1'b1;
            end
            if (beat_taken) begin
              beat_q <= beat_q + 1'b1;
              if (beat_q == 2'(TileBeats - 1)) begin
                chunk_q <= chunk_q + 1'b1;
                if (last_chunk) begin
                  done <= 1'b1;
                  loaded_q <= 1'b0;
                  state_q <= StIdle;
                end else if (half_end) begin
                  half_release[half] <= 1'b1;
                  tile_q <= tile_q + 1'b1;
                  loaded_q <= 1'b0;
                  state_q <= StWait;
                end
              end
            end
          end
          StDrain: begin
            if (!pipe_busy && !rmw_valid) begin
              done <= 1'b1;
              state_q <= StIdle;
            end
          end
          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // side pipeline
  assign pipe[0] = issue;
  for (genvar k = 1; k <= PipeDepth; k++) begin : g_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pipe[k] <= '0;
      end else if (cancel) begin
        pipe[k] <= '0;
      end else begin
        pipe[k] <= pipe[k-1];
      end
    end
  end

  // tile fetch and buffer
  logic                wr_valid;
  logic                wr_half;
  logic [RowAddrW-1:0] wr_row;
  logic [    RowW-1:0] wr_data;
  logic                rd_valid;
  logic [RowAddrW-1:0] rd_row;
  logic [    RowW-1:0] rd_data;

  ysr_tile_fetch #(
      .Cfg(Cfg),
      .tile_req_t(tile_req_t),
      .tile_rsp_t(tile_rsp_t)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .restore(mode == ModeRestore),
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

  always_comb begin
    if (mode_q == ModeRestore) begin
      rd_valid = chunk_read;
      rd_row   = loaded_q ? chunk_row + 1'b1 : chunk_row;
    end else if (mode_q == ModeGram) begin
      rd_valid = pipe[0].valid || held_load[0] || held_load[1];
      rd_row   = RowAddrW'(pipe[0].inner);
      if (held_load[0]) begin
        rd_row = RowAddrW'(outer_q);
      end else if (held_load[1]) begin
        rd_row = RowAddrW'(outer_q + 1'b1);
      end
    end else begin
      rd_valid = pipe[TileReadTap].valid && !pipe[TileReadTap].recon;
      rd_row   = RowAddrW'(pipe[TileReadTap].inner);
    end
  end

  ysr_tile_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_half(wr_half),
      .wr_row(wr_row),
      .wr_data(wr_data),
      .rd_valid(rd_valid),
      .rd_half(half),
      .rd_row(rd_row),
      .rd_data(rd_data)
  );

  // restore beats
  logic [TileBeats*AxiDataW-1:0] restore_row;

  assign restore_row = (TileBeats * AxiDataW)'(rd_data);
  assign restore_valid = (state_q == StRestore) && loaded_q;
  assign restore_data = restore_row[AxiDataW*beat_q+:AxiDataW];

  // held rows for Gram mode; row i+1 past the last frame is zero
  iq16_t row[Pixels];
  iq16_t held_q[2][Pixels];
  logic held_capture_q[2];
  logic held_zero_q;

  for (genvar p = 0; p < Pixels; p++) begin : g_row
    assign row[p] = rd_data[32*p+:32];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_capture_q[0] <= 1'b0;
      held_capture_q[1] <= 1'b0;
      held_zero_q <= 1'b0;
    end else begin
      held_capture_q[0] <= held_load[0];
      held_capture_q[1] <= held_load[1];
      held_zero_q <= (state_q == StLoadHeld1) && !outer_has_pair;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Pixels; p++) begin
      if (held_capture_q[0]) begin
        held_q[0][p] <= row[p];
      end
      if (held_capture_q[1]) begin
        held_q[1][p] <= row[p];
      end else if (held_zero_q) begin
        held_q[1][p] <= '0;
      end
    end
  end

  // MAC array
  logic                    mac_valid;
  gram_mode_e              mac_mode;
  logic                    mac_first;
  logic                    sum_valid;
  logic signed [GramW-1:0] sum_re    [2];
  logic signed [GramW-1:0] sum_im    [2];

  assign mac_valid = (mode_q == ModeGram) ? pipe[1].valid : pipe[CoefLatency].valid;
  assign mac_first = pipe[CoefLatency].first;
  assign mac_mode  = pipe[CoefLatency].recon ? ModeReconstruct : mode_q;

  ysr_mac_array #(
      .Cfg(Cfg)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mac_valid),
      .mode(mac_mode),
      .in_first(mac_first),
      .row(row),
      .held(held_q),
      .coef(coef),
      .coef_row(coef_row),
      .vector(vector),
      .sum_valid(sum_valid),
      .sum_re(sum_re),
      .sum_im(sum_im),
      .acc(proj_acc)
  );

  // Gram read-modify-write: the first tile writes, later tiles add
  // each tap reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  side_t store_side;
  side_t sum_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign store_side = pipe[StoreReadTap];
  assign sum_side   = pipe[SumTap];

  assign g_rd_valid = (mode_q == ModeGram) && store_side.valid && !store_side.first_tile;
  assign g_rd_row   = store_side.outer;
  assign g_rd_col   = store_side.inner;

  // the 48-bit add is split at the middle bit over two stages, with the carry of the low half registered,
  // because the root sum of the adder tree and the store read data miss the clock through one 48-bit carry
  // chain. An entry is written RmwWindow cycles after its read. Consecutive entries of a stream differ and a
  // tile takes at least MinTileCycles, so no read of the same entry comes before that write.
  localparam int unsigned RmwLowW = GramW / 2;
  localparam int unsigned RmwHighW = GramW - RmwLowW;
  localparam int unsigned RmwWindow = SumTap + 2 - StoreReadTap;

  if (GramReadLatency > MacSumLatency || RmwWindow >= MinTileCycles) begin : g_rmw_unsupported
    $error("ysr_gram: store read latency %0d leaves no room for the read-modify-write", GramReadLatency);
  end

  logic [  FrameW-1:0] rmw_row;
  logic [  FrameW-1:0] rmw_col;
  logic                rmw_mask_low;
  logic [ RmwLowW-1:0] rmw_low_re   [2];
  logic [ RmwLowW-1:0] rmw_low_im   [2];
  logic                rmw_carry_re [2];
  logic                rmw_carry_im [2];
  logic [RmwHighW-1:0] rmw_store_re [2];
  logic [RmwHighW-1:0] rmw_store_im [2];
  logic [RmwHighW-1:0] rmw_sum_re   [2];
  logic [RmwHighW-1:0] rmw_sum_im   [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid  <= 1'b0;
      g_wr_valid <= 1'b0;
    end else begin
      rmw_valid  <= (mode_q == ModeGram) && sum_side.valid && !cancel;
      g_wr_valid <= rmw_valid && !cancel;
    end
  end

  // low half, with the store's high half taken as zero in the first tile
  always_ff @(posedge clk) begin
    rmw_row      <= sum_side.outer;
    rmw_col      <= sum_side.inner;
    rmw_mask_low <= sum_side.mask_low;
    for (int s = 0; s < 2; s++) begin
      rmw_sum_re[s] <= sum_re[s][GramW-1:RmwLowW];
      rmw_sum_im[s] <= sum_im[s][GramW-1:RmwLowW];
      if (sum_side.first_tile) begin
        {rmw_carry_re[s], rmw_low_re[s]} <= {1'b0, sum_re[s][RmwLowW-1:0]};
        {rmw_carry_im[s], rmw_low_im[s]} <= {1'b0, sum_im[s][RmwLowW-1:0]};
        rmw_store_re[s] <= '0;
        rmw_store_im[s] <= '0;
      end else begin
        {rmw_carry_re[s], rmw_low_re[s]} <=
            (RmwLowW + 1)'(g_rd_data[s].re[RmwLowW-1:0]) + (RmwLowW + 1)'(sum_re[s][RmwLowW-1:0]);
        {rmw_carry_im[s], rmw_low_im[s]} <=
            (RmwLowW + 1)'(g_rd_data[s].im[RmwLowW-1:0]) + (RmwLowW + 1)'(sum_im[s][RmwLowW-1:0]);
        rmw_store_re[s] <= g_rd_data[s].re[GramW-1:RmwLowW];
        rmw_store_im[s] <= g_rd_data[s].im[GramW-1:RmwLowW];
      end
    end
  end

  // high half
  always_ff @(posedge clk) begin
    g_wr_row  <= rmw_row;
    g_wr_col  <= rmw_col;
    g_wr_mask <= {rmw_mask_low, 1'b1};
    for (int s = 0; s < 2; s++) begin
      g_wr_data[s].re <= {rmw_store_re[s] + rmw_sum_re[s] + RmwHighW'(rmw_carry_re[s]), rmw_low_re[s]};
      g_wr_data[s].im <= {rmw_store_im[s] + rmw_sum_im[s] + RmwHighW'(rmw_carry_im[s]), rmw_low_im[s]};
    end
  end

  // coefficient requests lead the tile reads
  assign coef_req_valid = (mode_q == ModeProject) && issue.valid && !issue.recon;
  assign coef_req_pair  = issue.outer;
  assign coef_req_row   = issue.inner;

  assign recon_req_valid  = issue.valid && issue.recon;
  assign recon_req_first  = issue.first;
  assign recon_req_row    = issue.outer;
  assign recon_req_column = issue.inner;

  // a pass hands its accumulators over when its last frame is in
  /* verilator lint_off UNUSEDSIGNAL */
  side_t acc_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign acc_side = pipe[AccTap];
  assign proj_valid = (mode_q == ModeProject) && acc_side.valid && acc_side.last && !acc_side.recon;
  assign proj_first_pass = acc_side.first_pass;
  assign proj_last_pass = acc_side.last_pass;
  assign proj_last_tile = acc_side.last_tile;
  assign proj_pair = acc_side.outer;

  assign recon_valid = acc_side.valid && acc_side.last && acc_side.recon;
  assign recon_row = acc_side.outer;
  assign recon_last_tile = acc_side.last_tile;

`ifndef SYNTHESIS
  mode_supported :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> mode inside {ModeGram, ModeProject, ModeRestore});

  restore_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_valid && !restore_ready && !cancel |=> restore_valid && $stable(restore_data));

  restore_reads_full_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mode_q == ModeRestore && rd_valid) |-> half_full[half]);

  restore_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && mode_q == ModeRestore |-> $past(beat_taken && last_chunk && beat_q == 2'(TileBeats - 1)));

  sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mode_q == ModeGram && sum_side.valid) |-> sum_valid);

  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= 2'd2);

  recon_only_in_projection :
  assert property (@(posedge clk) disable iff (!rst_n) recon_req_valid |-> mode_q == ModeProject && recon_q);

  recon_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_req_valid && recon_req_first |-> pass_timer_q == PassTimerW'(ReconPassMin));

  pass_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coef_req_valid && issue.first) |-> credits_q != '0);

  compute_reads_full_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == StStream && issue.valid) |-> half_full[half]);

  gram_upper_triangle :
  assert property (@(posedge clk) disable iff (!rst_n) g_wr_valid |-> g_wr_col >= g_wr_row);

  // reads and writes pass the same store stages, so a read must come after the write of the same entry
  rmw_read_beside_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      g_wr_valid && g_rd_valid |-> {g_wr_row, g_wr_col} != {g_rd_row, g_rd_col});

  for (genvar k = 1; k < RmwWindow; k++) begin : g_rmw_order
    rmw_read_before_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_wr_valid && $past(g_rd_valid, k) |-> {g_wr_row, g_wr_col} != $past({g_rd_row, g_rd_col}, k));
  end
`endif

endmodule
