module ysr_formal_dma_window
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input dma_req_t                in_req,
    input logic     [AxiAddrW-1:0] base,
    input logic     [AxiAddrW-1:0] limit,
    input logic                    out_ready,
    input logic                    watch_pick
);

  localparam int unsigned SeqW = 4;
  localparam int unsigned WideW = AxiAddrW + 2;

  logic in_ready;
  logic out_valid;
  dma_req_t out_req;
  logic out_violation;

  ysr_dma_window dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_req(in_req),
      .base(base),
      .limit(limit),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_req(out_req),
      .out_violation(out_violation)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // one request picked at random, with the window it was checked against
  logic accept;
  logic emit;
  logic [SeqW-1:0] accepted;
  logic [SeqW-1:0] emitted;
  logic watching;
  logic [SeqW-1:0] watch_seq;
  dma_req_t watch_req;
  logic watch_outside;
  logic [WideW-1:0] in_end;
  logic in_outside;

  assign accept = in_valid && in_ready;
  assign emit = out_valid && out_ready;
  assign in_end = WideW'(in_req.addr) + (WideW'(in_req.len) + WideW'(1)) * (WideW'(1) << in_req.size);
  assign in_outside = in_req.addr < base || in_end > WideW'(limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      emitted <= '0;
      watching <= 1'b0;
      watch_seq <= '0;
      watch_req <= '0;
      watch_outside <= 1'b0;
    end else begin
      accepted <= accepted + SeqW'(accept);
      emitted  <= emitted + SeqW'(emit);
      if (accept && watch_pick && !watching) begin
        watching <= 1'b1;
        watch_seq <= accepted;
        watch_req <= in_req;
        watch_outside <= in_outside;
      end else if (watching && emit && emitted == watch_seq) begin
        watching <= 1'b0;
      end
    end
  end

  logic stage_outside;

  assign stage_outside = dut.stage_req.addr < dut.stage_base ||
      dut.stage_end > {1'b0, dut.stage_limit};

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // proof
  always_comb begin
    if (rst_n) begin
      request_kept : assert (!(watching && emit && emitted == watch_seq) || out_req == watch_req);
      outside_flagged :
      assert (!(watching && emit && emitted == watch_seq) || out_violation == watch_outside);
      stage_end_matches :
      assert (!dut.stage_valid || WideW'(dut.stage_end) == WideW'(dut.stage_req.addr) +
              (WideW'(dut.stage_req.len) + WideW'(1)) * (WideW'(1) << dut.stage_req.size));
      output_flag_matches :
      assert (!out_valid || out_violation == (out_req.addr < dut.proof_base ||
                                              dut.proof_end > WideW'(dut.proof_limit)));
      requests_counted :
      assert (SeqW'(accepted - emitted) == SeqW'(dut.stage_valid) + SeqW'(out_valid));
      followed_in_pipeline :
      assert (!watching ||
              (watch_seq == emitted && out_valid && out_req == watch_req &&
               out_violation == watch_outside) ||
              (watch_seq == SeqW'(emitted + 1'b1) && dut.stage_valid && out_valid &&
               dut.stage_req == watch_req && stage_outside == watch_outside) ||
              (watch_seq == emitted && !out_valid && dut.stage_valid && dut.stage_req == watch_req &&
               stage_outside == watch_outside));
    end
  end

endmodule
