module ysr_regs #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type axil_req_t = ysr_pkg::axil_req_t,
    parameter type axil_rsp_t = ysr_pkg::axil_rsp_t,
    parameter int unsigned BusyPorts = 4,
    parameter int unsigned KillPorts = 2,
    localparam int unsigned NumCtx = Cfg.num_contexts
) (
    input logic clk,
    input logic rst_n,
    input axil_req_t axil_req,
    output axil_rsp_t axil_rsp,
    output logic irq,
    // context control
    output logic [NumCtx-1:0] run,
    output logic [NumCtx-1:0] dead,
    output logic [NumCtx-1:0] active,
    output logic [NumCtx-1:0] run_set,
    output logic [NumCtx-1:0] run_clear,
    output logic [NumCtx-1:0] wake,
    input logic [BusyPorts-1:0][NumCtx-1:0] unit_busy,
    input logic [KillPorts-1:0] kill_valid,
    input ysr_pkg::ctx_t kill_ctx[KillPorts],
    input ysr_pkg::event_e kill_event[KillPorts],
    // acquisition settings
    output ysr_pkg::acq_cfg_t acq_cfg[NumCtx],
    output logic [ysr_pkg::WeightW-1:0] weight_acq[NumCtx],
    output logic [ysr_pkg::WeightW-1:0] weight_svd[NumCtx],
    output logic [23:0] quantum,
    output logic [23:0] fire_timeout,
    // DMA settings
    output logic [31:0] ring_cmdptr[NumCtx],
    output logic [31:0] image_cmdptr[NumCtx],
    output logic [31:0] filter_cmdptr[NumCtx],
    output logic [31:0] window_base[NumCtx],
    output logic [31:0] window_limit[NumCtx],
    output logic [4:0] bus_reads[NumCtx],
    output logic [4:0] bus_writes[NumCtx],
    output logic [ysr_pkg::RingCountW-1:0] ring_frames[NumCtx],
    input logic [31:0] dma_ring_cmdptr[NumCtx],
    input logic [31:0] dma_image_cmdptr[NumCtx],
    input logic [31:0] dma_filter_cmdptr[NumCtx],
    // SVD settings and results
    output logic [ysr_pkg::FrameCountW-1:0] svd_frames[NumCtx],
    output logic [ysr_pkg::FrameCountW-1:0] svd_hop[NumCtx],
    output logic [ysr_pkg::FrameCountW-1:0] svd_cut_lo[NumCtx],
    output logic [ysr_pkg::FrameCountW-1:0] svd_cut_hi[NumCtx],
    output logic [31:0] jacobi_threshold[NumCtx],
    output logic [31:0] jacobi_tolerance[NumCtx],
    output logic [4:0] jacobi_sweeps[NumCtx],
    output ysr_pkg::filter_cfg_t filter_cfg[NumCtx],
    output ysr_svd_pkg::adapt_cfg_t adapt_cfg[NumCtx],
    input logic [NumCtx-1:0] cutoff_chosen_valid,
    input logic [ysr_pkg::FrameCountW-1:0] cutoff_chosen_lo,
    input logic [ysr_pkg::FrameCountW-1:0] cutoff_chosen_hi,
    input logic jacobi_done_valid,
    input ysr_pkg::ctx_t jacobi_done_ctx,
    input logic [4:0] jacobi_done_sweeps,
    input logic [31:0] jacobi_done_offdiag,
    // preemption
    output logic preempt_enable,
    output logic [23:0] preempt_slack,
    output logic [NumCtx-1:0] preemptible,
    output logic [31:0] save_base[NumCtx],
    input logic [NumCtx-1:0] suspended,
    input logic [NumCtx-1:0] job_suspended,
    input logic [NumCtx-1:0] job_resumed,
    input logic [NumCtx-1:0] save_cut_count,
    // counters and causes
    input logic [NumCtx-1:0][ysr_regs_pkg::CountPulses-1:0] count_inc,
    output logic counter_clear_pulse,
    input logic served_valid,
    input ysr_pkg::ctx_t served_ctx,
    input logic [ysr_pkg::PixelCountW-1:0] served_pixels,
    input logic [31:0] group_wait_max[NumCtx],
    input logic bf_busy_inc,
    input logic svd_busy_inc,
    input logic [NumCtx-1:0][ysr_regs_pkg::CauseW-1:0] cause_set,
    input logic [NumCtx-1:0] irq_record_skipped,
    // table port
    input logic tbl_rd_valid,
    input ysr_pkg::ctx_t tbl_rd_ctx,
    input logic tbl_rd_is_window,
    input logic [ysr_pkg::WindowW-1:0] tbl_rd_index,
    output ysr_pkg::angle_entry_t tbl_rd_angle,
    output logic [ysr_pkg::ApodW-1:0] tbl_rd_window
);

  import ysr_pkg::*;
  import ysr_regmap_pkg::*;
  import ysr_regs_pkg::*;

  localparam int unsigned CtxSpanW = $clog2(32'(CtxStride));
  localparam int unsigned CtxIndexW = clog2_min1(NumCtx);

  localparam logic [31:0] BuildWord = {
    10'd0, 5'(Cfg.rot_lanes), 5'(Cfg.max_angles), 8'(Cfg.num_channels), 4'(Cfg.num_contexts)
  };

  // front end
  logic                 wr_valid;
  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilDataW-1:0] wr_data;
  logic [          3:0] wr_strb;
  logic [          1:0] wr_resp;
  logic                 rd_valid;
  logic [AxilAddrW-1:0] rd_addr;
  logic                 rd_done;
  logic [AxilDataW-1:0] rd_data;
  logic [          1:0] rd_resp;

  ysr_regs_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk     (clk),
      .rst_n   (rst_n),
      .axil_req(axil_req),
      .axil_rsp(axil_rsp),
      .wr_valid(wr_valid),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .wr_strb (wr_strb),
      .wr_resp (wr_resp),
      .rd_valid(rd_valid),
      .rd_addr (rd_addr),
      .rd_done (rd_done),
      .rd_data (rd_data),
      .rd_resp (rd_resp)
  );

  // address decode
  typedef enum logic [3:0] {
    SelNone,
    SelQuantum,
    SelFireTimeout,
    SelCounterClear,
    SelPreempt,
    SelGlobalRo,
    SelControlSet,
    SelControlClear,
    SelCfg,
    SelIrqCause,
    SelIrqEnable,
    SelContextRo,
    SelAngle,
    SelWindow
  } select_e;

  typedef struct packed {
    select_e select;
    ctx_t ctx;
    logic [4:0] cfg_index;
    logic [WindowW-1:0] table_index;
    logic [1:0] table_word;
  } decode_t;

  function automatic decode_t decode(logic [AxilAddrW-1:0] addr);
    decode_t result;
    logic [11:0] offset;
    logic [AxilAddrW-1:0] ctx_addr;
    logic [AxilAddrW-1:0] ctx_number;
    result = '{select: SelNone, default: '0};
    offset = {addr[11:2], 2'b00};
    if (addr < CtxBase) begin
      unique case (offset)
        QuantumOffset: result.select = SelQuantum;
        FireTimeoutOffset: result.select = SelFireTimeout;
        CounterClearOffset: result.select = SelCounterClear;
        PreemptOffset: result.select = SelPreempt;
        IdOffset, BuildOffset, IrqStatusOffset, CyclesOffset, BfBusyOffset, SvdBusyOffset:
        result.select = SelGlobalRo;
        default: result.select = SelNone;
      endcase
    end else begin
      ctx_addr = addr - CtxBase;
      ctx_number = ctx_addr >> CtxSpanW;
      offset = {2'b00, ctx_addr[CtxSpanW-1:2], 2'b00};
      result.ctx = ctx_t'(ctx_number);
      if (32'(ctx_number) < NumCtx) begin
        if (offset == CtxControlSetOffset) begin
          result.select = SelControlSet;
        end else if (offset == CtxControlClearOffset) begin
          result.select = SelControlClear;
        end else if (offset >= CtxRingCmdptrOffset && offset <= CtxJacobiSweepsOffset) begin
          result.select = SelCfg;
          result.cfg_index = 5'((offset - CtxRingCmdptrOffset) >> 2);
        end else if (offset >= CtxFilterOffset && offset <= CtxCutoffLevelsOffset) begin
          result.select = SelCfg;
          result.cfg_index = 5'(IdxFilter) + 5'((offset - CtxFilterOffset) >> 2);
        end else if (offset == CtxSaveBaseOffset) begin
          result.select = SelCfg;
          result.cfg_index = 5'(IdxSaveBase);
        end else if (offset == CtxPreemptCfgOffset) begin
          result.select = SelCfg;
          result.cfg_index = 5'(IdxPreemptCfg);
        end else if (offset == CtxIrqCauseOffset) begin
          result.select = SelIrqCause;
        end else if (offset == CtxIrqEnableOffset) begin
          result.select = SelIrqEnable;
        end else if (offset >= CtxRefuseCauseOffset && offset <= CtxJacobiOffdiagOffset) begin
          result.select = SelContextRo;
        end else if (offset == CtxCutoffChosenOffset) begin
          result.select = SelContextRo;
        end else if (offset >= CtxFramesWrittenOffset && offset <= CtxSavesCutOffset) begin
          result.select = SelContextRo;
        end else if (offset == CtxPreemptStatusOffset) begin
          result.select = SelContextRo;
        end else if (offset >= CtxAngleTableOffset
                     && offset < CtxAngleTableOffset + 12'(Cfg.max_angles) * CtxAngleTableStride) begin
          result.table_index = WindowW'((offset - CtxAngleTableOffset) >> 4);
          result.table_word = offset[3:2];
          result.select = (offset[3:2] == 2'd3) ? SelNone : SelAngle;
        end else if (offset >= CtxWindowTableOffset
                     && offset < CtxWindowTableOffset + 12'(CtxWindowTableEntries) * CtxWindowTableStride) begin
          result.table_index = WindowW'((offset - CtxWindowTableOffset) >> 2);
          result.select = SelWindow;
        end
      end
    end
    return result;
  endfunction

  decode_t wr_decode;
  decode_t rd_decode;
  logic [31:0] strobe_mask;
  logic [31:0] wr_bits;
  logic wr_cfg_refused;
  logic wr_table_partial;
  logic wr_commit;

  assign wr_decode = decode(wr_addr);
  assign rd_decode = decode(rd_addr);
  assign strobe_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_bits = wr_data & strobe_mask;

  // context state
  logic [NumCtx-1:0] run_q;
  logic [NumCtx-1:0] dead_q;
  logic [NumCtx-1:0] active_q;
  event_e event_q[NumCtx];
  logic [NumCtx-1:0][2:0] ran_q;
  logic [NumCtx-1:0][RefuseW-1:0] refuse_q;
  logic [NumCtx-1:0][CauseW-1:0] cause_q;
  logic [NumCtx-1:0][CauseW-1:0] enable_q;
  logic [NumCtx-1:0] status_next;
  logic [NumCtx-1:0][4:0] sweeps_q;
  logic [NumCtx-1:0][31:0] offdiag_q;
  logic [CfgWords-1:0][31:0] cfg_q[NumCtx];
  logic [CounterCount-1:0][31:0] count_q[NumCtx];
  logic [NumCtx-1:0][FrameCountW-1:0] chosen_lo_q;
  logic [NumCtx-1:0][FrameCountW-1:0] chosen_hi_q;

  // global state
  logic [23:0] quantum_q;
  logic [23:0] fire_timeout_q;
  logic preempt_enable_q;
  logic [23:0] preempt_slack_q;
  logic [31:0] preempt_word;
  logic [31:0] cycles_q;
  logic [31:0] bf_busy_q;
  logic [31:0] svd_busy_q;
  logic counter_clear;
  logic irq_q;

  // decode answers DECERR for a context above the build, so the index is cut to the array size
  logic [CtxIndexW-1:0] wr_index;
  logic [CtxIndexW-1:0] rd_index;

  assign wr_index = CtxIndexW'(wr_decode.ctx);
  assign rd_index = CtxIndexW'(rd_decode.ctx);

  assign wr_cfg_refused = active_q[wr_index]
      && (wr_decode.select inside {SelCfg, SelAngle, SelWindow});
  assign wr_table_partial = (wr_decode.select inside {SelAngle, SelWindow}) && (wr_strb != 4'hf);
  assign wr_commit = wr_valid && !wr_cfg_refused && !wr_table_partial;

  always_comb begin
    if (wr_decode.select == SelNone) begin
      wr_resp = AxiRespDecErr;
    end else if (wr_cfg_refused || wr_table_partial) begin
      wr_resp = AxiRespSlvErr;
    end else begin
      wr_resp = AxiRespOkay;
    end
  end

  assign counter_clear = wr_commit && (wr_decode.select == SelCounterClear) && wr_bits[0];

  // units that keep their own statistics clear them one cycle after the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_pulse <= 1'b0;
    end else begin
      counter_clear_pulse <= counter_clear;
    end
  end

  // global registers
  assign preempt_word = {preempt_slack_q, 7'd0, preempt_enable_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q <= QuantumReset[23:0];
      fire_timeout_q <= FireTimeoutReset[23:0];
      preempt_enable_q <= PreemptReset[0];
      preempt_slack_q <= PreemptReset[31:8];
      cycles_q <= CyclesReset;
      bf_busy_q <= BfBusyReset;
      svd_busy_q <= SvdBusyReset;
    end else begin
      if (wr_commit && wr_decode.select == SelQuantum) begin
        quantum_q <= (quantum_q & ~strobe_mask[23:0]) | wr_bits[23:0];
      end
      if (wr_commit && wr_decode.select == SelFireTimeout) begin
        fire_timeout_q <= (fire_timeout_q & ~strobe_mask[23:0]) | wr_bits[23:0];
      end
      if (wr_commit && wr_decode.select == SelPreempt) begin
        preempt_enable_q <= (preempt_enable_q & ~strobe_mask[0]) | wr_bits[0];
        preempt_slack_q  <= (preempt_slack_q & ~strobe_mask[31:8]) | wr_bits[31:8];
      end

      // an increment in the cycle of a clear is kept
      cycles_q   <= counter_clear ? 32'd1 : cycles_q + 32'd1;
      bf_busy_q  <= (counter_clear ? 32'd0 : bf_busy_q) + 32'(bf_busy_inc);
      svd_busy_q <= (counter_clear ? 32'd0 : svd_busy_q) + 32'(svd_busy_inc);
    end
  end

  // per context
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic hit;
    logic [BusyPorts-1:0] busy;
    logic [CounterCount-1:0] count_pulses;
    logic [CauseW-1:0] cause_pulses;

    assign hit = wr_commit && (wr_decode.ctx == ctx_t'(c));
    always_comb begin
      count_pulses = CounterCount'(count_inc[c]);
      count_pulses[CountRecordsSkipped] = irq_record_skipped[c];
      count_pulses[CountJobsSuspended] = job_suspended[c];
      count_pulses[CountJobsResumed] = job_resumed[c];
      count_pulses[CountSavesCut] = save_cut_count[c];
      cause_pulses = cause_set[c];
      cause_pulses[CauseRecordSkipped] = cause_set[c][CauseRecordSkipped] || irq_record_skipped[c];
    end

    for (genvar port = 0; port < BusyPorts; port++) begin : g_busy
      assign busy[port] = unit_busy[port][c];
    end

    ysr_regs_ctx #(
        .Cfg(Cfg),
        .Index(c),
        .BusyPorts(BusyPorts),
        .KillPorts(KillPorts)
    ) u_ctx (
        .clk           (clk),
        .rst_n         (rst_n),
        .set_run       (hit && wr_decode.select == SelControlSet && wr_bits[RunBit]),
        .set_wake      (hit && wr_decode.select == SelControlSet && wr_bits[WakeBit]),
        .clear_run     (hit && wr_decode.select == SelControlClear && wr_bits[RunBit]),
        .clear_dead    (hit && wr_decode.select == SelControlClear && wr_bits[DeadBit]),
        .cause_write   (hit && wr_decode.select == SelIrqCause),
        .enable_write  (hit && wr_decode.select == SelIrqEnable),
        .cfg_write     (hit && wr_decode.select == SelCfg),
        .cfg_index     (wr_decode.cfg_index),
        .write_bits    (wr_bits),
        .strobe_mask   (strobe_mask),
        .counter_clear (counter_clear),
        .busy          (busy),
        .kill_valid    (kill_valid),
        .kill_ctx      (kill_ctx),
        .kill_event    (kill_event),
        .cause_set     (cause_pulses),
        .count_inc     (count_pulses),
        .served        (served_valid && served_ctx == ctx_t'(c)),
        .served_pixels (served_pixels),
        .jacobi_done   (jacobi_done_valid && jacobi_done_ctx == ctx_t'(c)),
        .jacobi_sweeps (jacobi_done_sweeps),
        .jacobi_offdiag(jacobi_done_offdiag),
        .run           (run_q[c]),
        .dead          (dead_q[c]),
        .active        (active_q[c]),
        .event_code    (event_q[c]),
        .ran           (ran_q[c]),
        .run_set       (run_set[c]),
        .run_clear     (run_clear[c]),
        .wake          (wake[c]),
        .refuse        (refuse_q[c]),
        .cause         (cause_q[c]),
        .enable        (enable_q[c]),
        .status_next   (status_next[c]),
        .cfg           (cfg_q[c]),
        .count         (count_q[c]),
        .sweeps        (sweeps_q[c]),
        .offdiag       (offdiag_q[c])
    );

    // outputs
    assign acq_cfg[c] = '{
            channels: cfg_q[c][IdxChannels][7:0],
            samples: cfg_q[c][IdxChannels][25:16],
            cols: cfg_q[c][IdxGrid][8:0],
            rows: cfg_q[c][IdxGrid][24:16],
            angles: cfg_q[c][IdxGridStep][20:16],
            grid_x0: cfg_q[c][IdxGridOrigin][15:0],
            grid_z0: cfg_q[c][IdxGridOrigin][31:16],
            grid_dx: cfg_q[c][IdxGridStep][4:0],
            grid_dz: cfg_q[c][IdxGridStep][12:8],
            elem_x0: cfg_q[c][IdxElements][15:0],
            elem_pitch: cfg_q[c][IdxElements][23:16],
            fnum: cfg_q[c][IdxElements][31:24],
            demod_step: cfg_q[c][IdxDemod][15:0],
            sum_shift: cfg_q[c][IdxDemod][18:16],
            out_shift: cfg_q[c][IdxDemod][23:20]
        };
    assign weight_acq[c] = cfg_q[c][IdxWeight][7:0];
    assign weight_svd[c] = cfg_q[c][IdxWeight][15:8];
    assign ring_cmdptr[c] = cfg_q[c][IdxRingCmdptr];
    assign image_cmdptr[c] = cfg_q[c][IdxImageCmdptr];
    assign filter_cmdptr[c] = cfg_q[c][IdxFilterCmdptr];
    assign window_base[c] = cfg_q[c][IdxWindowBase];
    assign window_limit[c] = cfg_q[c][IdxWindowLimit];
    assign bus_reads[c] = cfg_q[c][IdxBusLimits][4:0];
    assign bus_writes[c] = cfg_q[c][IdxBusLimits][12:8];
    assign ring_frames[c] = cfg_q[c][IdxRingFrames][9:0];
    assign svd_frames[c] = cfg_q[c][IdxEnsemble][8:0];
    assign svd_hop[c] = cfg_q[c][IdxEnsemble][24:16];
    assign svd_cut_lo[c] = cfg_q[c][IdxCutoff][8:0];
    assign svd_cut_hi[c] = cfg_q[c][IdxCutoff][24:16];
    assign jacobi_threshold[c] = cfg_q[c][IdxThreshold];
    assign jacobi_tolerance[c] = cfg_q[c][IdxTolerance];
    assign jacobi_sweeps[c] = cfg_q[c][IdxSweeps][4:0];
    assign preemptible[c] = cfg_q[c][IdxPreemptCfg][0];
    assign save_base[c] = cfg_q[c][IdxSaveBase];
    assign filter_cfg[c] = '{
            ensemble: cfg_q[c][IdxFilter][0],
            velocity: cfg_q[c][IdxFilter][1],
            shift: cfg_q[c][IdxFilter][12:8]
        };
    assign adapt_cfg[c] = '{
            depth_en: cfg_q[c][IdxCutoffAdapt][0],
            doppler_en: cfg_q[c][IdxCutoffAdapt][1],
            floor_en: cfg_q[c][IdxCutoffAdapt][2],
            lo_max: cfg_q[c][IdxCutoffAdapt][24:16],
            clutter_depth: cfg_q[c][IdxCutoffCurve][11:0],
            floor_depth: cfg_q[c][IdxCutoffCurve][27:16],
            noise_margin: cfg_q[c][IdxCutoffLevels][11:0],
            doppler_threshold: cfg_q[c][IdxCutoffLevels][31:16]
        };

    // cutoffs of the last completed job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chosen_lo_q[c] <= '0;
        chosen_hi_q[c] <= '0;
      end else if (cutoff_chosen_valid[c]) begin
        chosen_lo_q[c] <= cutoff_chosen_lo;
        chosen_hi_q[c] <= cutoff_chosen_hi;
      end
    end
  end

  assign run = run_q;
  assign dead = dead_q;
  assign active = active_q;
  assign quantum = quantum_q;
  assign fire_timeout = fire_timeout_q;
  assign preempt_enable = preempt_enable_q;
  assign preempt_slack = preempt_slack_q;

  // interrupt, registered from the next cause and enable so that it matches IRQ_STATUS
  logic [NumCtx-1:0] status;

  for (genvar c = 0; c < NumCtx; c++) begin : g_status
    assign status[c] = |(cause_q[c] & enable_q[c]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |status_next;
    end
  end

  assign irq = irq_q;

  // tables
  logic table_wr_valid;
  logic table_rd_valid;
  logic table_rd_done;
  logic [AxilDataW-1:0] table_rd_data;

  assign table_wr_valid = wr_commit && (wr_decode.select inside {SelAngle, SelWindow});
  assign table_rd_valid = rd_valid && (rd_decode.select inside {SelAngle, SelWindow});

  ysr_regs_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_rd_valid     (tbl_rd_valid),
      .tbl_rd_ctx       (tbl_rd_ctx),
      .tbl_rd_is_window (tbl_rd_is_window),
      .tbl_rd_index     (tbl_rd_index),
      .tbl_rd_angle     (tbl_rd_angle),
      .tbl_rd_window    (tbl_rd_window),
      .host_wr_valid    (table_wr_valid),
      .host_wr_is_window(wr_decode.select == SelWindow),
      .host_wr_ctx      (wr_decode.ctx),
      .host_wr_index    (wr_decode.table_index),
      .host_wr_word     (wr_decode.table_word),
      .host_wr_data     (wr_data[TxDelayW-1:0]),
      .host_rd_valid    (table_rd_valid),
      .host_rd_is_window(rd_decode.select == SelWindow),
      .host_rd_ctx      (rd_decode.ctx),
      .host_rd_index    (rd_decode.table_index),
      .host_rd_word     (rd_decode.table_word),
      .host_rd_done     (table_rd_done),
      .host_rd_data     (table_rd_data)
  );

  // read mux
  logic [11:0] rd_offset;
  logic [31:0] control_word;
  assign rd_offset = (rd_addr < CtxBase) ? {rd_addr[11:2], 2'b00}
      : {2'b00, rd_addr[CtxSpanW-1:2], 2'b00};

  always_comb begin
    control_word = '0;
    control_word[4:0] = event_q[rd_index];
    control_word[ActiveBit] = active_q[rd_index];
    control_word[DeadBit] = dead_q[rd_index];
    control_word[RunBit] = run_q[rd_index];
  end

  always_comb begin
    rd_done = rd_valid;
    rd_resp = AxiRespOkay;
    rd_data = '0;
    unique case (rd_decode.select)
      SelNone: rd_resp = AxiRespDecErr;
      SelQuantum: rd_data = 32'(quantum_q);
      SelFireTimeout: rd_data = 32'(fire_timeout_q);
      SelCounterClear: rd_data = '0;
      SelPreempt: rd_data = preempt_word;
      SelGlobalRo: begin
        unique case (rd_offset)
          IdOffset: rd_data = IdReset;
          BuildOffset: rd_data = BuildWord;
          IrqStatusOffset: rd_data = 32'(status);
          CyclesOffset: rd_data = cycles_q;
          BfBusyOffset: rd_data = bf_busy_q;
          SvdBusyOffset: rd_data = svd_busy_q;
          default: rd_data = '0;
        endcase
      end
      SelControlSet, SelControlClear: rd_data = control_word;
      SelCfg: begin
        rd_data = cfg_q[rd_index][rd_decode.cfg_index];
        if (rd_decode.cfg_index == 5'(IdxRingCmdptr) && ran_q[rd_index][0]) begin
          rd_data = dma_ring_cmdptr[rd_index];
        end
        if (rd_decode.cfg_index == 5'(IdxImageCmdptr) && ran_q[rd_index][1]) begin
          rd_data = dma_image_cmdptr[rd_index];
        end
        if (rd_decode.cfg_index == 5'(IdxFilterCmdptr) && ran_q[rd_index][2]) begin
          rd_data = dma_filter_cmdptr[rd_index];
        end
      end
      SelIrqCause: rd_data = 32'(cause_q[rd_index]);
      SelIrqEnable: rd_data = 32'(enable_q[rd_index]);
      SelContextRo: begin
        if (rd_offset == CtxRefuseCauseOffset) begin
          rd_data = 32'(refuse_q[rd_index]);
        end else if (rd_offset == CtxJacobiResultOffset) begin
          rd_data = 32'(sweeps_q[rd_index]);
        end else if (rd_offset == CtxJacobiOffdiagOffset) begin
          rd_data = offdiag_q[rd_index];
        end else if (rd_offset == CtxCutoffChosenOffset) begin
          rd_data = {7'd0, chosen_hi_q[rd_index], 7'd0, chosen_lo_q[rd_index]};
        end else if (rd_offset == CtxPreemptStatusOffset) begin
          rd_data = 32'(suspended[rd_index]);
        end else if (rd_offset == CtxGroupWaitMaxOffset) begin
          rd_data = group_wait_max[rd_index];
        end else if (rd_offset > CtxGroupWaitMaxOffset) begin
          rd_data = count_q[rd_index][CounterIndexW'(IdxBlocksWritten)
              + CounterIndexW'((rd_offset - CtxBlocksWrittenOffset) >> 2)];
        end else if (rd_offset >= CtxFramesWrittenOffset) begin
          rd_data = count_q[rd_index][CounterIndexW'((rd_offset-CtxFramesWrittenOffset)>>2)];
        end
      end
      SelAngle, SelWindow: begin
        rd_done = table_rd_done;
        rd_data = table_rd_data;
      end
      default: rd_resp = AxiRespDecErr;
    endcase
  end

`ifndef SYNTHESIS
  irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (|status));

  run_set_means_run :
  assert property (@(posedge clk) disable iff (!rst_n) (|run_set) |-> ((run_set & ~run) == '0));

  active_covers_run :
  assert property (@(posedge clk) disable iff (!rst_n) (run & ~active) == '0);

  // the save check is registered twice, so an executed write must be followed by two idle cycles
  write_gap_covers_checks :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && ($past(
      wr_valid
  ) || $past(
      wr_valid, 2
  ))));

  no_cfg_change_while_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_decode.select == SelCfg && active_q[wr_index] |-> wr_resp == AxiRespSlvErr);
`endif

endmodule
