module ysr_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n
);

  logic [1:0] stages;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_n = stages[1];

`ifndef SYNTHESIS
  release_after_two :
  assert property (@(posedge clk) $rose(rst_n) |-> $past(rst_n_async, 2))
  else $error("ysr_sync: reset released early");
`endif

endmodule
