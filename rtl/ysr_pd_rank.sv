module ysr_pd_rank
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Frames = Cfg.max_frames,
    localparam int unsigned IndexW = FrameW,
    localparam int unsigned ListW = $clog2(Frames)
) (
    input logic clk,
    input logic rst_n,

    input  logic                   start,
    input  logic                   cancel,
    input  logic [FrameCountW-1:0] frames,
    input  logic [FrameCountW-1:0] lo,
    input  logic [FrameCountW-1:0] hi,
    output logic                   done,

    // store diagonal port
    output logic              diag_valid,
    output logic [IndexW-1:0] diag_index,
    input  logic [ Fp32W-1:0] diag,

    // selected columns, any order, and pairs of them
    output logic [FrameCountW-1:0] selected,
    output logic [     FrameW-1:0] pairs,
    input  logic [     FrameW-1:0] lookup_pair,
    output logic [     IndexW-1:0] column_a,
    output logic [     IndexW-1:0] column_b,
    output logic                   column_a_valid,
    output logic                   column_b_valid,

    // rank-to-column table for the cutoff unit
    input  logic [IndexW-1:0] rank_lookup [3],
    output logic [IndexW-1:0] rank_column [3],

    // selection again at chosen cutoffs, in the same column order as at fixed ones
    input  logic                   reselect_start,
    input  logic [FrameCountW-1:0] reselect_lo,
    input  logic [FrameCountW-1:0] reselect_hi,
    output logic                   reselect_done
);

  localparam int unsigned Group = 16;
  localparam int unsigned GroupW = $clog2(Group);
  localparam int unsigned ScanDrain = GramReadLatency + 2;

  typedef enum logic [2:0] {
    RankIdle,
    RankLoad,
    RankScan,
    RankDrain,
    RankSelect,
    RankReselect,
    RankReselectDrain
  } state_e;

  state_e                   state_q;
  logic   [FrameCountW-1:0] sel_lo_q;
  logic   [FrameCountW-1:0] sel_hi_q;
  logic   [FrameCountW-1:0] group_base_q;
  logic   [FrameCountW-1:0] step_q;
  logic   [FrameCountW-1:0] count_q;

  // candidates of the current group
  logic   [      Fp32W-1:0] cand_key_q   [            Group];
  logic   [FrameCountW-1:0] cand_rank_q  [            Group];

  // diagonal reads in flight
  logic                     read_valid   [GramReadLatency+1];
  logic                     read_scan    [GramReadLatency+1];
  logic   [FrameCountW-1:0] read_index   [GramReadLatency+1];

  // order-preserving key of an FP32 value, zeros of both signs and subnormals equal
  function automatic logic [Fp32W-1:0] order_key(logic [Fp32W-1:0] value);
    if (value[30:23] == 8'd0) begin
      return 32'h8000_0000;
    end
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  assign diag_valid = (state_q == RankLoad) || (state_q == RankScan);
  assign diag_index = (state_q == RankLoad) ? IndexW'(group_base_q + step_q) : IndexW'(step_q);

  assign read_valid[0] = diag_valid;
  assign read_scan[0] = (state_q == RankScan);
  assign read_index[0] = step_q;

  for (genvar k = 1; k <= GramReadLatency; k++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid[k] <= 1'b0;
      end else begin
        read_valid[k] <= read_valid[k-1] && !cancel;
      end
    end
    always_ff @(posedge clk) begin
      read_scan[k]  <= read_scan[k-1];
      read_index[k] <= read_index[k-1];
    end
  end

  // compare one scanned value against every candidate
  logic                   scan_valid_q;
  logic [      Fp32W-1:0] scan_key_q;
  logic [FrameCountW-1:0] scan_index_q;
  logic [      Group-1:0] greater_q;
  logic                   greater_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
      greater_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= read_valid[GramReadLatency] && read_scan[GramReadLatency] && !cancel;
      greater_valid_q <= scan_valid_q && !cancel;
    end
  end

  always_ff @(posedge clk) begin
    scan_key_q   <= order_key(diag);
    scan_index_q <= read_index[GramReadLatency];
    for (int c = 0; c < Group; c++) begin
      logic [FrameCountW-1:0] cand_index;
      cand_index = group_base_q + FrameCountW'(c);
      greater_q[c] <= (scan_key_q > cand_key_q[c]) ||
          ((scan_key_q == cand_key_q[c]) && (scan_index_q < cand_index));
    end
    if (read_valid[GramReadLatency] && !read_scan[GramReadLatency]) begin
      cand_key_q[GroupW'(read_index[GramReadLatency])] <= order_key(diag);
    end
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RankIdle;
      group_base_q <= '0;
      step_q <= '0;
      done <= 1'b0;
      reselect_done <= 1'b0;
      for (int c = 0; c < Group; c++) begin
        cand_rank_q[c] <= '0;
      end
    end else begin
      done <= 1'b0;
      reselect_done <= 1'b0;
      if (greater_valid_q) begin
        for (int c = 0; c < Group; c++) begin
          cand_rank_q[c] <= cand_rank_q[c] + FrameCountW'(greater_q[c]);
        end
      end

      if (cancel) begin
        state_q <= RankIdle;
      end else begin
        unique case (state_q)
          RankIdle: begin
            if (start) begin
              group_base_q <= '0;
              step_q <= '0;
              state_q <= RankLoad;
            end else if (reselect_start) begin
              step_q  <= '0;
              state_q <= RankReselect;
            end
          end
          RankReselect: begin
            if (step_q + 1'b1 == frames) begin
              step_q  <= '0;
              state_q <= RankReselectDrain;
            end else begin
              step_q <= step_q + 1'b1;
            end
          end
          RankReselectDrain: begin
            reselect_done <= 1'b1;
            state_q <= RankIdle;
          end
          RankLoad: begin
            if (step_q == FrameCountW'(Group - 1)) begin
              step_q <= '0;
              for (int c = 0; c < Group; c++) begin
                cand_rank_q[c] <= '0;
              end
              state_q <= RankScan;
            end else begin
              step_q <= step_q + 1'b1;
            end
          end
          RankScan: begin
            if (step_q + 1'b1 == frames) begin
              step_q  <= '0;
              state_q <= RankDrain;
            end else begin
              step_q <= step_q + 1'b1;
            end
          end
          RankDrain: begin
            if (step_q == FrameCountW'(ScanDrain)) begin
              step_q  <= '0;
              state_q <= RankSelect;
            end else begin
              step_q <= step_q + 1'b1;
            end
          end
          RankSelect: begin
            if (step_q == FrameCountW'(Group - 1)) begin
              step_q <= '0;
              if (group_base_q + FrameCountW'(Group) < frames) begin
                group_base_q <= group_base_q + FrameCountW'(Group);
                state_q <= RankLoad;
              end else begin
                done <= 1'b1;
                state_q <= RankIdle;
              end
            end else begin
              step_q <= step_q + 1'b1;
            end
          end
          default: state_q <= RankIdle;
        endcase
      end
    end
  end

  // append the selected candidates, one per cycle
  logic [     IndexW-1:0] column_q     [Frames];
  logic [      ListW-1:0] list_a;
  logic [      ListW-1:0] list_b;
  logic [FrameCountW-1:0] select_index;
  logic [FrameCountW-1:0] select_rank;
  logic                   select_take;

  assign select_index = group_base_q + step_q;
  assign select_rank = cand_rank_q[GroupW'(step_q)];
  assign select_take = (state_q == RankSelect) && (select_index < frames) &&
      (select_rank >= lo) && (select_rank < hi) && !cancel;

  // rank of every column and column of every rank, written as the ranks are known
  logic [     IndexW-1:0] rank_of_q    [Frames];
  logic [     IndexW-1:0] column_of_q  [Frames];

  always_ff @(posedge clk) begin
    if ((state_q == RankSelect) && (select_index < frames)) begin
      rank_of_q[ListW'(select_index)]  <= IndexW'(select_rank);
      column_of_q[ListW'(select_rank)] <= IndexW'(select_index);
    end
  end

  for (genvar port = 0; port < 3; port++) begin : g_lookup
    assign rank_column[port] = column_of_q[ListW'(rank_lookup[port])];
  end

  // reselection reads one stored rank per cycle and appends a cycle later
  logic                   again_valid_q;
  logic [     IndexW-1:0] again_index_q;
  logic [     IndexW-1:0] again_rank_q;
  logic                   again_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      again_valid_q <= 1'b0;
      sel_lo_q <= '0;
      sel_hi_q <= '0;
    end else begin
      again_valid_q <= (state_q == RankReselect) && !cancel;
      if (reselect_start && state_q == RankIdle) begin
        sel_lo_q <= reselect_lo;
        sel_hi_q <= reselect_hi;
      end
    end
  end

  always_ff @(posedge clk) begin
    again_index_q <= IndexW'(step_q);
    again_rank_q  <= rank_of_q[ListW'(step_q)];
  end

  assign again_take = again_valid_q && (FrameCountW'(again_rank_q) >= sel_lo_q) &&
      (FrameCountW'(again_rank_q) < sel_hi_q) && !cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if ((start || reselect_start) && state_q == RankIdle) begin
      count_q <= '0;
    end else if (select_take || again_take) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (select_take) begin
      column_q[ListW'(count_q)] <= IndexW'(select_index);
    end else if (again_take) begin
      column_q[ListW'(count_q)] <= again_index_q;
    end
  end

  // an empty selection still makes one pass with zero coefficients
  assign selected = count_q;
  assign pairs = (count_q == '0) ? FrameW'(1) : FrameW'((count_q + 1'b1) >> 1);

  logic [FrameCountW-1:0] index_a;
  logic [FrameCountW-1:0] index_b;

  assign index_a = {lookup_pair, 1'b0};
  assign index_b = {lookup_pair, 1'b1};
  assign list_a = ListW'(index_a);
  assign list_b = ListW'(index_b);
  assign column_a_valid = (index_a < count_q);
  assign column_b_valid = (index_b < count_q);

  // A slot past the selection names column 0, because the store reads both columns of every projection
  // request and the list entries past the count may never have been written.
  assign column_a = column_a_valid ? column_q[list_a] : '0;
  assign column_b = column_b_valid ? column_q[list_b] : '0;

`ifndef SYNTHESIS
  reselect_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reselect_start |-> state_q == RankIdle && !start);

  rank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == RankSelect && select_index < frames) |-> select_rank < frames);
`endif

endmodule
