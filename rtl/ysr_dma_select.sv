module ysr_dma_select
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter  int unsigned Contexts  = 8,
    parameter  int unsigned Sources   = 2,
    parameter  bit          Rotate    = 1'b0,
    localparam int unsigned SourceW   = clog2_min1(Sources),
    localparam int unsigned CtxIndexW = clog2_min1(Contexts)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [  Sources-1:0] valid,
    output logic     [  Sources-1:0] ready,
    input  dma_req_t                 req          [ Sources],
    input  logic     [ Contexts-1:0] eligible,
    input  logic     [ AxiAddrW-1:0] window_base  [Contexts],
    input  logic     [ AxiAddrW-1:0] window_limit [Contexts],
    output logic     [CtxIndexW-1:0] take_ctx,
    output logic                     take_counted,
    output logic                     out_valid,
    input  logic                     out_ready,
    output dma_req_t                 out_req,
    output logic                     out_violation
);

  // contexts with a request and room for it
  logic [Contexts-1:0] request;
  // the arbiter's index output is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Contexts-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_valid;
  logic take;
  logic [SourceW-1:0] source;
  logic window_ready;
  dma_req_t window_req;

  // a discard is dropped after the window stage, so it needs no room
  logic [Sources-1:0] allowed;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      allowed[s] = req[s].discard || eligible[req[s].ctx[CtxIndexW-1:0]];
    end
  end

  // the source of every context is chosen beside the context arbiter, which then only selects one choice:
  // the lowest source, or with Rotate the first one after the context's last source taken
  logic [SourceW-1:0] last_source[Contexts];
  logic [SourceW-1:0] choice[Contexts];
  logic [Contexts-1:0] choice_counted;

  always_comb begin
    logic candidate;
    logic upper_found;
    logic [SourceW-1:0] upper_source;
    for (int c = 0; c < Contexts; c++) begin
      request[c] = 1'b0;
      choice[c] = '0;
      upper_found = 1'b0;
      upper_source = '0;
      for (int s = Sources - 1; s >= 0; s--) begin
        candidate = valid[s] && (req[s].ctx == ctx_t'(c)) && allowed[s];
        if (candidate) begin
          request[c] = 1'b1;
          choice[c]  = SourceW'(s);
        end
        if (candidate && (SourceW'(s) > last_source[c])) begin
          upper_found  = 1'b1;
          upper_source = SourceW'(s);
        end
      end
      if (Rotate && upper_found) begin
        choice[c] = upper_source;
      end
      choice_counted[c] = 1'b1;
      for (int s = 0; s < Sources; s++) begin
        if (choice[c] == SourceW'(s)) begin
          choice_counted[c] = !req[s].discard;
        end
      end
    end
  end

  ysr_rr_arb #(
      .N(Contexts)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (take),
      .grant      (grant),
      .grant_index(take_ctx),
      .grant_valid(grant_valid)
  );

  assign source = choice[take_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        last_source[c] <= SourceW'(Sources - 1);
      end
    end else if (Rotate && take) begin
      last_source[take_ctx] <= source;
    end
  end

  assign take = grant_valid && window_ready;
  assign take_counted = take && choice_counted[take_ctx];

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      ready[s] = take && (source == SourceW'(s));
    end
  end

  // a select by comparison, because the source count need not be a power of two
  always_comb begin
    window_req = '0;
    for (int s = 0; s < Sources; s++) begin
      if (source == SourceW'(s)) begin
        window_req = req[s];
      end
    end
    window_req.source = SourceFieldW'(source);
  end

  ysr_dma_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (grant_valid),
      .in_ready     (window_ready),
      .in_req       (window_req),
      .base         (window_base[take_ctx]),
      .limit        (window_limit[take_ctx]),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_req      (out_req),
      .out_violation(out_violation)
  );

`ifndef SYNTHESIS
  take_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> eligible[take_ctx] || window_req.discard)
  else $error("ysr_dma_select: request taken for a context without room");

  take_has_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> valid[source] && (req[source].ctx == ctx_t'(take_ctx)) && allowed[source])
  else $error("ysr_dma_select: granted context has no request");
`endif

endmodule
