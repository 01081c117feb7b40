module ysr_jacobi #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter type bank_req_t = ysr_jacobi_pkg::bank_req_t,
    parameter type bank_rsp_t = ysr_jacobi_pkg::bank_rsp_t
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // job
    input  logic                                                    start_valid,
    output logic                                                    start_ready,
    input  logic                       [ ysr_jacobi_pkg::SizeW-1:0] start_size,
    input  logic                       [                      31:0] start_threshold,
    input  logic                       [                      31:0] start_tolerance,
    input  logic                       [                       4:0] start_sweep_limit,
    input  logic                                                    start_resume,
    input  ysr_svd_pkg::solver_state_t                              start_state,
    input  logic                                                    kill,
    output logic                                                    done,
    output logic                       [                       4:0] done_sweeps,
    output logic                       [                      31:0] done_offdiag,
    output logic                                                    stopped,
    output logic                                                    busy,
    // hold at a sweep end, save and restore
    input  logic                                                    hold_request,
    output logic                                                    held,
    output ysr_svd_pkg::solver_state_t                              held_state,
    output logic                                                    save_valid,
    input  logic                                                    save_ready,
    output logic                       [     ysr_pkg::AxiDataW-1:0] save_data,
    output logic                                                    save_last,
    input  logic                                                    hold_release,
    input  logic                                                    hold_continue,
    input  logic                                                    restore_valid,
    output logic                                                    restore_ready,
    input  logic                       [     ysr_pkg::AxiDataW-1:0] restore_data,
    // store
    output logic                                                    solver_active,
    output bank_req_t                                               a_req,
    input  bank_rsp_t                                               a_rsp,
    output bank_req_t                                               v_req,
    input  bank_rsp_t                                               v_rsp,
    output logic                                                    d_wr_valid,
    output logic                       [ysr_jacobi_pkg::BlockW-1:0] d_wr_block,
    output logic                       [                      31:0] d_wr_data        [2],
    output logic                                                    map_reverse,
    output logic                       [ ysr_jacobi_pkg::SizeW-1:0] map_size,
    // statistics
    output logic                       [                      31:0] stat_steps,
    output logic                       [                      31:0] stat_skips,
    output logic                       [                      31:0] stat_cycles,
    output logic                       [                      31:0] stat_equal
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned BlocksMax = Cfg.max_frames / 2;
  localparam int unsigned ColGroups = (BlocksMax + BankGroups - 1) / BankGroups;
  localparam int unsigned Units = Cfg.rot_lanes / LanesPerUnit;

  typedef logic [BlockW-1:0] block_t;

  // job registers
  state_e state;
  state_e after_drain;
  logic [SizeW-1:0] size;
  logic [SizeW-1:0] size_padded;
  block_t blocks;
  logic [31:0] threshold;
  logic [31:0] tolerance;
  logic [4:0] sweep_limit;
  logic [4:0] sweeps;
  logic [SizeW-1:0] step;
  logic odd;
  block_t pairs;
  logic forward;
  logic [31:0] skip_level;
  logic [31:0] stop_level;
  logic [31:0] sweep_max;
  logic [7:0] drain_count;
  logic step_begin;
  logic [31:0] trace_value;

  // The per-bank flags of the store side are cleared at the clock edge by a registered copy of rst_n, so that
  // their reset has no recovery path from the port and no register of the unit drives an asynchronous clear.
  // The copy is released two cycles after rst_n, and start_ready waits for it.
  logic bank_rst_n;

  ysr_sync u_bank_reset (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n      (bank_rst_n)
  );

  // issue and address generation
  item_t issue;
  item_t item_return;
  item_t item_data;
  entry_t read_entry[Units][EntriesPerUnit];
  logic [Banks-1:0] read_a;
  logic [Banks-1:0] read_v;
  logic [Banks-1:0] copy_read;
  bank_addr_t copy_read_addr;
  logic phase_last;
  logic step_issued;
  logic param_reads_idle;
  logic a_landed;
  logic v_landed;
  logic reserve;
  item_t save_item;
  entry_t save_entry[EntriesPerUnit];

  ysr_jacobi_issue #(
      .ColGroups(ColGroups),
      .Units    (Units)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_rst_n      (bank_rst_n),
      .kill            (kill),
      .state           (state),
      .restart         (step_begin),
      .size_padded     (size_padded),
      .blocks          (blocks),
      .odd             (odd),
      .pairs           (pairs),
      .forward         (forward),
      .reserve         (reserve),
      .save_item       (save_item),
      .save_entry      (save_entry),
      .issue           (issue),
      .item_return     (item_return),
      .item_data       (item_data),
      .read_entry      (read_entry),
      .read_a          (read_a),
      .read_v          (read_v),
      .copy_read       (copy_read),
      .copy_read_addr  (copy_read_addr),
      .phase_last      (phase_last),
      .step_issued     (step_issued),
      .param_reads_idle(param_reads_idle),
      .a_landed        (a_landed),
      .v_landed        (v_landed)
  );

  // rotations, block units and parameter unit
  store_word_t data[Units][EntriesPerUnit];
  cfp32_t result[Units][EntriesPerUnit];
  item_t applied;
  logic param_valid;
  logic [BlockW:0] param_index;
  logic [31:0] param_app;
  logic [31:0] param_aqq;
  logic [31:0] param_magnitude;
  cfp32_t param_offdiag;
  logic param_skip;
  logic param_equal;
  logic rotations_settled;

  ysr_jacobi_apply #(
      .BlocksMax(BlocksMax),
      .Units    (Units)
  ) u_apply (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill             (kill),
      .flush            (kill || (state == StIdle)),
      .item_return      (item_return),
      .item_data        (item_data),
      .data             (data),
      .skip_level       (skip_level),
      .result           (result),
      .applied          (applied),
      .param_valid      (param_valid),
      .param_index      (param_index),
      .param_app        (param_app),
      .param_aqq        (param_aqq),
      .param_magnitude  (param_magnitude),
      .param_offdiag    (param_offdiag),
      .param_skip       (param_skip),
      .param_equal      (param_equal),
      .reserve          (reserve),
      .rotations_settled(rotations_settled)
  );

  // save read-out and restore write-back
  logic save_empty;
  logic restore_done;
  logic restore_write;
  image_block_t restore_block;
  logic [ImageHalfW-1:0] restore_words;

  ysr_jacobi_save #(
      .ColGroups(ColGroups)
  ) u_save (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (kill),
      .state        (state),
      .blocks       (blocks),
      .save_item    (save_item),
      .save_entry   (save_entry),
      .data         (data[0]),
      .save_valid   (save_valid),
      .save_ready   (save_ready),
      .save_data    (save_data),
      .save_last    (save_last),
      .save_empty   (save_empty),
      .restore_valid(restore_valid),
      .restore_ready(restore_ready),
      .restore_data (restore_data),
      .restore_done (restore_done),
      .restore_write(restore_write),
      .restore_block(restore_block),
      .restore_words(restore_words)
  );

  // store access and write-back
  logic [31:0] trace;

  ysr_jacobi_access #(
      .ColGroups (ColGroups),
      .Units     (Units),
      .bank_req_t(bank_req_t),
      .bank_rsp_t(bank_rsp_t)
  ) u_access (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_rst_n    (bank_rst_n),
      .kill          (kill),
      .idle          (state == StIdle),
      .size          (size),
      .size_padded   (size_padded),
      .issue         (issue),
      .item_data     (item_data),
      .read_entry    (read_entry),
      .read_a        (read_a),
      .read_v        (read_v),
      .copy_read     (copy_read),
      .copy_read_addr(copy_read_addr),
      .applied       (applied),
      .result        (result),
      .param_valid   (param_valid),
      .param_index   (param_index),
      .param_app     (param_app),
      .param_aqq     (param_aqq),
      .param_offdiag (param_offdiag),
      .restore_write (restore_write),
      .restore_block (restore_block),
      .restore_words (restore_words),
      .data          (data),
      .trace         (trace),
      .a_req         (a_req),
      .a_rsp         (a_rsp),
      .v_req         (v_req),
      .v_rsp         (v_rsp),
      .d_wr_valid    (d_wr_valid),
      .d_wr_block    (d_wr_block),
      .d_wr_data     (d_wr_data)
  );

  // skip and stop levels
  logic [31:0] skip_product;
  logic [31:0] stop_product;

  ysr_fp_mul u_skip_level (
      .clk(clk),
      .a  (threshold),
      .b  (trace),
      .y  (skip_product)
  );

  ysr_fp_mul u_stop_level (
      .clk(clk),
      .a  (tolerance),
      .b  (trace),
      .y  (stop_product)
  );

  // sequencing
  logic   last_step;
  logic   step_settled;
  block_t next_pairs;

  assign last_step = (step == size_padded - 1);
  assign next_pairs = odd ? blocks : blocks - 1'b1;

  // a step ends when its writes have landed and the next step's rotations are in the copies
  assign step_settled = rotations_settled && a_landed && (!last_step || v_landed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      after_drain <= StIdle;
      size <= '0;
      size_padded <= '0;
      blocks <= '0;
      threshold <= '0;
      tolerance <= '0;
      sweep_limit <= '0;
      sweeps <= '0;
      step <= '0;
      odd <= 1'b0;
      pairs <= '0;
      forward <= 1'b0;
      skip_level <= '0;
      stop_level <= '0;
      sweep_max <= '0;
      drain_count <= '0;
      step_begin <= 1'b0;
      trace_value <= '0;
      held <= 1'b0;
      done <= 1'b0;
      done_sweeps <= '0;
      done_offdiag <= '0;
      stopped <= 1'b0;
      map_reverse <= 1'b0;
      map_size <= '0;
      stat_steps <= '0;
      stat_skips <= '0;
      stat_cycles <= '0;
      stat_equal <= '0;
    end else begin
      done <= 1'b0;
      stopped <= 1'b0;
      step_begin <= 1'b0;
      held <= 1'b0;
      if (drain_count != 0) begin
        drain_count <= drain_count - 1'b1;
      end
      if (state != StIdle) begin
        stat_cycles <= stat_cycles + 1;
      end
      if (param_valid) begin
        if (param_skip) begin
          stat_skips <= stat_skips + 1;
        end
        if (param_equal) begin
          stat_equal <= stat_equal + 1;
        end
        if (fp_less(sweep_max, param_magnitude)) begin
          sweep_max <= param_magnitude;
        end
      end

      unique case (state)
        StIdle: begin
          if (start_valid && start_ready) begin
            size <= start_size;
            size_padded <= start_size + SizeW'(start_size[0]);
            blocks <= block_t'((32'(start_size) + 1) >> 1);
            threshold <= start_threshold;
            tolerance <= start_tolerance;
            sweep_limit <= start_sweep_limit;
            sweeps <= '0;
            sweep_max <= '0;
            stat_steps <= '0;
            stat_skips <= '0;
            stat_cycles <= '0;
            stat_equal <= '0;
            state <= StConvert;
            // a resumed job writes the saved blocks back and goes on with the next sweep
            if (start_resume) begin
              sweeps <= start_state.sweeps;
              trace_value <= start_state.trace;
              skip_level <= start_state.skip_level;
              stop_level <= start_state.stop_level;
              stat_steps <= start_state.steps;
              stat_skips <= start_state.skips;
              stat_equal <= start_state.equal;
              step <= '0;
              odd <= 1'b0;
              pairs <= block_t'((32'(start_size) + 1) >> 1);
              state <= StRestore;
            end
          end
        end

        StRestore: begin
          if (restore_done) begin
            drain_count <= 8'(RestoreDrain);
            after_drain <= StParam;
            state <= StDrain;
          end
        end

        StConvert: begin
          if (phase_last) begin
            drain_count <= 8'(SolverReadLatency + FpFromFixedLatency + 2 * FpMulLatency + 8);
            after_drain <= StTrace;
            state <= StDrain;
          end
        end

        StTrace: begin
          trace_value <= trace;
          skip_level <= skip_product;
          stop_level <= stop_product;
          step <= '0;
          odd <= 1'b0;
          pairs <= blocks;
          state <= StParam;
        end

        // the first step of a sweep reads its diagonal blocks from the store
        StParam: begin
          if (phase_last) begin
            state <= StParamWait;
          end
        end

        StParamWait: begin
          if (param_reads_idle && rotations_settled) begin
            forward <= !last_step;
            state   <= StStep;
          end
        end

        StStep: begin
          if (step_issued && step_settled) begin
            stat_steps <= stat_steps + 1;
            if (last_step) begin
              step <= '0;
              odd <= 1'b0;
              pairs <= blocks;
              sweeps <= sweeps + 1'b1;
              sweep_max <= '0;
              if ((sweep_max[30:0] == '0) || fp_less(
                      sweep_max, stop_level
                  ) || (sweeps + 1'b1 >= sweep_limit)) begin
                done_sweeps <= sweeps + 1'b1;
                done_offdiag <= sweep_max;
                map_reverse <= ~sweeps[0];
                map_size <= size_padded;
                state <= StDiagOut;
              end else if (hold_request) begin
                held  <= 1'b1;
                state <= StHold;
              end else begin
                state <= StParam;
              end
            end else begin
              step <= step + 1'b1;
              odd <= ~odd;
              pairs <= next_pairs;
              forward <= (step + 1'b1 != size_padded - 1);
              step_begin <= 1'b1;
            end
          end
        end

        StDrain: begin
          if (drain_count == 0) begin
            state <= after_drain;
          end
        end

        StDiagOut: begin
          if (phase_last) begin
            state <= StCopy;
          end
        end

        StCopy: begin
          if (phase_last) begin
            drain_count <= 8'(SolverReadLatency + 4);
            after_drain <= StFinish;
            state <= StDrain;
          end
        end

        StFinish: begin
          done  <= 1'b1;
          state <= StIdle;
        end

        // the store is handed over on a release, and a continue runs the next sweep as if nothing happened
        StHold: begin
          if (hold_continue) begin
            state <= StParam;
          end else if (hold_release) begin
            state <= StIdle;
          end
        end

        default: state <= StIdle;
      endcase

      // a kill in StFinish ends the job stopped, without its done
      if (kill && state != StIdle) begin
        state <= StIdle;
        done <= 1'b0;
        stopped <= 1'b1;
        held <= 1'b0;
        drain_count <= '0;
      end
    end
  end

  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= bank_rst_n;
    end
  end

  assign start_ready = out_of_reset && (state == StIdle);

  assign held_state = '{
          sweeps: sweeps,
          trace: trace_value,
          skip_level: skip_level,
          stop_level: stop_level,
          steps: stat_steps,
          skips: stat_skips,
          equal: stat_equal
      };
  assign busy = (state != StIdle);
  assign solver_active = busy;

  // the bank map keeps at most four block units apart, and the item arithmetic shifts by the unit count
  if (Cfg.rot_lanes != 4 && Cfg.rot_lanes != 8 && Cfg.rot_lanes != 16) begin : g_lanes_unsupported
    $error("ysr_jacobi: rot_lanes must be 4, 8 or 16");
  end

  banks_out_of_reset_first :
  assert property (@(posedge clk) disable iff (!rst_n) start_ready |-> bank_rst_n);

  ready_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_ready |-> !busy);

  one_ending_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && stopped) && !(held && (done || stopped)));

  kill_stops_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) (kill && busy) |=> !busy && stopped);

  size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_valid && start_ready) |-> (start_size >= 2) && (32'(start_size) <= Cfg.max_frames));

  // a hold leaves nothing in flight and every write landed
  held_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      held |-> (state == StHold) && a_landed && v_landed && rotations_settled && !param_valid && save_empty);

  hold_pulses_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hold_release || hold_continue) |-> (state == StHold || kill) && !(hold_release && hold_continue));

  // the restore writes are the only store writes of their phase
  restore_writes_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_write |-> !param_valid && !applied.valid && !issue.valid);

  // the stop test sees every rotation of the sweep
  sweep_end_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == StStep && step_issued && step_settled && last_step) |-> !param_valid);

endmodule
