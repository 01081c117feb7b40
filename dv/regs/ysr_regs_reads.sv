// the register block as the host and the delay generator read it: only the read response and the table port
// leave, because no other output depends on a read
module ysr_regs_reads
  import ysr_pkg::*;
#(
    localparam ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned NumCtx = Cfg.num_contexts,
    localparam int unsigned BusyPorts = 5,
    localparam int unsigned KillPorts = 1
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t axil_req,
    output axil_rsp_t axil_rsp,

    input logic [BusyPorts-1:0][NumCtx-1:0] unit_busy,
    input logic [KillPorts-1:0] kill_valid,
    input ctx_t kill_ctx[KillPorts],
    input event_e kill_event[KillPorts],
    input logic [31:0] dma_ring_cmdptr[NumCtx],
    input logic [31:0] dma_image_cmdptr[NumCtx],
    input logic jacobi_done_valid,
    input ctx_t jacobi_done_ctx,
    input logic [4:0] jacobi_done_sweeps,
    input logic [31:0] jacobi_done_offdiag,
    input logic [NumCtx-1:0][ysr_regs_pkg::CountPulses-1:0] count_inc,
    input logic served_valid,
    input ctx_t served_ctx,
    input logic [PixelCountW-1:0] served_pixels,
    input logic [31:0] group_wait_max[NumCtx],
    input logic bf_busy_inc,
    input logic svd_busy_inc,
    input logic [NumCtx-1:0][ysr_regs_pkg::CauseW-1:0] cause_set,

    input  logic                 tbl_rd_valid,
    input  ctx_t                 tbl_rd_ctx,
    input  logic                 tbl_rd_is_window,
    input  logic [  WindowW-1:0] tbl_rd_index,
    output angle_entry_t         tbl_rd_angle,
    output logic     [ApodW-1:0] tbl_rd_window
);

  /* verilator lint_off PINCONNECTEMPTY */
  ysr_regs #(
      .Cfg(Cfg),
      .BusyPorts(BusyPorts),
      .KillPorts(KillPorts)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .axil_req(axil_req),
      .axil_rsp(axil_rsp),
      .irq(),
      .run(),
      .dead(),
      .active(),
      .run_set(),
      .run_clear(),
      .wake(),
      .unit_busy(unit_busy),
      .kill_valid(kill_valid),
      .kill_ctx(kill_ctx),
      .kill_event(kill_event),
      .acq_cfg(),
      .weight_acq(),
      .weight_svd(),
      .quantum(),
      .fire_timeout(),
      .ring_cmdptr(),
      .image_cmdptr(),
      .window_base(),
      .window_limit(),
      .bus_reads(),
      .bus_writes(),
      .ring_frames(),
      .dma_ring_cmdptr(dma_ring_cmdptr),
      .dma_image_cmdptr(dma_image_cmdptr),
      .svd_frames(),
      .svd_hop(),
      .svd_cut_lo(),
      .svd_cut_hi(),
      .jacobi_threshold(),
      .jacobi_tolerance(),
      .jacobi_sweeps(),
      .jacobi_done_valid(jacobi_done_valid),
      .jacobi_done_ctx(jacobi_done_ctx),
      .jacobi_done_sweeps(jacobi_done_sweeps),
      .jacobi_done_offdiag(jacobi_done_offdiag),
      .count_inc(count_inc),
      .counter_clear_pulse(),
      .served_valid(served_valid),
      .served_ctx(served_ctx),
      .served_pixels(served_pixels),
      .group_wait_max(group_wait_max),
      .bf_busy_inc(bf_busy_inc),
      .svd_busy_inc(svd_busy_inc),
      .cause_set(cause_set),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_ctx(tbl_rd_ctx),
      .tbl_rd_is_window(tbl_rd_is_window),
      .tbl_rd_index(tbl_rd_index),
      .tbl_rd_angle(tbl_rd_angle),
      .tbl_rd_window(tbl_rd_window)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
