module ysr_dma_records
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter int unsigned Contexts = 8,
    parameter int unsigned Depth = 4,
    parameter type record_t = logic,
    parameter int unsigned FlagW = 1,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned PtrW = clog2_min1(Depth)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic    [   Contexts-1:0] dead,
    input  logic    [   Contexts-1:0] kill,
    input  logic                      push_valid,
    input  logic    [  CtxIndexW-1:0] push_ctx,
    input  record_t                   push_record,
    input  logic                      push_closed,
    output logic    [       PtrW-1:0] push_slot,
    output logic    [   Contexts-1:0] room,
    output logic    [         PtrW:0] count         [Contexts],
    input  logic                      close_valid,
    input  logic    [  CtxIndexW-1:0] close_ctx,
    input  logic    [       PtrW-1:0] close_slot,
    input  logic    [BurstCountW-1:0] close_bursts,
    input  logic                      flag_valid,
    input  logic    [  CtxIndexW-1:0] flag_ctx,
    input  logic    [       PtrW-1:0] flag_slot,
    input  logic    [      FlagW-1:0] flag_set,
    input  logic                      b_valid,
    input  ctx_t                      b_ctx,
    input  logic                      skip_valid,
    input  ctx_t                      skip_ctx,
    input  logic    [   Contexts-1:0] complete_open,
    output logic                      complete_valid,
    output logic    [  CtxIndexW-1:0] complete_index,
    output record_t                   done,
    output logic    [      FlagW-1:0] done_flags
);

  record_t records[Contexts][Depth];
  logic closed[Contexts][Depth];
  logic [BurstCountW-1:0] bursts[Contexts][Depth];
  logic [FlagW-1:0] flags[Contexts][Depth];
  logic [PtrW-1:0] head[Contexts];
  logic [PtrW-1:0] tail[Contexts];
  logic [BurstCountW:0] responses[Contexts];

  assign push_slot = tail[push_ctx];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      room[c] = 32'(count[c]) < Depth;
    end
  end

  // completion in response order
  logic [Contexts-1:0] complete_ready;
  // the arbiter's index output is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Contexts-1:0] complete_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BurstCountW-1:0] done_bursts;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      complete_ready[c] = (count[c] != '0) && closed[c][head[c]] &&
          (responses[c] >= (BurstCountW + 1)'(bursts[c][head[c]])) && !dead[c] && complete_open[c];
    end
  end

  ysr_rr_arb #(
      .N(Contexts)
  ) u_complete_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (complete_ready),
      .advance    (complete_valid),
      .grant      (complete_grant),
      .grant_index(complete_index),
      .grant_valid(complete_valid)
  );

  assign done = records[complete_index][head[complete_index]];
  assign done_flags = flags[complete_index][head[complete_index]];
  assign done_bursts = bursts[complete_index][head[complete_index]];

  // pointers and response counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        head[c] <= '0;
        tail[c] <= '0;
        count[c] <= '0;
        responses[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (kill[c]) begin
          head[c] <= '0;
          tail[c] <= '0;
          count[c] <= '0;
          responses[c] <= '0;
        end else begin
          if (push_valid && (push_ctx == CtxIndexW'(c))) begin
            tail[c] <= tail[c] + 1'b1;
          end
          if (complete_valid && (complete_index == CtxIndexW'(c))) begin
            head[c] <= head[c] + 1'b1;
          end
          count[c] <= count[c]
              + (PtrW + 1)'(push_valid && (push_ctx == CtxIndexW'(c)))
              - (PtrW + 1)'(complete_valid && (complete_index == CtxIndexW'(c)));
          responses[c] <= responses[c]
              + (BurstCountW + 1)'(b_valid && (b_ctx == ctx_t'(c)) && !dead[c])
              + (BurstCountW + 1)'(skip_valid && (skip_ctx == ctx_t'(c)) && !dead[c])
              - ((complete_valid && (complete_index == CtxIndexW'(c))) ?
                 (BurstCountW + 1)'(done_bursts) : '0);
        end
      end
    end
  end

  // record storage
  always_ff @(posedge clk) begin
    if (push_valid) begin
      records[push_ctx][tail[push_ctx]] <= push_record;
      closed[push_ctx][tail[push_ctx]]  <= push_closed;
      bursts[push_ctx][tail[push_ctx]]  <= '0;
      flags[push_ctx][tail[push_ctx]]   <= '0;
    end
    if (flag_valid) begin
      flags[flag_ctx][flag_slot] <= flags[flag_ctx][flag_slot] | flag_set;
    end
    if (close_valid) begin
      closed[close_ctx][close_slot] <= 1'b1;
      bursts[close_ctx][close_slot] <= close_bursts;
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < Contexts; c++) begin : g_records
    records_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[c]) <= Depth)
    else $error("ysr_dma_records: record overflow on context %0d", c);

    push_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid && (push_ctx == CtxIndexW'(c)) && !kill[c] |-> room[c])
    else $error("ysr_dma_records: record pushed into a full queue on context %0d", c);
  end
`endif

endmodule
