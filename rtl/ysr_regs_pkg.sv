package ysr_regs_pkg;

  import ysr_pkg::*;
  import ysr_regmap_pkg::*;

  // configuration words 0x008 to 0x04c, then 0x064 to 0x074, SAVE_BASE and PREEMPT_CFG
  localparam int unsigned CfgWords = 25;
  localparam int unsigned IdxRingCmdptr = 0;
  localparam int unsigned IdxImageCmdptr = 1;
  localparam int unsigned IdxWeight = 2;
  localparam int unsigned IdxWindowBase = 3;
  localparam int unsigned IdxWindowLimit = 4;
  localparam int unsigned IdxBusLimits = 5;
  localparam int unsigned IdxChannels = 6;
  localparam int unsigned IdxGrid = 7;
  localparam int unsigned IdxGridOrigin = 8;
  localparam int unsigned IdxGridStep = 9;
  localparam int unsigned IdxElements = 10;
  localparam int unsigned IdxDemod = 11;
  localparam int unsigned IdxRingFrames = 12;
  localparam int unsigned IdxEnsemble = 13;
  localparam int unsigned IdxCutoff = 14;
  localparam int unsigned IdxThreshold = 15;
  localparam int unsigned IdxTolerance = 16;
  localparam int unsigned IdxSweeps = 17;
  localparam int unsigned IdxFilter = 18;
  localparam int unsigned IdxFilterCmdptr = 19;
  localparam int unsigned IdxCutoffAdapt = 20;
  localparam int unsigned IdxCutoffCurve = 21;
  localparam int unsigned IdxCutoffLevels = 22;
  localparam int unsigned IdxSaveBase = 23;
  localparam int unsigned IdxPreemptCfg = 24;

  localparam logic [31:0] CfgMask[CfgWords] = '{
      32'hffff_ffff,
      32'hffff_ffff,
      32'h0000_ffff,
      32'hffff_ff00,
      32'hffff_ff00,
      32'h0000_1f1f,
      32'h03ff_00ff,
      32'h01ff_01ff,
      32'hffff_ffff,
      32'h001f_1f1f,
      32'hffff_ffff,
      32'h00f7_ffff,
      32'h0000_03ff,
      32'h01ff_01ff,
      32'h01ff_01ff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'h0000_001f,
      32'h0000_1f03,
      32'hffff_ffff,
      32'h01ff_0007,
      32'h0fff_0fff,
      32'hffff_0fff,
      32'hffff_ffff,
      32'h0000_0001
  };

  localparam logic [31:0] CfgReset[CfgWords] = '{
      CtxRingCmdptrReset,
      CtxImageCmdptrReset,
      CtxWeightReset,
      CtxWindowBaseReset,
      CtxWindowLimitReset,
      CtxBusLimitsReset,
      CtxChannelsReset,
      CtxGridReset,
      CtxGridOriginReset,
      CtxGridStepReset,
      CtxElementsReset,
      CtxDemodReset,
      CtxRingFramesReset,
      CtxEnsembleReset,
      CtxCutoffReset,
      CtxJacobiThresholdReset,
      CtxJacobiToleranceReset,
      CtxJacobiSweepsReset,
      CtxFilterReset,
      CtxFilterCmdptrReset,
      CtxCutoffAdaptReset,
      CtxCutoffCurveReset,
      CtxCutoffLevelsReset,
      CtxSaveBaseReset,
      CtxPreemptCfgReset
  };

  // context control word
  localparam int unsigned RunBit = 15;
  localparam int unsigned WakeBit = 12;
  localparam int unsigned DeadBit = 11;
  localparam int unsigned ActiveBit = 10;

  // ACTIVE hold after a run clear. The SVD engine is the only unit that answers run_clear with busy of its own,
  // from its stopping flag one edge after the pulse, so ACTIVE is held at the edge that clears RUN and for
  // StopBusyLatency edges after it. A unit that adds a stage to that path must raise the latency.
  localparam int unsigned StopBusyLatency = 1;
  localparam int unsigned StopHoldW = $clog2(StopBusyLatency + 1);

  // interrupt cause bits raised here
  localparam int unsigned CauseDead = 3;
  localparam int unsigned CauseRefused = 6;
  localparam int unsigned CauseStopped = 7;

  // refuse cause bits
  localparam int unsigned RefuseW = 10;
  localparam int unsigned RefuseRing = 0;
  localparam int unsigned RefuseHop = 1;
  localparam int unsigned RefuseSize = 2;
  localparam int unsigned RefuseCutoff = 3;
  localparam int unsigned RefuseWindow = 4;
  localparam int unsigned RefuseGridMin = 5;
  localparam int unsigned RefuseGeometry = 6;
  localparam int unsigned RefuseDead = 7;
  localparam int unsigned RefuseActive = 8;
  localparam int unsigned RefuseSave = 9;

  // counters 0x080 to 0x0a4, GROUP_WAIT_MAX from the scheduler, then counters 0x0ac to 0x0c4
  localparam int unsigned IdxPixelFirings = 7;
  localparam int unsigned IdxBlocksWritten = 10;

  // unit pulses from the top level, then the record skips and the SVD engine's preemption pulses that come on
  // ports of their own
  localparam int unsigned CauseW = 12;
  localparam int unsigned CountPulses = 13;
  localparam int unsigned CounterCount = 17;
  localparam int unsigned CounterIndexW = $clog2(CounterCount);

  // cause and counter positions of the unit events
  localparam int unsigned CountFramesWritten = 0;
  localparam int unsigned CountFramesDropped = 1;
  localparam int unsigned CountImagesWritten = 2;
  localparam int unsigned CountImagesDropped = 3;
  localparam int unsigned CountPacketsDiscarded = 4;
  localparam int unsigned CountFiringsLost = 5;
  localparam int unsigned CountGroupsDone = 6;
  localparam int unsigned CountSvdCycles = 8;
  localparam int unsigned CountJobsDone = 9;
  localparam int unsigned CountBlocksWritten = 10;
  localparam int unsigned CountBlocksDropped = 11;
  localparam int unsigned CountVelocitiesSkipped = 12;
  localparam int unsigned CountRecordsSkipped = 13;
  localparam int unsigned CountJobsSuspended = 14;
  localparam int unsigned CountJobsResumed = 15;
  localparam int unsigned CountSavesCut = 16;
  localparam int unsigned CauseImageDone = 0;
  localparam int unsigned CauseFrameDropped = 1;
  localparam int unsigned CauseImageDropped = 2;
  localparam int unsigned CauseFiringLost = 4;
  localparam int unsigned CausePacketDiscarded = 5;
  localparam int unsigned CauseFilterDone = 8;
  localparam int unsigned CauseBlockDropped = 9;
  localparam int unsigned CauseVelocitySkipped = 10;
  localparam int unsigned CauseRecordSkipped = 11;
  localparam int unsigned PixelProductW = 2 * GridDimW;

endpackage
