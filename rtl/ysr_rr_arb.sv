module ysr_rr_arb #(
    parameter int unsigned N = 8,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [N-1:0]      request,
    input  logic              advance,
    output logic [N-1:0]      grant,
    output logic [IndexW-1:0] grant_index,
    output logic              grant_valid
);

  // requesters at or above the pointer win over those below it
  logic [IndexW-1:0] pointer;
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_request;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      upper_mask[index] = (index >= 32'(pointer));
    end
  end

  assign upper_request = request & upper_mask;

  always_comb begin
    grant_index = '0;
    grant_valid = 1'b0;
    for (int index = int'(N) - 1; index >= 0; index--) begin
      if (request[index]) begin
        grant_index = IndexW'(index);
        grant_valid = 1'b1;
      end
    end
    for (int index = int'(N) - 1; index >= 0; index--) begin
      if (upper_request[index]) begin
        grant_index = IndexW'(index);
      end
    end
  end

  always_comb begin
    grant = '0;
    if (grant_valid) begin
      grant[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (32'(grant_index) == N - 1) ? '0 : grant_index + 1'b1;
    end
  end

`ifndef SYNTHESIS
  one_hot_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ysr_rr_arb: grant not one-hot");

  grant_is_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("ysr_rr_arb: grant without request");
`endif

endmodule
