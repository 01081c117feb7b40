module ysr_top_tb
  import ysr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 irq,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    output logic [          1:0] s_axil_bresp,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    input  logic [AxiDataW-1:0] s_axis_rf_tdata,
    input  logic [ RfUserW-1:0] s_axis_rf_tuser,
    input  logic                s_axis_rf_tlast,
    input  logic                s_axis_rf_tvalid,
    output logic                s_axis_rf_tready,
    output logic               fire_valid,
    input  logic               fire_ready,
    output logic [ CtxW-1:0]   fire_ctx,
    output logic [AngleW-1:0]  fire_angle,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  // the reset synchronizer starts from a random value, so the flops behind it may see no falling reset edge and
  // keep their random state until the first clock edge in reset; assertions wait for two such edges
  logic [1:0] reset_edges = 2'd0;

  initial $assertoff(0);

  always @(posedge clk) begin
    if (!rst_n && reset_edges != 2'd2) begin
      reset_edges <= reset_edges + 2'd1;
      if (reset_edges == 2'd1) begin
        $asserton(0);
      end
    end
  end

  // the top-level tests run the reduced simulation build so that it compiles in minutes; a synthesized
  // netlist has no parameter and keeps the build it was synthesized from
`ifdef YSR_NETLIST
  ysr_top u_top (.*);
`else
  ysr_top #(
      .Cfg(YsrSimCfg)
  ) u_top (.*);
`endif

endmodule
