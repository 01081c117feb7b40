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
`elsif YSR_LAYOUT_BUILD
  ysr_top #(
      .Cfg(YsrLayoutCfg)
  ) u_top (.*);
`else
  ysr_top #(
      .Cfg(YsrSimCfg)
  ) u_top (.*);
`endif

`ifdef YSR_RECORD
  // port record for the replay testbench, which reads exactly these fields in this order
  localparam string RecordFields = {
    "clk rst_n s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb s_axil_wvalid ",
    "s_axil_bready s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_rready s_axis_rf_tdata s_axis_rf_tuser ",
    "s_axis_rf_tlast s_axis_rf_tvalid fire_ready m_axi_awready m_axi_wready m_axi_bid m_axi_bresp m_axi_bvalid ",
    "m_axi_arready m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast m_axi_rvalid | ",
    "irq s_axil_awready s_axil_wready s_axil_bresp s_axil_bvalid s_axil_arready s_axil_rdata s_axil_rresp ",
    "s_axil_rvalid s_axis_rf_tready fire_valid fire_ctx fire_angle m_axi_awid m_axi_awaddr m_axi_awlen ",
    "m_axi_awsize m_axi_awburst m_axi_awcache m_axi_awprot m_axi_awvalid m_axi_wdata m_axi_wstrb m_axi_wlast ",
    "m_axi_wvalid m_axi_bready m_axi_arid m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arcache ",
    "m_axi_arprot m_axi_arvalid m_axi_rready"
  };

  int record_file;
  int record_cycles = 0;
  string record_name;

  initial begin
    if (!$value$plusargs("ysr_record=%s", record_name)) begin
      $fatal(1, "record: no +ysr_record=FILE");
    end
    record_file = $fopen(record_name, "w");
    if (record_file == 0) begin
      $fatal(1, "record: cannot write %s", record_name);
    end
    $fdisplay(record_file, "# %s", RecordFields);
  end

  always @(negedge clk) begin
    $fwrite(record_file, "%h %h %h %h %h %h %h %h %h %h %h %h %h ", clk, rst_n, s_axil_awaddr, s_axil_awprot,
            s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid, s_axil_bready, s_axil_araddr, s_axil_arprot,
            s_axil_arvalid, s_axil_rready);
    $fwrite(record_file, "%h %h %h %h %h ", s_axis_rf_tdata, s_axis_rf_tuser, s_axis_rf_tlast, s_axis_rf_tvalid,
            fire_ready);
    $fwrite(record_file, "%h %h %h %h %h %h %h %h %h %h %h | ", m_axi_awready, m_axi_wready, m_axi_bid,
            m_axi_bresp, m_axi_bvalid, m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast,
            m_axi_rvalid);
    $fwrite(record_file, "%h %h %h %h %h %h %h %h %h %h %h %h %h ", irq, s_axil_awready, s_axil_wready,
            s_axil_bresp, s_axil_bvalid, s_axil_arready, s_axil_rdata, s_axil_rresp, s_axil_rvalid, s_axis_rf_tready,
            fire_valid, fire_ctx, fire_angle);
    $fwrite(record_file, "%h %h %h %h %h %h %h %h ", m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
            m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_awvalid);
    $fwrite(record_file, "%h %h %h %h %h ", m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wvalid, m_axi_bready);
    $fwrite(record_file, "%h %h %h %h %h %h %h %h %h\n", m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
            m_axi_arburst, m_axi_arcache, m_axi_arprot, m_axi_arvalid, m_axi_rready);
    record_cycles <= record_cycles + 1;
  end

  // the replay treats a record without this line as cut short
  final begin
    $fdisplay(record_file, "# end %0d", record_cycles);
    $fclose(record_file);
  end
`endif

endmodule
