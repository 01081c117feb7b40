module ysr_dma_window
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  dma_req_t                in_req,
    input  logic     [AxiAddrW-1:0] base,
    input  logic     [AxiAddrW-1:0] limit,
    output logic                    out_valid,
    input  logic                    out_ready,
    output dma_req_t                out_req,
    output logic                    out_violation
);

  logic stage_valid;
  logic stage_ready;
  dma_req_t stage_req;
  logic [AxiAddrW:0] stage_end;
  logic [AxiAddrW-1:0] stage_base;
  logic [AxiAddrW-1:0] stage_limit;
  logic [BytesW-1:0] stage_bytes;

  // the end address is formed behind the stage register, because the request select leaves no time for it
  assign stage_bytes = BytesW'((BytesW'(stage_req.len) + 1'b1) << stage_req.size);
  assign stage_end = {1'b0, stage_req.addr} + (AxiAddrW + 1)'(stage_bytes);
  assign stage_ready = !out_valid || out_ready;
  assign in_ready = rst_n && (!stage_valid || stage_ready);

  // request and window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else if (in_valid && in_ready) begin
      stage_valid <= 1'b1;
    end else if (stage_ready) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      stage_req   <= in_req;
      stage_base  <= base;
      stage_limit <= limit;
    end
  end

  // range compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (stage_ready) begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_ready && stage_valid) begin
      out_req <= stage_req;
      out_violation <= (stage_req.addr < stage_base) || (stage_end > {1'b0, stage_limit});
    end
  end

`ifndef SYNTHESIS
  hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ))
  else $error("ysr_dma_window: request changed while waiting");

  // window each request was compared against, kept beside the output register
  logic [AxiAddrW-1:0] checked_base;
  logic [AxiAddrW-1:0] checked_limit;
  logic [AxiAddrW+1:0] checked_end;

  always_ff @(posedge clk) begin
    if (stage_ready && stage_valid) begin
      checked_base  <= stage_base;
      checked_limit <= stage_limit;
    end
  end

  assign checked_end = (AxiAddrW + 2)'(out_req.addr) +
      ((AxiAddrW + 2)'(out_req.len) + 1'b1) * ((AxiAddrW + 2)'(1) << out_req.size);

  request_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_violation |-> out_req.addr >= checked_base &&
      checked_end <= (AxiAddrW + 2)'(checked_limit))
  else $error("ysr_dma_window: request outside its window passed unflagged");
`endif

`ifdef FORMAL
  logic [AxiAddrW-1:0] proof_base;
  logic [AxiAddrW-1:0] proof_limit;
  logic [AxiAddrW+1:0] proof_end;

  always_ff @(posedge clk) begin
    if (stage_ready && stage_valid) begin
      proof_base  <= stage_base;
      proof_limit <= stage_limit;
    end
  end

  assign proof_end = (AxiAddrW + 2)'(out_req.addr) +
      ((AxiAddrW + 2)'(out_req.len) + 1'b1) * ((AxiAddrW + 2)'(1) << out_req.size);

  always_comb begin
    if (rst_n) begin
      request_inside_window_proof :
      assert (!(out_valid && !out_violation) ||
              (out_req.addr >= proof_base && proof_end <= (AxiAddrW + 2)'(proof_limit)));
    end
  end
`endif

endmodule
