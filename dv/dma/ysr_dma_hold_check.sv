module ysr_dma_hold_check
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter  int unsigned Contexts  = 8,
    // cycles an object may hold its stream beyond StreamHoldMax
    parameter  int unsigned HoldSlack = 3,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                stream_valid,
    input logic                stream_ready,
    input ctx_t                stream_ctx,
    input logic [Contexts-1:0] head_pop,
    input logic [Contexts-1:0] write_full,
    input logic                wr_valid,
    input ctx_t                wr_ctx,
    input logic                wr_discard,
    input logic                data_valid,
    input logic                intake_idle
);

  localparam int unsigned ChargeW = HoldW + 2;
  localparam int unsigned ChargeMax = StreamHoldMax + HoldSlack;

  // stream refused on the account of the object at the intake, counted from the idle cycle before it. A
  // cycle in which the bus may take a request of the stream, or W beats wait behind requests already
  // issued, is the bus's pace, and one in which the object's program retires a buffer is the program's, so
  // neither is counted.
  logic bus_pace;
  logic own_wait;
  logic [ChargeW-1:0] charge;

  assign bus_pace = wr_valid ? (wr_discard || !write_full[wr_ctx[CtxIndexW-1:0]]) : data_valid;
  assign own_wait = stream_valid && !stream_ready && !bus_pace &&
      !head_pop[stream_ctx[CtxIndexW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge <= '0;
    end else if (intake_idle) begin
      charge <= ChargeW'(own_wait);
    end else if (charge != '1) begin
      charge <= charge + ChargeW'(own_wait);
    end
  end

`ifdef FORMAL
  // the bound is proved under the bus of a hold run only
`ifdef HOLD_CHECK
  always_comb begin
    if (rst_n) begin
      stream_hold_bound : assert (32'(charge) <= ChargeMax);
    end
  end
`endif
`else
  stream_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(charge) <= ChargeMax)
  else $error("ysr_dma_hold_check: stream held past the hold limit");
`endif

endmodule
