module ysr_formal_dma_dead #(
    parameter int unsigned Contexts = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [Contexts-1:0] run,
    input  logic [Contexts-1:0] kill,
    input  logic [Contexts-1:0] clear_dead,
    input  logic [Contexts-1:0] busy,
    output logic [Contexts-1:0] run_last,
    output logic [Contexts-1:0] dead
);

  // dead as the context table keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last <= '0;
      dead <= '0;
    end else begin
      run_last <= run;
      for (int c = 0; c < int'(Contexts); c++) begin
        if (kill[c]) begin
          dead[c] <= 1'b1;
        end else if (clear_dead[c] && !run[c] && !busy[c]) begin
          dead[c] <= 1'b0;
        end
      end
    end
  end

endmodule
