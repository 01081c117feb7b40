module ysr_regs_ctx #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter int unsigned Index = 0,
    parameter int unsigned BusyPorts = 4,
    parameter int unsigned KillPorts = 2
) (
    input logic clk,
    input logic rst_n,
    // decoded host writes of this context
    input logic set_run,
    input logic set_wake,
    input logic clear_run,
    input logic clear_dead,
    input logic cause_write,
    input logic enable_write,
    input logic cfg_write,
    input logic [4:0] cfg_index,
    input logic [31:0] write_bits,
    input logic [31:0] strobe_mask,
    input logic counter_clear,
    // unit events
    input logic [BusyPorts-1:0] busy,
    input logic [KillPorts-1:0] kill_valid,
    input ysr_pkg::ctx_t kill_ctx[KillPorts],
    input ysr_pkg::event_e kill_event[KillPorts],
    input logic [ysr_regs_pkg::CauseW-1:0] cause_set,
    input logic [ysr_regs_pkg::CounterCount-1:0] count_inc,
    input logic served,
    input logic [ysr_pkg::PixelCountW-1:0] served_pixels,
    input logic jacobi_done,
    input logic [4:0] jacobi_sweeps,
    input logic [31:0] jacobi_offdiag,
    // state
    output logic run,
    output logic dead,
    output logic active,
    output ysr_pkg::event_e event_code,
    output logic [2:0] ran,
    output logic run_set,
    output logic run_clear,
    output logic wake,
    output logic [ysr_regs_pkg::RefuseW-1:0] refuse,
    output logic [ysr_regs_pkg::CauseW-1:0] cause,
    output logic [ysr_regs_pkg::CauseW-1:0] enable,
    output logic status_next,
    output logic [ysr_regs_pkg::CfgWords-1:0][31:0] cfg,
    output logic [ysr_regs_pkg::CounterCount-1:0][31:0] count,
    output logic [4:0] sweeps,
    output logic [31:0] offdiag
);

  import ysr_pkg::*;
  import ysr_regs_pkg::*;

  logic run_next;
  logic active_next;
  logic [StopHoldW-1:0] stop_hold_q;
  logic run_attempt;
  logic run_accepted;
  logic dead_clearing;
  logic kill_hit;
  logic kill_takes;
  event_e kill_code;
  logic [RefuseW-1:0] checks_q;
  logic [RefuseW-1:0] refuse_now;
  logic [PixelProductW-1:0] pixels_q;
  logic [CauseW-1:0] cause_raise;
  logic [CauseW-1:0] cause_next;
  logic [CauseW-1:0] enable_next;

  logic [8:0] frames;
  logic [8:0] hop;
  logic [8:0] cut_lo;
  logic [8:0] cut_hi;
  logic [7:0] channels;
  logic [9:0] samples;
  logic [GridDimW-1:0] cols;
  logic [GridDimW-1:0] rows;
  logic [4:0] angles;
  logic [RingCountW-1:0] ring;
  logic [RingCountW-1:0] frames_plus_hop;
  logic adapt_on;
  logic [8:0] lo_max;
  logic preemptible;
  logic [31:0] save_base;
  logic [ysr_svd_pkg::SaveChunkW-1:0] save_chunks_q;
  logic [24:0] save_end;

  assign run_attempt = set_run && !run;
  assign run_accepted = run_attempt && (refuse_now == '0);
  assign dead_clearing = clear_dead && !run && !active;

  // run checks, registered from the stored configuration
  assign frames = cfg[IdxEnsemble][8:0];
  assign hop = cfg[IdxEnsemble][24:16];
  assign cut_lo = cfg[IdxCutoff][8:0];
  assign cut_hi = cfg[IdxCutoff][24:16];
  assign channels = cfg[IdxChannels][7:0];
  assign samples = cfg[IdxChannels][25:16];
  assign cols = cfg[IdxGrid][8:0];
  assign rows = cfg[IdxGrid][24:16];
  assign angles = cfg[IdxGridStep][20:16];
  assign ring = cfg[IdxRingFrames][9:0];
  assign frames_plus_hop = RingCountW'(frames) + RingCountW'(hop);
  assign adapt_on = |cfg[IdxCutoffAdapt][2:0];
  assign lo_max = cfg[IdxCutoffAdapt][24:16];
  assign preemptible = cfg[IdxPreemptCfg][0];
  assign save_base = cfg[IdxSaveBase];

  // save area end in 256-byte units, one bit wider than the address so that it cannot wrap. The area size
  // takes a stage of its own, so the save check is two cycles old at a run set, which the two idle cycles
  // between executed writes cover.
  assign save_end = 25'(save_base[31:8]) + 25'(save_chunks_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_q <= '0;
      pixels_q <= '0;
      save_chunks_q <= '0;
    end else begin
      pixels_q <= PixelProductW'(cols) * PixelProductW'(rows);
      save_chunks_q <= ysr_svd_pkg::save_chunks(frames);
      checks_q <= '0;
      checks_q[RefuseRing] <= ring < frames_plus_hop;
      checks_q[RefuseHop] <= (hop == '0) || (hop > frames);
      checks_q[RefuseSize] <= (32'(frames) > Cfg.max_frames) || (frames < 9'd2)
          || (channels == '0) || (channels[3:0] != '0) || (32'(channels) > Cfg.num_channels)
          || (32'(samples) > Cfg.num_samples) || (samples < 10'd2)
          || (angles == '0) || (32'(angles) > Cfg.max_angles)
          || (32'(ring) > Cfg.ring_frames);
      checks_q[RefuseCutoff] <= !((cut_lo < cut_hi) && (cut_hi <= frames))
          || (adapt_on && !((cut_lo <= lo_max) && (lo_max < cut_hi)))
          || (cfg[IdxCutoffAdapt][2] && (cfg[IdxCutoffCurve][27:16] > 12'(ysr_svd_pkg::FloorDepthMax)));
      checks_q[RefuseWindow] <= cfg[IdxWindowBase][31:8] >= cfg[IdxWindowLimit][31:8];
      checks_q[RefuseGeometry] <= ((32'(cols) & (Cfg.column_interleave - 1)) != 0)
          || (cfg[IdxGridStep][4:0] == '0) || (cfg[IdxGridStep][12:8] == '0)
          || (cfg[IdxGridOrigin][31:16] < 16'd16);
      checks_q[RefuseSave] <= preemptible && ((save_base[7:0] != '0)
          || (save_base[31:8] < cfg[IdxWindowBase][31:8])
          || (save_end > 25'(cfg[IdxWindowLimit][31:8]))
          || (32'(cfg[IdxBusLimits][12:8]) < ysr_svd_pkg::SaveWritesMin));
    end
  end

  always_comb begin
    refuse_now = checks_q;
    refuse_now[RefuseSize] = checks_q[RefuseSize] || (32'(pixels_q) > Cfg.max_pixels);
    refuse_now[RefuseGridMin] = 32'(pixels_q) < MinGridPixels;
    refuse_now[RefuseDead] = dead;
    refuse_now[RefuseActive] = active;
  end

  // kills, lowest port first
  always_comb begin
    kill_hit  = 1'b0;
    kill_code = EvtNone;
    for (int port = KillPorts - 1; port >= 0; port--) begin
      if (kill_valid[port] && (kill_ctx[port] == ctx_t'(Index))) begin
        kill_hit  = 1'b1;
        kill_code = kill_event[port];
      end
    end
  end

  // a kill lands on a live context, or on one whose dead bit is cleared in the same cycle
  assign kill_takes = kill_hit && (!dead || dead_clearing);

  // run and active
  always_comb begin
    run_next = run;
    if (run_accepted) begin
      run_next = 1'b1;
    end else if (clear_run) begin
      run_next = 1'b0;
    end
  end

  // units learn of a run clear from the registered pulse, so ACTIVE holds until their busy can arrive
  assign active_next = run || run_next || (|busy) || (stop_hold_q != '0);

  // causes; a new cause wins over a clear in the same cycle
  always_comb begin
    cause_raise = cause_set;
    if (kill_takes) begin
      cause_raise[CauseDead] = 1'b1;
    end
    if (run_attempt && !run_accepted) begin
      cause_raise[CauseRefused] = 1'b1;
    end
    if (active && !active_next) begin
      cause_raise[CauseStopped] = 1'b1;
    end
  end

  always_comb begin
    cause_next  = cause;
    enable_next = enable;
    if (cause_write) begin
      cause_next = cause & ~write_bits[CauseW-1:0];
    end
    cause_next = cause_next | cause_raise;
    if (enable_write) begin
      enable_next = (enable & ~strobe_mask[CauseW-1:0]) | write_bits[CauseW-1:0];
    end
  end

  assign status_next = |(cause_next & enable_next);

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
      active <= 1'b0;
      dead <= 1'b0;
      event_code <= EvtNone;
      ran <= '0;
      refuse <= '0;
      cause <= '0;
      enable <= '0;
      run_set <= 1'b0;
      run_clear <= 1'b0;
      stop_hold_q <= '0;
      wake <= 1'b0;
      sweeps <= '0;
      offdiag <= '0;
    end else begin
      run <= run_next;
      active <= active_next;
      cause <= cause_next;
      enable <= enable_next;
      run_set <= run_accepted;
      run_clear <= clear_run && run;
      wake <= set_wake;

      if (run && !run_next) begin
        stop_hold_q <= StopHoldW'(StopBusyLatency);
      end else if (stop_hold_q != '0) begin
        stop_hold_q <= stop_hold_q - 1'b1;
      end

      if (run_attempt) begin
        refuse <= refuse_now;
      end

      // command pointers read back from the DMA once the context has run
      if (run_accepted) begin
        ran <= 3'b111;
      end else begin
        if (cfg_write && cfg_index == 5'(IdxRingCmdptr)) begin
          ran[0] <= 1'b0;
        end
        if (cfg_write && cfg_index == 5'(IdxImageCmdptr)) begin
          ran[1] <= 1'b0;
        end
        if (cfg_write && cfg_index == 5'(IdxFilterCmdptr)) begin
          ran[2] <= 1'b0;
        end
      end

      if (kill_takes) begin
        dead <= 1'b1;
        event_code <= kill_code;
      end else if (dead_clearing) begin
        dead <= 1'b0;
        event_code <= EvtNone;
      end

      if (jacobi_done) begin
        sweeps  <= jacobi_sweeps;
        offdiag <= jacobi_offdiag;
      end
    end
  end

  // configuration words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < CfgWords; word++) begin
        cfg[word] <= CfgReset[word] & CfgMask[word];
      end
    end else if (cfg_write) begin
      cfg[cfg_index] <= (cfg[cfg_index] & ~strobe_mask) | (write_bits & CfgMask[cfg_index]);
    end
  end

  // counters; an increment in the cycle of a clear is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int index = 0; index < CounterCount; index++) begin
        count[index] <= (counter_clear ? 32'd0 : count[index]) + 32'(count_inc[index]);
      end
      if (served) begin
        count[IdxPixelFirings] <= (counter_clear ? 32'd0 : count[IdxPixelFirings])
            + 32'(count_inc[IdxPixelFirings]) + 32'(served_pixels);
      end
    end
  end

`ifndef SYNTHESIS
  run_implies_active :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> active);

  run_set_only_from_clear :
  assert property (@(posedge clk) disable iff (!rst_n) run_set |-> run && !$past(run));

  dead_clears_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      dead
  ) && !dead |-> !$past(
      run
  ) && !$past(
      active
  ));

  event_only_when_dead :
  assert property (@(posedge clk) disable iff (!rst_n) !dead |-> event_code == EvtNone);

  no_busy_after_stop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(active) && $past(run, StopBusyLatency + 2) && !run_next |-> busy == '0);

  busy_only_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) !active && !run_next |-> busy == '0)
  else $error("ysr_regs_ctx: a unit reports busy for an inactive context");

  cfg_write_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_write |-> !active);
`endif

endmodule
