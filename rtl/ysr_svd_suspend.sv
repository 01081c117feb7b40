module ysr_svd_suspend
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts
) (
    input logic clk,
    input logic rst_n,

    input logic                kill_valid,
    input ctx_t                kill_ctx,
    input logic [Contexts-1:0] dead,
    input logic                save_done_valid,
    input ctx_t                save_done_ctx,

    // the running job's save and its hand-over
    input logic                    save_begin,
    input logic                    suspend,
    input ctx_t                    job_ctx,
    input logic [FrameNumberW-1:0] job_first_frame,
    input logic [       RingW-1:0] job_ring_base,
    input logic [             4:0] job_sweeps,

    // a resumed job takes its record, and a finished run clear drops it
    input logic                take,
    input logic [Contexts-1:0] drop,

    output logic [    Contexts-1:0] suspended,
    output logic [    Contexts-1:0] resumable,
    output logic [    Contexts-1:0] save_open,
    output logic [FrameNumberW-1:0] first_frame[Contexts],
    output logic [       RingW-1:0] ring_base  [Contexts],
    output logic [             4:0] sweeps     [Contexts]
);

  logic [Contexts-1:0] suspended_q;
  logic [Contexts-1:0] answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      suspended_q <= '0;
      answered_q  <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        logic own_job;
        own_job = (job_ctx == ctx_t'(c));

        // answered once the last write response of the save is back
        if (save_begin && own_job) begin
          answered_q[c] <= 1'b0;
        end else if (save_done_valid && (save_done_ctx == ctx_t'(c))) begin
          answered_q[c] <= 1'b1;
        end

        // a kill drops the job at once, even in the cycle of its hand-over
        if ((kill_valid && (kill_ctx == ctx_t'(c))) || drop[c]) begin
          suspended_q[c] <= 1'b0;
        end else if (suspend && own_job) begin
          suspended_q[c] <= 1'b1;
        end else if (take && own_job) begin
          suspended_q[c] <= 1'b0;
        end
      end
    end
  end

  // the record of the job, read when it resumes and for the header check
  always_ff @(posedge clk) begin
    for (int c = 0; c < Contexts; c++) begin
      if (suspend && (job_ctx == ctx_t'(c))) begin
        first_frame[c] <= job_first_frame;
        ring_base[c] <= job_ring_base;
        sweeps[c] <= job_sweeps;
      end
    end
  end

  assign suspended = suspended_q;
  assign resumable = suspended_q & answered_q;

  // a run clear keeps the frames of a suspended job until its save is answered, unless the context is dead
  assign save_open = suspended_q & ~answered_q & ~dead;

`ifndef SYNTHESIS
  one_job_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) suspend |-> !suspended_q[job_ctx])
  else $error("ysr_svd_suspend: a second job of a context was suspended");

  take_only_resumable :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> resumable[job_ctx] || !suspended_q[job_ctx])
  else $error("ysr_svd_suspend: a job resumed before its save was answered");

  no_take_and_suspend :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && suspend));
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      one_job_per_context_proof : assert (!suspend || !suspended_q[job_ctx]);
      take_only_resumable_proof : assert (!take || resumable[job_ctx] || !suspended_q[job_ctx]);
    end
  end
`endif

endmodule
