module ysr_delay_gen
  import ysr_pkg::*;
  import ysr_delay_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg,
    localparam int unsigned Lanes = Cfg.num_channels,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned Angles = Cfg.max_angles
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      token_valid,
    output logic                                      token_ready,
    input  token_t                                    token,
    input  acq_cfg_t                                  acq_cfg           [Contexts],
    output logic                                      tbl_rd_valid,
    output ctx_t                                      tbl_rd_ctx,
    output logic                                      tbl_rd_is_window,
    output logic         [WindowW-1:0]                tbl_rd_index,
    input  angle_entry_t                              tbl_rd_angle,
    input  logic         [  ApodW-1:0]                tbl_rd_window,
    input  logic                                      pixel_hold,
    output logic                                      rd_valid,
    output slot_t                                     rd_slot,
    output logic         [  Lanes-1:0][ReadAddrW-1:0] rd_even_addr,
    output logic         [  Lanes-1:0][ReadAddrW-1:0] rd_odd_addr,
    output lane_ctl_t    [  Lanes-1:0]                lane_ctl,
    output logic                                      tag_valid,
    output pixel_tag_t                                tag,
    output logic                                      slot_release_valid,
    output slot_t                                     slot_release_slot
);

  // stage of the common pipeline at which each lane step reads its inputs
  localparam int unsigned PrepStage = RecipLatency - 8;
  localparam int unsigned ApodStage = PrepStage + 8;
  localparam int unsigned DelayStage = PrepStage + 9;
  localparam int unsigned CheckStage = DelayStage + 1;
  localparam int unsigned WeightStage = CheckStage + 1;
  localparam int unsigned OutputLatency = WeightStage + 1;
  localparam int unsigned Units = Lanes / StartLanesPerUnit;
  localparam int unsigned TxGroupLanes = 16;
  localparam int unsigned TxGroups = (Lanes + TxGroupLanes - 1) / TxGroupLanes;

  // banks
  bank_cfg_t bank_cfg[2];
  angle_entry_t bank_angle[2][Angles];
  logic [ApodW-1:0] bank_window[2][WindowEntries];
  logic lane_const_write;
  logic lane_const_bank;
  logic [7:0] lane_pitch;
  logic [16:0] lane_dx_pitch;
  start_value_t start_value[Units];
  logic load_start;
  ctx_t load_ctx;
  logic load_bank;
  logic load_busy;
  logic load_done;

  ysr_delay_load #(
      .Contexts(Contexts),
      .Lanes   (Lanes),
      .Angles  (Angles)
  ) u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start      (load_start),
      .load_ctx        (load_ctx),
      .load_bank       (load_bank),
      .load_busy       (load_busy),
      .load_done       (load_done),
      .acq_cfg         (acq_cfg),
      .tbl_rd_valid    (tbl_rd_valid),
      .tbl_rd_ctx      (tbl_rd_ctx),
      .tbl_rd_is_window(tbl_rd_is_window),
      .tbl_rd_index    (tbl_rd_index),
      .tbl_rd_angle    (tbl_rd_angle),
      .tbl_rd_window   (tbl_rd_window),
      .bank_cfg        (bank_cfg),
      .bank_angle      (bank_angle),
      .bank_window     (bank_window),
      .lane_const_write(lane_const_write),
      .lane_const_bank (lane_const_bank),
      .lane_pitch      (lane_pitch),
      .lane_dx_pitch   (lane_dx_pitch),
      .start_value     (start_value)
  );

  // walk sequencer
  logic advance;
  logic step_valid;
  walk_step_t step;
  logic [1:0] bank_in_flight;
  logic start_in_flight;

  ysr_delay_walk #(
      .OutputLatency(OutputLatency),
      .Angles       (Angles)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .token_valid    (token_valid),
      .token_ready    (token_ready),
      .token          (token),
      .pixel_hold     (pixel_hold),
      .bank_cfg       (bank_cfg),
      .bank_angle     (bank_angle),
      .bank_in_flight (bank_in_flight),
      .start_in_flight(start_in_flight),
      .load_start     (load_start),
      .load_ctx       (load_ctx),
      .load_bank      (load_bank),
      .load_busy      (load_busy),
      .load_done      (load_done),
      .advance        (advance),
      .step_valid     (step_valid),
      .step           (step)
  );

  // common pipeline, stage 1 is the sequencer output
  walk_step_t stage[1:OutputLatency];
  logic stage_pixel[1:OutputLatency];
  logic stage_tag[1:OutputLatency];

  assign stage[1] = step;
  assign stage_pixel[1] = step_valid && step.pixel;
  assign stage_tag[1] = step_valid && step.tag;

  for (genvar index = 2; index <= OutputLatency; index++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_pixel[index] <= 1'b0;
        stage_tag[index]   <= 1'b0;
      end else if (advance) begin
        stage_pixel[index] <= stage_pixel[index-1];
        stage_tag[index]   <= stage_tag[index-1];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  always_comb begin
    bank_in_flight  = '0;
    start_in_flight = 1'b0;
    for (int index = 1; index <= CheckStage; index++) begin
      if (stage_pixel[index] || stage_tag[index]) begin
        bank_in_flight[stage[index].bank] = 1'b1;
      end
    end
    for (int index = 1; index <= PrepStage; index++) begin
      if (stage_pixel[index] && stage[index].kind == StepStart) begin
        start_in_flight = 1'b1;
      end
    end
  end

  // shared reciprocal of the pixel depth, one copy per group of lanes
  logic [TxGroups-1:0][GainW-1:0] gain;

  ysr_recip #(
      .DepthW(DepthW),
      .GainW (GainW),
      .Copies(TxGroups)
  ) u_recip (
      .clk   (clk),
      .enable(advance),
      .depth (stage[1].depth),
      .fnum  (bank_cfg[stage[1].bank].fnum),
      .gain  (gain)
  );

  // window table of the pixel entering the weight stage
  logic [ApodW-1:0] window_table[WindowEntries];

  always_ff @(posedge clk) begin
    if (advance) begin
      window_table <= bank_window[stage[CheckStage].bank];
    end
  end

  // lanes
  // transmit delay, one copy per group of lanes, kept apart in synthesis because a single register in front
  // of every lane's delay adder misses the clock in the full design
  (* keep *) logic signed [DelayFullW-1:0] delay_tx[TxGroups];
  logic [ChanCountW-1:0] check_channels;
  logic [SampleCountW-1:0] check_samples;
  logic [15:0] check_demod_step;
  lane_ctl_t [Lanes-1:0] lane_out;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int group = 0; group < TxGroups; group++) begin
        delay_tx[group] <= DelayFullW'(stage[DelayStage-1].tx >>> DelayFracW);
      end
    end
  end

  assign check_channels = bank_cfg[stage[CheckStage].bank].channels;
  assign check_samples = bank_cfg[stage[CheckStage].bank].samples;
  assign check_demod_step = bank_cfg[stage[CheckStage].bank].demod_step;

  logic [Lanes-1:0] start_write;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      start_write[lane] = start_value[lane/StartLanesPerUnit].valid &&
          start_value[lane/StartLanesPerUnit].lane == StartLaneW'(lane % StartLanesPerUnit);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ysr_delay_lane #(
        .Lane(lane)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .advance          (advance),
        .prep_pixel       (stage_pixel[PrepStage]),
        .prep_kind        (stage[PrepStage].kind),
        .prep_from_loop   (stage[PrepStage].from_loop),
        .prep_side_write  (stage[PrepStage].side_write),
        .prep_slot        (stage[PrepStage].slot),
        .prep_bank        (stage[PrepStage].bank),
        .prep_depth_step  (stage[PrepStage].depth_step),
        .prep_lateral_step(stage[PrepStage].lateral_step),
        .apod_offset      (stage[ApodStage].column_offset),
        .apod_bank        (stage[ApodStage].bank),
        .delay_tx         (delay_tx[lane/TxGroupLanes]),
        .delay_gain       (gain[lane/TxGroupLanes]),
        .check_pixel      (stage_pixel[CheckStage]),
        .check_channels   (check_channels),
        .check_samples    (check_samples),
        .check_demod_step (check_demod_step),
        .weight_window    (window_table),
        .start_write      (start_write[lane]),
        .start_slot       (start_value[lane/StartLanesPerUnit].slot),
        .start_range      (start_value[lane/StartLanesPerUnit].range),
        .start_residue    (start_value[lane/StartLanesPerUnit].residue),
        .const_write      (lane_const_write),
        .const_bank       (lane_const_bank),
        .const_pitch      (lane_pitch),
        .const_dx_pitch   (lane_dx_pitch),
        .ctl              (lane_out[lane]),
        .even_addr        (rd_even_addr[lane]),
        .odd_addr         (rd_odd_addr[lane])
    );
  end

  // outputs: a frozen output stage is shown once
  logic fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= 1'b0;
      slot_release_valid <= 1'b0;
    end else begin
      fresh <= advance;
      slot_release_valid <= rd_valid && tag.last_pixel;
    end
  end

  always_ff @(posedge clk) begin
    slot_release_slot <= rd_slot;
  end

  assign tag_valid = fresh && (stage_pixel[OutputLatency] || stage_tag[OutputLatency]);
  assign rd_valid = fresh && stage_pixel[OutputLatency];
  assign rd_slot = stage[OutputLatency].info.slot;
  assign tag = stage[OutputLatency].info;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_ctl[lane] = lane_out[lane];
      lane_ctl[lane].valid = lane_out[lane].valid && rd_valid;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> tag_valid && !tag.idle)
  else $error("read issued without a pixel tag");
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid && tag.idle |-> !rd_valid)
  else $error("idle tag carried a pixel");
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !bank_in_flight[load_bank])
  else $error("bank reloaded while in use");
  assert property (@(posedge clk) disable iff (!rst_n) start_value[0].valid |-> !start_in_flight)
  else $error("start values overwritten while in use");

`ifndef SYNTHESIS
  initial begin
    output_within_budget :
    assert (OutputLatency <= BfPipeMax)
    else $fatal(1, "ysr_delay_gen: output latency %0d above %0d", OutputLatency, BfPipeMax);
  end
`endif

endmodule
