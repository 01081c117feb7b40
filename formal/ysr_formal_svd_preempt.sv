module ysr_formal_svd_preempt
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
    input logic [TagCount-1:0] tag_pending,
    input logic preempt_enable,
    input logic [23:0] preempt_slack,
    input logic [YsrFormalCfg.num_contexts-1:0] preemptible,
    input logic jacobi_held,
    input logic [4:0] jacobi_held_sweeps,
    input logic save_issued_valid,
    input ctx_t save_issued_ctx,
    input logic save_cut_valid,
    input ctx_t save_cut_ctx,
    input logic save_done_valid,
    input ctx_t save_done_ctx,
    input logic restore_header_ok,
    input logic restore_header_bad
);

  `include "ysr_formal_svd_env.svh"

  // save pulses name a context
  always_comb begin
    if (rst_n) begin
      assume (!save_issued_valid || 32'(save_issued_ctx) < Contexts);
      assume (!save_cut_valid || 32'(save_cut_ctx) < Contexts);
      assume (!save_done_valid || 32'(save_done_ctx) < Contexts);
    end
  end

  // the save and restore paths are reached within the depth
  always_comb begin
    if (rst_n) begin
      job_suspended_reached : cover (job_suspended != '0);
      job_resumed_reached : cover (job_resumed != '0);
      save_cut_reached : cover (save_cut_count != '0);
      resumed_job_ranked : cover (job_resume && rank_start);
      resumed_job_released : cover (job_resume && dut.job_release);
    end
  end

endmodule
