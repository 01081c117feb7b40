module ysr_pd_cutoff
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned IndexW = FrameW
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cancel,
    input logic                         start,
    input logic       [FrameCountW-1:0] frames,
    input logic       [FrameCountW-1:0] lo_bound,
    input logic       [FrameCountW-1:0] hi_bound,
    input adapt_cfg_t                   adapt,

    // Doppler pass
    output logic               v_req_valid,
    output logic  [IndexW-1:0] v_req_rank [2],
    output logic  [IndexW-1:0] v_req_frame,
    input  logic               v_rsp_valid,
    input  iq16_t              v_rsp      [2],

    // scan
    output logic              eig_req_valid,
    output logic [IndexW-1:0] eig_req_rank,
    input  logic              eig_rsp_valid,
    input  logic [ Fp32W-1:0] eig_rsp,

    output logic                   pass_done,
    output logic                   done,
    output logic [FrameCountW-1:0] lo,
    output logic [FrameCountW-1:0] hi,

    // record beats
    input  logic                record_start,
    output logic                record_valid,
    input  logic                record_ready,
    output logic [AxiDataW-1:0] record_data,
    output logic                record_last
);

  localparam int unsigned Frames = Cfg.max_frames;
  localparam int unsigned AddrW = $clog2(Frames);
  localparam int unsigned PhaseDataW = 16;
  localparam int unsigned EntryW = 8 * RecordEntryBytes;
  localparam int unsigned EntriesPerBeat = AxiDataW / EntryW;
  localparam int unsigned EntryIndexW = $clog2(EntriesPerBeat);
  localparam int unsigned HeaderBeats = RecordHeaderBytes / AxiStrbW;
  localparam int unsigned ThresholdW = LogCodeW + 1;
  localparam int unsigned RecordAlignBytes = 256;
  localparam int unsigned RecordAlignShift = $clog2(RecordAlignBytes);
  localparam int unsigned RecordAlignBeats = RecordAlignBytes / AxiStrbW;

  typedef enum logic [3:0] {
    CutIdle,
    CutPass,
    CutPassDrain,
    CutPassEnd,
    CutScan,
    CutScanDrain,
    CutDone,
    CutHold,
    CutRecord
  } state_e;

  // one V response in the pass
  typedef struct packed {
    logic first;
    logic last;
    logic last_pair;
    logic keep_second;
    logic [IndexW-1:0] rank;
  } lag_tag_t;

  typedef struct packed {
    logic keep;
    logic last_pair;
    logic [IndexW-1:0] rank;
  } phase_tag_t;

  // header and entries, padded to 256 bytes
  function automatic logic [RecordBeatsW-1:0] record_beats(logic [FrameCountW-1:0] count);
    int unsigned bytes;
    bytes = RecordHeaderBytes + RecordEntryBytes * 32'(count) + RecordAlignBytes - 1;
    return RecordBeatsW'((bytes >> RecordAlignShift) * RecordAlignBeats);
  endfunction

  function automatic logic [LogCodeW-1:0] log_code(logic [Fp32W-1:0] value);
    if (value[Fp32W-1] || value[30:23] == '0) begin
      return '0;
    end
    return value[30:19];
  endfunction

  state_e                   state_q;
  logic                     pass_over_q;
  logic                     extension_on;
  logic                     clutter_on;
  logic   [FrameCountW-1:0] frames_q;
  logic   [FrameCountW-1:0] last_frame_q;
  logic   [FrameCountW-1:0] lo_bound_q;
  logic   [FrameCountW-1:0] lo_max_q;

  assign extension_on = adapt.depth_en || adapt.doppler_en || adapt.floor_en;
  assign clutter_on   = adapt.depth_en || adapt.doppler_en;

  // pass requests, rank pairs from LO to LO_MAX and frames 0 to N-1 per pair
  logic [FrameCountW-1:0] req_base_q;
  logic [FrameCountW-1:0] req_frame_q;
  logic [FrameCountW-1:0] req_second;
  logic                   req_pair_last;
  logic                   req_frame_last;

  assign req_second = req_base_q + 1'b1;
  assign req_pair_last = req_second >= lo_max_q;
  assign req_frame_last = req_frame_q == last_frame_q;

  assign v_req_valid = (state_q == CutPass) && !cancel;
  assign v_req_rank[0] = IndexW'(req_base_q);
  assign v_req_rank[1] = (req_second < frames_q) ? IndexW'(req_second) : IndexW'(req_base_q);
  assign v_req_frame = IndexW'(req_frame_q);

  // pass responses, counted in request order
  logic                       rsp_take;
  logic     [FrameCountW-1:0] rsp_base_q;
  logic     [FrameCountW-1:0] rsp_frame_q;
  lag_tag_t                   rsp_tag;

  assign rsp_take = v_rsp_valid && (state_q == CutPass || state_q == CutPassDrain) && !cancel;
  assign rsp_tag.first = rsp_frame_q == '0;
  assign rsp_tag.last = rsp_frame_q == last_frame_q;
  assign rsp_tag.last_pair = rsp_base_q + 1'b1 >= lo_max_q;
  assign rsp_tag.keep_second = rsp_base_q + 1'b1 <= lo_max_q;
  assign rsp_tag.rank = IndexW'(rsp_base_q);

  // lag-one products of both ranks and the phases
  logic                        phase_valid;
  logic                        phase_we;
  logic       [PhaseDataW-1:0] phase;
  phase_tag_t                  phase_tag;

  ysr_pd_cutoff_lag #(
      .lag_tag_t  (lag_tag_t),
      .phase_tag_t(phase_tag_t)
  ) u_lag (
      .clk        (clk),
      .rst_n      (rst_n),
      .cancel     (cancel),
      .in_valid   (rsp_take),
      .in_sample  (v_rsp),
      .in_tag     (rsp_tag),
      .phase_valid(phase_valid),
      .phase      (phase),
      .phase_tag  (phase_tag)
  );

  assign phase_we = phase_valid && phase_tag.keep;

  // eigenvalue reads: lambda_0 and lambda_{N-1} during the pass, so that the floor is known before the scan,
  // then the scan of ranks 0 to N-1
  logic                   in_pass;
  logic                   in_scan;
  logic                   end_req;
  logic [            1:0] end_req_q;
  logic [            1:0] end_rsp_q;
  logic                   end_known;
  logic [FrameCountW-1:0] scan_req_q;
  logic [FrameCountW-1:0] scan_rsp_q;
  logic                   eig_take;
  logic                   load_valid_q;
  logic                   load_end_q;
  logic                   load_first_q;
  logic                   load_last_q;
  logic [FrameCountW-1:0] load_index_q;
  logic [      Fp32W-1:0] load_value_q;
  logic [   LogCodeW-1:0] code_first_q;
  logic [   LogCodeW-1:0] code_last_q;

  assign in_pass = (state_q == CutPass) || (state_q == CutPassDrain);
  assign in_scan = (state_q == CutScan) || (state_q == CutScanDrain);
  assign end_req = in_pass && (end_req_q != 2'd2);
  assign end_known = end_rsp_q == 2'd2;
  assign eig_take = eig_rsp_valid && (in_pass || in_scan) && !cancel;

  assign eig_req_valid = (end_req || state_q == CutScan) && !cancel;
  always_comb begin
    if (in_pass) begin
      eig_req_rank = (end_req_q == '0) ? '0 : IndexW'(last_frame_q);
    end else begin
      eig_req_rank = IndexW'(scan_req_q);
    end
  end

  always_ff @(posedge clk) begin
    if (eig_rsp_valid) begin
      load_end_q   <= !end_known;
      load_first_q <= end_rsp_q == '0;
      load_last_q  <= scan_rsp_q == last_frame_q;
      load_index_q <= scan_rsp_q;
      load_value_q <= eig_rsp;
    end
    if (load_valid_q && load_end_q && load_first_q) begin
      code_first_q <= log_code(load_value_q);
    end
    if (load_valid_q && load_end_q && !load_first_q) begin
      code_last_q <= log_code(load_value_q);
    end
  end

  // noise floor and its threshold, settled three cycles after the read of lambda_{N-1}
  logic signed [ThresholdW-1:0] deep_floor;
  logic        [  LogCodeW-1:0] floor_q;
  logic        [  ThresholdW:0] floor_limit_q;

  assign deep_floor = $signed({1'b0, code_first_q}) - $signed({1'b0, adapt.floor_depth});

  always_ff @(posedge clk) begin
    if (deep_floor > $signed({1'b0, code_last_q})) begin
      floor_q <= LogCodeW'(deep_floor);
    end else begin
      floor_q <= code_last_q;
    end
    floor_limit_q <= (ThresholdW + 1)'(floor_q) + (ThresholdW + 1)'(adapt.noise_margin);
  end

  // the scan writes each eigenvalue into the array and reads the phase of its rank beside it
  logic scan_write;
  logic scan_read;

  assign scan_write = load_valid_q && !load_end_q;
  assign scan_read  = in_scan && !cancel;

  // record reads
  logic                   fill_q;
  logic [FrameCountW-1:0] fill_rank_q;
  logic [EntryIndexW-1:0] fill_entry_q;
  logic                   fill_read;
  logic                   fill_valid_q;
  logic                   fill_used_q;
  logic [EntryIndexW-1:0] fill_slot_q;
  logic                   fill_phase_q;

  assign fill_read = fill_q && !cancel;

  // arrays
  logic                  eig_en;
  logic                  eig_we;
  logic [     AddrW-1:0] eig_addr;
  logic [     Fp32W-1:0] eig_rdata;
  logic                  phase_en;
  logic [     AddrW-1:0] phase_addr;
  logic [PhaseDataW-1:0] phase_rdata;

  assign eig_we   = scan_write;
  assign eig_en   = scan_write || (fill_read && fill_rank_q < frames_q);
  assign eig_addr = scan_write ? AddrW'(load_index_q) : AddrW'(fill_rank_q);

  assign phase_en = phase_we || scan_read || (fill_read && fill_rank_q < frames_q);
  always_comb begin
    if (phase_we) begin
      phase_addr = AddrW'(phase_tag.rank);
    end else if (scan_read) begin
      phase_addr = AddrW'(scan_rsp_q);
    end else begin
      phase_addr = AddrW'(fill_rank_q);
    end
  end

  ysr_ram_sp #(
      .Depth(Frames),
      .Width(Fp32W)
  ) u_eig_ram (
      .clk  (clk),
      .en   (eig_en),
      .we   (eig_we),
      .addr (eig_addr),
      .wdata(load_value_q),
      .rdata(eig_rdata)
  );

  ysr_ram_sp #(
      .Depth(Frames),
      .Width(PhaseDataW)
  ) u_phase_ram (
      .clk  (clk),
      .en   (phase_en),
      .we   (phase_we),
      .addr (phase_addr),
      .wdata(phase),
      .rdata(phase_rdata)
  );

  // test stage 1: eigenvalue and phase of one rank
  logic                   t1_valid;
  logic                   t1_last;
  logic [FrameCountW-1:0] t1_rank;
  logic [      Fp32W-1:0] t1_value;
  logic [ PhaseDataW-1:0] t1_phase;

  always_ff @(posedge clk) begin
    t1_last  <= load_last_q;
    t1_rank  <= load_index_q;
    t1_value <= load_value_q;
    t1_phase <= phase_rdata;
  end

  // test stage 2: code, phase magnitude and rank windows
  logic                 t2_valid;
  logic                 t2_last;
  logic [   IndexW-1:0] t2_rank;
  logic [ LogCodeW-1:0] t2_code;
  logic [PhaseMagW-1:0] t2_magnitude;
  logic                 t2_in_lo_range;
  logic                 t2_above_lo_max;
  logic                 t2_below_hi;
  logic                 t1_in_lo_range;

  assign t1_in_lo_range = (t1_rank >= lo_bound_q) && (t1_rank <= lo_max_q);

  always_ff @(posedge clk) begin
    t2_last <= t1_last;
    t2_rank <= IndexW'(t1_rank);
    t2_code <= log_code(t1_value);
    if (!t1_in_lo_range) begin
      t2_magnitude <= '0;
    end else if (t1_phase[PhaseDataW-1]) begin
      t2_magnitude <= -PhaseMagW'($signed(t1_phase));
    end else begin
      t2_magnitude <= PhaseMagW'(t1_phase);
    end
    t2_in_lo_range  <= t1_in_lo_range;
    t2_above_lo_max <= t1_rank > lo_max_q;
    t2_below_hi     <= t1_rank < hi_bound;
  end

  // test stage 3: the three tests
  logic              t3_valid;
  logic              t3_last;
  logic [IndexW-1:0] t3_rank;
  logic              t3_lo_hit;
  logic              t3_hi_hit;
  logic              t3_above_lo_max;
  logic              depth_pass;
  logic              doppler_pass;
  logic              floor_pass;

  assign depth_pass   = ThresholdW'(code_first_q) >= ThresholdW'(t2_code) + ThresholdW'(adapt.clutter_depth);
  assign doppler_pass = t2_magnitude >= PhaseMagW'(adapt.doppler_threshold);
  assign floor_pass   = (ThresholdW + 1)'(t2_code) <= floor_limit_q;

  always_ff @(posedge clk) begin
    t3_last <= t2_last;
    t3_rank <= t2_rank;
    t3_lo_hit <= t2_in_lo_range && (!adapt.depth_en || depth_pass) && (!adapt.doppler_en || doppler_pass);
    t3_hi_hit <= adapt.floor_en && floor_pass && t2_below_hi;
    t3_above_lo_max <= t2_above_lo_max;
  end

  // first matches
  logic                   lo_found_q;
  logic                   hi_found_q;
  logic [FrameCountW-1:0] lo_q;
  logic [FrameCountW-1:0] hi_q;

  assign lo = lo_q;
  assign hi = hi_q;

  // record beats: header, eight ranks per beat, zeros to the 256-byte boundary
  logic [RecordBeatsW-1:0] beat_q;
  logic [RecordBeatsW-1:0] final_beat_q;
  logic                    send_q;
  logic [    AxiDataW-1:0] beat_data_q;
  logic                    send;
  logic                    beat_idle;
  logic [ FrameCountW-1:0] beat_base;

  assign send = record_valid && record_ready;
  assign beat_idle = (state_q == CutRecord) && !send_q && !fill_q && !fill_valid_q;
  assign beat_base = FrameCountW'(EntriesPerBeat * (32'(beat_q) - HeaderBeats));

  assign record_valid = send_q && !cancel;
  assign record_data = beat_data_q;
  assign record_last = send_q && (beat_q == final_beat_q);

  always_ff @(posedge clk) begin
    if (beat_idle) begin
      beat_data_q <= '0;
      if (beat_q == '0) begin
        beat_data_q[0+:32]  <= 32'(lo_q);
        beat_data_q[32+:32] <= 32'(hi_q);
        beat_data_q[64+:32] <= 32'(frames_q);
      end
    end
    if (fill_valid_q && fill_used_q) begin
      beat_data_q[EntryW*fill_slot_q+:32] <= eig_rdata;
      if (fill_phase_q) begin
        beat_data_q[EntryW*fill_slot_q+32+:32] <= 32'($signed(phase_rdata));
      end
    end
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CutIdle;
      pass_over_q <= 1'b0;
      frames_q <= '0;
      last_frame_q <= '0;
      lo_bound_q <= '0;
      lo_max_q <= '0;
      req_base_q <= '0;
      req_frame_q <= '0;
      rsp_base_q <= '0;
      rsp_frame_q <= '0;
      end_req_q <= '0;
      end_rsp_q <= '0;
      scan_req_q <= '0;
      scan_rsp_q <= '0;
      load_valid_q <= 1'b0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      lo_found_q <= 1'b0;
      hi_found_q <= 1'b0;
      lo_q <= '0;
      hi_q <= '0;
      beat_q <= '0;
      final_beat_q <= '0;
      send_q <= 1'b0;
      fill_q <= 1'b0;
      fill_rank_q <= '0;
      fill_entry_q <= '0;
      fill_valid_q <= 1'b0;
      fill_used_q <= 1'b0;
      fill_slot_q <= '0;
      fill_phase_q <= 1'b0;
    end else if (cancel) begin
      state_q <= CutIdle;
      load_valid_q <= 1'b0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      send_q <= 1'b0;
      fill_q <= 1'b0;
      fill_valid_q <= 1'b0;
    end else begin
      load_valid_q <= eig_take;
      t1_valid <= scan_write;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid;
      fill_valid_q <= fill_read;
      fill_used_q <= fill_rank_q < frames_q;
      fill_slot_q <= fill_entry_q;
      fill_phase_q <= (fill_rank_q >= lo_bound_q) && (fill_rank_q <= lo_max_q);

      if (rsp_take) begin
        if (rsp_tag.last) begin
          rsp_frame_q <= '0;
          rsp_base_q  <= rsp_base_q + FrameCountW'(2);
        end else begin
          rsp_frame_q <= rsp_frame_q + 1'b1;
        end
      end

      if (end_req && !cancel) begin
        end_req_q <= end_req_q + 1'b1;
      end
      if (eig_take) begin
        if (!end_known) begin
          end_rsp_q <= end_rsp_q + 1'b1;
        end else begin
          scan_rsp_q <= scan_rsp_q + 1'b1;
        end
      end

      if (t3_valid) begin
        if (!lo_found_q && t3_lo_hit) begin
          lo_found_q <= 1'b1;
          lo_q <= FrameCountW'(t3_rank);
        end
        if (!hi_found_q && t3_hi_hit && (lo_found_q || t3_above_lo_max)) begin
          hi_found_q <= 1'b1;
          hi_q <= FrameCountW'(t3_rank);
        end
      end

      unique case (state_q)
        CutIdle, CutDone, CutHold: begin
          if (state_q == CutDone) begin
            state_q <= CutHold;
          end
          if (start) begin
            frames_q <= frames;
            last_frame_q <= frames - 1'b1;
            lo_bound_q <= lo_bound;
            lo_max_q <= adapt.lo_max;
            req_base_q <= lo_bound;
            req_frame_q <= '0;
            rsp_base_q <= lo_bound;
            rsp_frame_q <= '0;
            end_req_q <= '0;
            end_rsp_q <= '0;
            scan_req_q <= '0;
            scan_rsp_q <= '0;
            lo_found_q <= 1'b0;
            hi_found_q <= 1'b0;
            lo_q <= clutter_on ? adapt.lo_max : lo_bound;
            hi_q <= hi_bound;
            final_beat_q <= record_beats(frames) - 1'b1;
            pass_over_q <= lo_bound > adapt.lo_max;
            state_q <= (lo_bound <= adapt.lo_max) ? CutPass : CutPassDrain;
          end else if (record_start && state_q != CutIdle) begin
            beat_q  <= '0;
            state_q <= CutRecord;
          end
        end
        CutPass: begin
          if (req_frame_last) begin
            req_frame_q <= '0;
            req_base_q  <= req_base_q + FrameCountW'(2);
            if (req_pair_last) begin
              state_q <= CutPassDrain;
            end
          end else begin
            req_frame_q <= req_frame_q + 1'b1;
          end
        end
        CutPassDrain: begin
          if (phase_valid && phase_tag.last_pair) begin
            pass_over_q <= 1'b1;
          end
          if ((pass_over_q || (phase_valid && phase_tag.last_pair)) && end_known) begin
            state_q <= CutPassEnd;
          end
        end
        CutPassEnd: begin
          state_q <= CutScan;
        end
        CutScan: begin
          scan_req_q <= scan_req_q + 1'b1;
          if (scan_req_q == last_frame_q) begin
            state_q <= CutScanDrain;
          end
        end
        CutScanDrain: begin
          if (t3_valid && t3_last) begin
            state_q <= CutDone;
          end
        end
        CutRecord: begin
          if (beat_idle) begin
            if (beat_q == '0 || beat_base >= frames_q) begin
              send_q <= 1'b1;
            end else begin
              fill_q <= 1'b1;
              fill_rank_q <= beat_base;
              fill_entry_q <= '0;
            end
          end
          if (fill_q) begin
            fill_rank_q  <= fill_rank_q + 1'b1;
            fill_entry_q <= fill_entry_q + 1'b1;
            if (fill_entry_q == EntryIndexW'(EntriesPerBeat - 1)) begin
              fill_q <= 1'b0;
            end
          end
          if (fill_valid_q && fill_slot_q == EntryIndexW'(EntriesPerBeat - 1)) begin
            send_q <= 1'b1;
          end
          if (send) begin
            send_q <= 1'b0;
            beat_q <= beat_q + 1'b1;
            if (record_last) begin
              state_q <= CutIdle;
            end
          end
        end
        default: state_q <= CutIdle;
      endcase
    end
  end

  assign pass_done = (state_q == CutPassEnd) && !cancel;
  assign done = (state_q == CutDone) && !cancel;

`ifndef SYNTHESIS
  logic bounds_legal;

  assign bounds_legal = (lo_bound <= adapt.lo_max) && (adapt.lo_max < hi_bound) && (hi_bound <= frames);

  start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> state_q == CutIdle || state_q == CutDone || state_q == CutHold);

  start_with_ordered_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> lo_bound < hi_bound && hi_bound <= frames);

  start_with_legal_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && extension_on |-> bounds_legal && frames != '0 && 32'(frames) <= Frames);

  record_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) record_start |-> state_q == CutDone || state_q == CutHold);

  pass_requests_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_req_valid |-> state_q == CutPass && req_base_q <= lo_max_q && 32'(v_req_rank[1]) < 32'(frames_q));

  eigenvalue_requests_in_pass_and_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      eig_req_valid |-> (in_pass && end_req_q < 2'd2) || (state_q == CutScan && scan_req_q < frames_q));

  floor_known_before_scan :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CutScan |-> end_known);

  phase_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) phase_valid |-> state_q == CutPass || state_q == CutPassDrain);

  lo_within_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) done && extension_on |-> lo_bound_q <= lo && lo <= lo_max_q);

  hi_within_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) done && extension_on |-> lo < hi && hi <= hi_bound);

  // a cancel withdraws a beat that waits for ready
  record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready && !cancel |=> cancel || (record_valid && $stable(
      record_data
  ) && $stable(
      record_last
  )));
`endif

endmodule
