module ysr_acq_handover_tb #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Slots = Cfg.rf_slots
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic              [Contexts-1:0]                              run,
    input  logic              [Contexts-1:0]                              dead,
    input  logic              [Contexts-1:0]                              run_set,
    input  ysr_pkg::acq_cfg_t [Contexts-1:0]                              acq_cfg,
    input  logic              [Contexts-1:0][      ysr_pkg::WeightW-1:0] weight,
    input  logic              [        23:0]                              quantum,
    input  logic              [Contexts-1:0][   ysr_pkg::RingCountW-1:0] ring_frames,
    input  logic              [        23:0]                              fire_timeout,
    output logic                                                          fire_valid,
    input  logic                                                          fire_ready,
    output ysr_pkg::ctx_t                                                 fire_ctx,
    output ysr_pkg::angle_t                                               fire_angle,
    output logic                                                          issue_valid,
    output ysr_pkg::issue_t                                               issue,
    output logic                                                          token_valid,
    input  logic                                                          token_ready,
    output ysr_pkg::token_t                                               token,
    output logic              [Contexts-1:0]                              sched_busy,
    output logic              [Contexts-1:0]                              ingress_busy
);

  ysr_pkg::fire_grant_t fire;
  logic issue_ready;
  logic [Slots-1:0] slot_release;
  logic [2:0] ring_release_valid;
  ysr_pkg::ring_release_t [2:0] ring_release;

  assign fire_ctx = fire.ctx;
  assign fire_angle = fire.angle;
  assign ring_release_valid = '0;
  assign ring_release = '0;

  ysr_fire_sched #(
      .Cfg(Cfg)
  ) sched (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .dead(dead),
      .run_set(run_set),
      .acq_cfg(acq_cfg),
      .weight(weight),
      .quantum(quantum),
      .ring_frames(ring_frames),
      .counter_clear(1'b0),
      .fire_valid(fire_valid),
      .fire_ready(fire_ready),
      .fire(fire),
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      .ingress_slot_release(slot_release),
      .bf_slot_release_valid(1'b0),
      .bf_slot_release_slot('0),
      .ring_release_valid(ring_release_valid),
      .ring_release(ring_release),
      /* verilator lint_off PINCONNECTEMPTY */
      .served_valid(),
      .served_ctx(),
      .served_pixels(),
      .wait_max(),
      /* verilator lint_on PINCONNECTEMPTY */
      .busy(sched_busy)
  );

  ysr_rf_ingress #(
      .Cfg(Cfg)
  ) ingress (
      .clk(clk),
      .rst_n(rst_n),
      .acq_cfg(acq_cfg),
      .dead(dead),
      .fire_timeout(fire_timeout),
      .s_axis_tdata('0),
      .s_axis_tuser('0),
      .s_axis_tlast(1'b0),
      .s_axis_tvalid(1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_axis_tready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .issue_valid(issue_valid),
      .issue_ready(issue_ready),
      .issue(issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_valid(),
      .wr_slot(),
      .wr_group(),
      .wr_sample(),
      .wr_data(),
      /* verilator lint_on PINCONNECTEMPTY */
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token(token),
      .slot_release(slot_release),
      /* verilator lint_off PINCONNECTEMPTY */
      .discard_count(),
      .lost_count(),
      /* verilator lint_on PINCONNECTEMPTY */
      .busy(ingress_busy)
  );

endmodule
