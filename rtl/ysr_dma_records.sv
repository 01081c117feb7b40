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
  logic [Contexts-1:0] complete_grant;
  logic [BurstCountW-1:0] head_bursts[Contexts];
  logic [BurstCountW+1:0] left[Contexts];
  logic [1:0] arrived[Contexts];
  logic [BurstCountW:0] keep_sum[Contexts];
  logic [BurstCountW:0] take_sum[Contexts];
  logic [Contexts-1:0] answered;
  logic [Contexts-1:0] recheck;
  logic skipped;
  ctx_t skipped_ctx;

  // a discarded burst comes straight from the write grant, so it is counted a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped <= 1'b0;
      skipped_ctx <= '0;
    end else begin
      skipped <= skip_valid;
      skipped_ctx <= skip_ctx;
    end
  end

  // the responses left after the head record are formed before the grant, which then only selects a sum
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      head_bursts[c] = bursts[c][head[c]];
      left[c] = {1'b0, responses[c]} - (BurstCountW + 2)'(head_bursts[c]);
      complete_ready[c] = (count[c] != '0) && closed[c][head[c]] && answered[c] && !recheck[c] && !dead[c] &&
          complete_open[c];
      arrived[c] = 2'(b_valid && (b_ctx == ctx_t'(c)) && !dead[c]) +
          2'(skipped && (skipped_ctx == ctx_t'(c)) && !dead[c]);
      keep_sum[c] = responses[c] + (BurstCountW + 1)'(arrived[c]);
      take_sum[c] = left[c][BurstCountW:0] + (BurstCountW + 1)'(arrived[c]);
    end
  end

  // the response check is registered, because with the arbiter behind it the path misses the clock. A
  // completion or a close of the context in the cycle before can raise the burst count of the head record,
  // so the registered check is ignored for a cycle after either.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered <= '0;
      recheck  <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        answered[c] <= !left[c][BurstCountW+1];
        recheck[c]  <= complete_grant[c] || (close_valid && (close_ctx == CtxIndexW'(c)));
      end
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
          if (complete_grant[c]) begin
            head[c] <= head[c] + 1'b1;
          end
          count[c] <= count[c]
              + (PtrW + 1)'(push_valid && (push_ctx == CtxIndexW'(c)))
              - (PtrW + 1)'(complete_grant[c]);
          responses[c] <= complete_grant[c] ? take_sum[c] : keep_sum[c];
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
    complete_when_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        complete_grant[c] |-> responses[c] >= (BurstCountW + 1)'(head_bursts[c]))
    else $error("ysr_dma_records: record of context %0d completed before its responses", c);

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
