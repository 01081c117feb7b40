module ysr_formal_rf_ingress
  import ysr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input acq_cfg_t [YsrFormalCfg.num_contexts-1:0] acq_cfg,
    input logic     [YsrFormalCfg.num_contexts-1:0] dead,
    input logic     [                         23:0] fire_timeout,
    input logic     [                 AxiDataW-1:0] s_axis_tdata,
    input logic     [                  RfUserW-1:0] s_axis_tuser,
    input logic                                     s_axis_tlast,
    input logic                                     s_axis_tvalid,
    input logic                                     issue_valid,
    input issue_t                                   issue,
    input logic                                     token_ready,
    input logic                                     bf_release,
    input slot_t                                    bf_release_slot,
    input logic                                     watch_pick
);

  localparam ysr_cfg_t Cfg = YsrFormalCfg;
  localparam int unsigned Contexts = Cfg.num_contexts;
  localparam int unsigned Slots = Cfg.rf_slots;
  localparam int unsigned Groups = Cfg.num_channels / BeatChannels;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  logic s_axis_tready;
  logic issue_ready;
  logic wr_valid;
  slot_t wr_slot;
  logic [GroupW-1:0] wr_group;
  logic [SampleW-1:0] wr_sample;
  logic [AxiDataW-1:0] wr_data;
  logic token_valid;
  token_t token;
  logic [Slots-1:0] slot_release;
  logic [Contexts-1:0][1:0] discard_count;
  logic [Contexts-1:0][1:0] lost_count;
  logic [Contexts-1:0] busy;

  ysr_rf_ingress #(
      .Cfg(Cfg)
  ) dut (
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

  // environment, starting in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  ysr_formal_ingress_check #(
      .IssueAssumed(1'b1)
  ) check (
      .clk(clk),
      .rst_n(rst_n),
      .started(started),
      .acq_cfg(acq_cfg),
      .fire_timeout(fire_timeout),
      .issue_valid(issue_valid),
      .issue(issue),
      .issue_ready(issue_ready),
      .fire_valid(1'b0),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .slot_release(slot_release),
      .bf_release(bf_release),
      .bf_release_slot(bf_release_slot),
      .watch_pick(watch_pick),
      .token_record(dut.token_record),
      .token_valid_flag(dut.token_valid_flag),
      .token_done(dut.token_done),
      .token_full(dut.token_full),
      .token_write(dut.token_write),
      .token_read(dut.token_read),
      .token_count(dut.token_count),
      .full_pending(dut.full_pending),
      .full_pending_token(dut.full_pending_token),
      .entry_state(dut.entry_state),
      .entry_token(dut.entry_token),
      .entry_timer(dut.entry_timer),
      .older(dut.older),
      .starts(dut.starts),
      .chosen(dut.chosen),
      .packet_hit(dut.packet_hit),
      .packet_index(dut.packet_index),
      .packet_final(dut.packet_final),
      .at_ingress(),
      .at_bf()
  );

`ifdef PACKET_TIMEOUT
  // cycles since the last beat, counted at the input port
  logic arrived;
  logic arrived_last;
  logic [7:0] stall;
  logic hit_last;
  slot_t hit_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_last <= 1'b0;
      stall <= '0;
      hit_last <= 1'b0;
      hit_slot <= '0;
    end else begin
      arrived <= s_axis_tvalid && s_axis_tready;
      arrived_last <= arrived;
      stall <= arrived ? '0 : (stall == '1) ? stall : stall + 1'b1;
      hit_last <= dut.packet_hit;
      hit_slot <= dut.packet_slot;
    end
  end

  always_comb begin
    if (rst_n) begin
      stalled_packet_times_out : assert (!dut.packet_hit || 32'(stall) <= 32'(fire_timeout));
      stalled_packet_released :
      assert (!hit_last || arrived_last || dut.packet_hit || slot_release[hit_slot]);
      packet_idle_is_stall : assert (!dut.packet_hit || dut.packet_idle == 24'(stall));
      late_beat_dropped :
      assert (!(arrived && dut.packet_hit && !dut.starts && dut.hit) || 32'(stall) < 32'(fire_timeout));
      timed_out : cover (hit_last && !arrived_last && !dut.packet_hit);
    end
  end
`endif

endmodule
