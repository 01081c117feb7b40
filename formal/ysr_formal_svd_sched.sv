module ysr_formal_svd_sched
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [YsrFormalCfg.num_contexts-1:0] run,
    input logic [YsrFormalCfg.num_contexts-1:0] dead,
    input svd_cfg_t svd_cfg[YsrFormalCfg.num_contexts],
    input acq_cfg_t acq_cfg[YsrFormalCfg.num_contexts],
    input logic [WeightW-1:0] weight[YsrFormalCfg.num_contexts],
    input logic [RingCountW-1:0] ring_frames[YsrFormalCfg.num_contexts],
    input logic kill_valid,
    input ctx_t kill_ctx,
    input logic frame_valid,
    input frame_event_t frame_event,
    input logic gram_done,
    input logic gram_tile_done,
    input logic jacobi_start_ready,
    input logic jacobi_done,
    input logic [4:0] jacobi_sweeps,
    input logic [Fp32W-1:0] jacobi_offdiag,
    input logic rank_done,
    input logic image_done,
    input filter_cfg_t filter_cfg[YsrFormalCfg.num_contexts],
    input adapt_cfg_t adapt_cfg[YsrFormalCfg.num_contexts],
    input logic cutoff_pass_done,
    input logic cutoff_done,
    input logic [FrameCountW-1:0] cutoff_lo,
    input logic [FrameCountW-1:0] cutoff_hi,
    input logic recon_idle,
    input logic filt_done,
    input logic [YsrFormalCfg.num_contexts-1:0] reads_pending,
    input logic [TagCount-1:0] tag_pending
);

  // preemption off
  wire preempt_enable = 1'b0;
  wire [23:0] preempt_slack = '0;
  wire [YsrFormalCfg.num_contexts-1:0] preemptible = '0;
  wire jacobi_held = 1'b0;
  wire [4:0] jacobi_held_sweeps = '0;
  wire save_issued_valid = 1'b0;
  wire ctx_t save_issued_ctx = '0;
  wire save_cut_valid = 1'b0;
  wire ctx_t save_cut_ctx = '0;
  wire save_done_valid = 1'b0;
  wire ctx_t save_done_ctx = '0;
  wire restore_header_ok = 1'b0;
  wire restore_header_bad = 1'b0;

  `include "ysr_formal_svd_env.svh"

  // ring frames of each context since its run was set, released against the hops of completed jobs
  logic [Contexts-1:0] clean;
  logic [Contexts-1:0] lost;
  logic [Contexts-1:0] raced;
  logic [Contexts-1:0] completed;
  logic [Contexts-1:0][CountW-1:0] credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean <= '0;
      lost <= '0;
      raced <= '0;
      completed <= '0;
      credit <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (run_set[c]) begin
          clean[c] <= 1'b1;
          lost[c] <= 1'b0;
          raced[c] <= 1'b0;
          completed[c] <= 1'b0;
          credit[c] <= '0;
        end else begin
          if (!run[c] || dut.stopping_q[c]) begin
            clean[c] <= 1'b0;
          end
          // a kill in the cycle that selects the context's job does not abort it
          if (kill_valid && 32'(kill_ctx) == 32'(c) && dut.do_select &&
              32'(dut.select_ctx) == 32'(c)) begin
            raced[c] <= 1'b1;
          end
          if (dut.job_is[c] && dut.job_aborted_q) begin
            lost[c] <= 1'b1;
          end
          if (job_completed[c]) begin
            completed[c] <= 1'b1;
          end
          credit[c] <= credit[c] + (job_completed[c] ? CountW'(dut.job_hop_q) : '0) -
              ((release_valid && 32'(release_data.ctx) == 32'(c)) ? CountW'(release_data.count) : '0);
        end
      end
    end
  end

  // proof
  for (genvar c = 0; c < int'(Contexts); c++) begin : g_context
    logic active;
    logic checked;
    assign active = dut.job_is[c] || lost[c];
    logic tracked;
    assign checked = clean[c] && run[c] && !dut.stopping_q[c];
    assign tracked = clean[c] && !dut.stopping_q[c];

    always_comb begin
      if (rst_n) begin
        release_after_completion : assert (!checked || !credit[c][CountW-1]);
        release_backlog : assert (!checked || credit[c] == in_ring[c] - CountW'(dut.held_q[c]));
        run_is_clean : assert (!(run[c] && run_last[c]) || clean[c]);
        stop_after_run : assert (!dut.stopping_q[c] || !run[c]);
        abort_only_by_kill :
        assert (!tracked || !(lost[c] || dut.job_is[c] && dut.job_aborted_q) || killed[c]);
        killed_job_ends :
        assert (!killed[c] || !(dut.job_is[c] && !dut.job_aborted_q) || dut.phase_q == 3'd6 ||
                raced[c]);
        lost_job_not_restarted : assert (!lost[c] || !(dut.job_is[c] && !dut.job_aborted_q));
        ensembles_counted :
        assert (!tracked || CountW'(dut.held_q[c]) + CountW'(dut.u_ring.to_ready_q[c]) ==
                CountW'(svd_cfg[c].frames) +
                (CountW'(dut.ready_q[c]) + CountW'(active)) * CountW'(svd_cfg[c].hop));
        to_ready_in_range :
        assert (!tracked || (dut.u_ring.to_ready_q[c] != '0 && dut.u_ring.to_ready_q[c] <= svd_cfg[c].frames &&
                             (dut.ready_q[c] == '0 && !active && !completed[c] ||
                              dut.u_ring.to_ready_q[c] <= svd_cfg[c].hop)));
        ring_within_size : assert (!checked || in_ring[c] <= CountW'(ring_frames[c]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      job_settings_match :
      assert (!dut.job_active || dut.job_aborted_q || !clean[dut.job_ctx] || !run[dut.job_ctx] || dut.stopping_q[dut.job_ctx] ||
              (dut.job_hop_q == svd_cfg[dut.job_ctx].hop &&
               job_frames == svd_cfg[dut.job_ctx].frames));
      job_context_in_range : assert (32'(job_ctx) < Contexts);
      // with the preemption inputs off no job is held, saved or resumed
      preemption_off :
      assert (dut.suspended == '0 && !dut.job_resume && !dut.suspending && 32'(dut.phase_q) < 8);
      job_hop_within_frames :
      assert (!dut.job_active ||
              (dut.job_hop_q != '0 && dut.job_hop_q <= job_frames && job_frames != '0));
    end
  end

`ifdef KILL_CHECK
  // a kill of the running or starting job's context aborts that job in the next cycle
  logic kill_on_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_on_job <= 1'b0;
    end else begin
      kill_on_job <= kill_valid &&
          ((dut.job_active && dut.phase_q != 3'd6 && kill_ctx == job_ctx) ||
           (dut.do_select && kill_ctx == dut.select_ctx));
    end
  end

  always_comb begin
    if (rst_n) begin
      kill_aborts_job : assert (!kill_on_job || dut.job_aborted_q);
    end
  end
`endif

endmodule
