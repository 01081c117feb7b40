module ysr_svd_vtime
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ WeightW-1:0] weight   [Contexts],
    input logic [Contexts-1:0] run_set,
    input logic [Contexts-1:0] backlog,
    input logic [Contexts-1:0] candidate,
    input logic [Contexts-1:0] running,

    input logic job_active,
    input logic job_end,
    input ctx_t job_ctx,
    input logic select_allowed,

    output logic                 do_select,
    output logic [CtxIndexW-1:0] select_index,

    input  logic                preempt_enable,
    input  logic [        23:0] preempt_slack,
    input  logic [Contexts-1:0] preemptible,
    output logic                preempt_wanted
);

  localparam int unsigned TreeLatency = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int unsigned SettleW = 3;
  localparam logic [VirtualTimeW-1:0] TimeMax = '1;
  localparam int unsigned SlackW = 24;
  localparam int unsigned SlackHalfW = SlackW / 2;
  localparam int unsigned SlackHalfProductW = SlackHalfW + StrideW;
  localparam int unsigned SlackTimeW = SlackW + StrideW;

  logic [VirtualTimeW-1:0] vtime_q   [Contexts];
  logic [    Contexts-1:0] pending_q;
  logic [    Contexts-1:0] backlog_q;
  logic [     SettleW-1:0] settle_q;
  logic [VirtualTimeW-1:0] charge_q;
  logic [     StrideW-1:0] stride_q;
  logic [     StrideW-1:0] stride_rom[     256];

  for (genvar w = 0; w < 256; w++) begin : g_stride
    assign stride_rom[w] = stride_of(w);
  end

  // selectable contexts and those that set the floor
  logic [Contexts-1:0] eligible;
  logic [Contexts-1:0] others;
  logic [Contexts-1:0] minimum_set;

  assign eligible = candidate & ~pending_q;
  assign minimum_set = backlog & ~pending_q;

  // The running context is left out of the selection tree, so that during a job the tree gives the least
  // value among the others. The engine is idle for the whole settling time before a selection, so selection
  // sees the same set as before.
  assign others = eligible & ~running;

  // least virtual time among eligible and among settled backlogged contexts
  logic                    select_valid;
  logic [VirtualTimeW-1:0] select_value;
  logic                    floor_valid;
  logic [VirtualTimeW-1:0] floor_value;
  logic [   CtxIndexW-1:0] floor_index;

  ysr_min_tree #(
      .Count(Contexts),
      .Width(VirtualTimeW)
  ) u_select_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(others),
      .in_value(vtime_q),
      .out_valid(select_valid),
      .out_value(select_value),
      .out_index(select_index)
  );

  ysr_min_tree #(
      .Count(Contexts),
      .Width(VirtualTimeW)
  ) u_floor_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(minimum_set),
      .in_value(vtime_q),
      .out_valid(floor_valid),
      .out_value(floor_value),
      .out_index(floor_index)
  );

  // one action per cycle
  logic settled;
  logic do_charge;
  logic do_lift;
  logic do_normalize;

  assign settled = (settle_q == SettleW'(TreeLatency + 1));
  assign do_charge = job_end;
  assign do_lift = !do_charge && settled && (pending_q != '0);
  assign do_normalize = !do_charge && settled && (pending_q == '0) && floor_valid && (floor_value != '0);
  assign do_select = !do_charge && settled && (pending_q == '0) && !(floor_valid && floor_value != '0) &&
      select_allowed && select_valid && eligible[select_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        vtime_q[c] <= '0;
      end
      pending_q <= '0;
      backlog_q <= '0;
      settle_q  <= '0;
    end else begin
      backlog_q <= backlog;

      // a context that becomes backlogged or starts running waits for its lift
      pending_q <= (pending_q | (backlog & ~backlog_q) | run_set) & ~(do_lift ? pending_q : '0);

      if (do_charge || do_lift || do_normalize || (backlog != backlog_q) || (run_set != '0)) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + 1'b1;
      end

      for (int c = 0; c < Contexts; c++) begin
        if (do_charge && (job_ctx == ctx_t'(c))) begin
          vtime_q[c] <= (vtime_q[c] > TimeMax - charge_q) ? TimeMax : vtime_q[c] + charge_q;
        end else if (do_lift && pending_q[c] && floor_valid && (vtime_q[c] < floor_value)) begin
          vtime_q[c] <= floor_value;
        end else if (do_normalize) begin
          vtime_q[c] <= (vtime_q[c] > floor_value) ? vtime_q[c] - floor_value : '0;
        end
      end
    end
  end

  // charge of the running job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= '0;
      stride_q <= '0;
    end else if (do_select) begin
      charge_q <= '0;
      stride_q <= stride_rom[weight[select_index]];
    end else if (job_active && !do_charge) begin
      charge_q <= charge_q + VirtualTimeW'(stride_q);
    end
  end

  // preemption test: some other context lies more than SLACK strides of the running context behind it
  logic                         enable_q;
  logic [         Contexts-1:0] preemptible_q;
  logic [           SlackW-1:0] slack_q;
  logic [SlackHalfProductW-1:0] slack_low_q;
  logic [SlackHalfProductW-1:0] slack_high_q;
  logic [       SlackTimeW-1:0] slack_time_q;
  logic                         other_valid_q;
  logic [       VirtualTimeW:0] waiting_time_q;
  logic [       VirtualTimeW:0] running_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      preemptible_q <= '0;
      slack_q <= '0;
      slack_low_q <= '0;
      slack_high_q <= '0;
      slack_time_q <= '0;
      other_valid_q <= 1'b0;
      waiting_time_q <= '0;
      running_time_q <= '0;
      preempt_wanted <= 1'b0;
    end else begin
      enable_q <= preempt_enable;
      preemptible_q <= preemptible;
      slack_q <= preempt_slack;
      slack_low_q <= slack_q[SlackHalfW-1:0] * stride_q;
      slack_high_q <= slack_q[SlackW-1:SlackHalfW] * stride_q;
      slack_time_q <= SlackTimeW'(slack_low_q) + (SlackTimeW'(slack_high_q) << SlackHalfW);
      other_valid_q <= select_valid;
      waiting_time_q <= (VirtualTimeW + 1)'(select_value) + (VirtualTimeW + 1)'(slack_time_q);
      running_time_q <= (VirtualTimeW + 1)'(vtime_q[job_ctx]) + (VirtualTimeW + 1)'(charge_q);
      preempt_wanted <= enable_q && preemptible_q[job_ctx] && other_valid_q && (waiting_time_q < running_time_q);
    end
  end

  // the floor needs only the least value
  logic unused_floor;
  assign unused_floor = ^floor_index;

  // each selection is charged once, at its end or at its hand-over
  logic charged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q <= 1'b1;
    end else if (do_select) begin
      charged_q <= 1'b0;
    end else if (do_charge) begin
      charged_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({do_charge, do_lift, do_normalize, do_select}));

  charge_once :
  assert property (@(posedge clk) disable iff (!rst_n) do_charge |-> !charged_q)
  else $error("ysr_svd_vtime: a job was charged twice");

  select_after_charge :
  assert property (@(posedge clk) disable iff (!rst_n) do_select |-> charged_q);

  charged_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) charged_q == !job_active);

  select_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) do_select |-> select_allowed && candidate[select_index]);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      charge_once_proof : assert (!do_charge || !charged_q);
      select_after_charge_proof : assert (!do_select || charged_q);
      charged_between_jobs_proof : assert (charged_q == !job_active);
    end
  end
`endif

endmodule
