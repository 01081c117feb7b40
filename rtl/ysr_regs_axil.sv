module ysr_regs_axil #(
    parameter type axil_req_t = ysr_pkg::axil_req_t,
    parameter type axil_rsp_t = ysr_pkg::axil_rsp_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // the protection bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t                            axil_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                            axil_rsp,
    output logic                                 wr_valid,
    output logic      [  ysr_pkg::AxilAddrW-1:0] wr_addr,
    output logic      [  ysr_pkg::AxilDataW-1:0] wr_data,
    output logic      [ysr_pkg::AxilDataW/8-1:0] wr_strb,
    input  logic      [                     1:0] wr_resp,
    output logic                                 rd_valid,
    output logic      [  ysr_pkg::AxilAddrW-1:0] rd_addr,
    input  logic                                 rd_done,
    input  logic      [  ysr_pkg::AxilDataW-1:0] rd_data,
    input  logic      [                     1:0] rd_resp
);

  import ysr_pkg::*;

  logic enabled_q;
  logic write_accept;
  logic read_accept;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [AxilDataW-1:0] r_data_q;
  logic [1:0] r_resp_q;

  // readies rise one edge after reset release, so nothing is taken in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= 1'b0;
    end else begin
      enabled_q <= 1'b1;
    end
  end

  // write path: address and data are taken together, one write in flight
  assign write_accept = enabled_q && axil_req.aw_valid && axil_req.w_valid && !wr_valid && !b_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
    end else begin
      wr_valid <= write_accept;
      if (wr_valid) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_resp;
      end else if (axil_req.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      wr_addr <= axil_req.aw_addr;
      wr_data <= axil_req.w_data;
      wr_strb <= axil_req.w_strb;
    end
  end

  // read path: the request is held until the register core answers
  assign read_accept = enabled_q && axil_req.ar_valid && !rd_valid && !r_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid  <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= AxiRespOkay;
      r_data_q  <= '0;
    end else begin
      if (read_accept) begin
        rd_valid <= 1'b1;
      end else if (rd_done) begin
        rd_valid <= 1'b0;
      end
      if (rd_valid && rd_done) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data;
        r_resp_q  <= rd_resp;
      end else if (axil_req.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_accept) begin
      rd_addr <= axil_req.ar_addr;
    end
  end

  // response
  always_comb begin
    axil_rsp = '0;
    axil_rsp.aw_ready = write_accept;
    axil_rsp.w_ready = write_accept;
    axil_rsp.b_valid = b_valid_q;
    axil_rsp.b_resp = b_resp_q;
    axil_rsp.ar_ready = read_accept;
    axil_rsp.r_valid = r_valid_q;
    axil_rsp.r_data = r_data_q;
    axil_rsp.r_resp = r_resp_q;
  end

`ifndef SYNTHESIS
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.b_valid && !axil_req.b_ready |=> axil_rsp.b_valid && $stable(
      axil_rsp.b_resp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.r_valid && !axil_req.r_ready |=> axil_rsp.r_valid && $stable(
      axil_rsp.r_data
  ) && $stable(
      axil_rsp.r_resp
  ));

  write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |=> !wr_valid);

  done_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> rd_valid);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axil_rsp.aw_ready && !axil_rsp.w_ready
    && !axil_rsp.ar_ready && !axil_rsp.b_valid && !axil_rsp.r_valid);
`endif

endmodule
