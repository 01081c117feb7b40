module ysr_rf_ingress_tb #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned Channels = Cfg.num_channels,
    localparam int unsigned Groups = Channels / ysr_pkg::BeatChannels,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned HalfDepth = Cfg.num_samples / 2,
    localparam int unsigned HalfAddrW = (HalfDepth > 1) ? $clog2(HalfDepth) : 1
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  ysr_pkg::acq_cfg_t [         Contexts-1:0]                acq_cfg,
    input  logic              [         Contexts-1:0]                dead,
    input  logic              [                 23:0]                fire_timeout,
    input  logic              [ysr_pkg::AxiDataW-1:0]                s_axis_tdata,
    input  logic              [ ysr_pkg::RfUserW-1:0]                s_axis_tuser,
    input  logic                                                     s_axis_tlast,
    input  logic                                                     s_axis_tvalid,
    output logic                                                     s_axis_tready,
    input  logic                                                     issue_valid,
    output logic                                                     issue_ready,
    input  ysr_pkg::issue_t                                          issue,
    output logic                                                     wr_valid,
    output ysr_pkg::slot_t                                           wr_slot,
    output logic              [           GroupW-1:0]                wr_group,
    output logic              [ ysr_pkg::SampleW-1:0]                wr_sample,
    output logic                                                     token_valid,
    input  logic                                                     token_ready,
    output ysr_pkg::token_t                                          token,
    output logic              [            Slots-1:0]                slot_release,
    output logic              [         Contexts-1:0][          1:0] discard_count,
    output logic              [         Contexts-1:0][          1:0] lost_count,
    output logic              [         Contexts-1:0]                busy,
    input  logic                                                     rd_valid,
    input  ysr_pkg::slot_t                                           rd_slot,
    input  logic              [         Channels-1:0][HalfAddrW-1:0] rd_even_addr,
    input  logic              [         Channels-1:0][HalfAddrW-1:0] rd_odd_addr,
    output ysr_pkg::iq16_t    [         Channels-1:0]                rd_even,
    output ysr_pkg::iq16_t    [         Channels-1:0]                rd_odd
);

  logic [ysr_pkg::AxiDataW-1:0] wr_data;

  ysr_rf_ingress #(
      .Cfg(Cfg)
  ) ingress (
      .clk(clk),
      .rst_n(rst_n),
      .acq_cfg(acq_cfg),
      .dead(dead),
      .fire_timeout(fire_timeout),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      .wr_valid(wr_valid),
      .wr_slot(wr_slot),
      .wr_group(wr_group),
      .wr_sample(wr_sample),
      .wr_data(wr_data),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .slot_release(slot_release),
      .discard_count(discard_count),
      .lost_count(lost_count),
      .busy(busy)
  );

  ysr_rf_store #(
      .Cfg(Cfg)
  ) store (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_slot(wr_slot),
      .wr_group(wr_group),
      .wr_sample(wr_sample),
      .wr_data(wr_data),
      .rd_valid(rd_valid),
      .rd_slot(rd_slot),
      .rd_even_addr(rd_even_addr),
      .rd_odd_addr(rd_odd_addr),
      .rd_even(rd_even),
      .rd_odd(rd_odd)
  );

endmodule
