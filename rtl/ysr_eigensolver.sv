module ysr_eigensolver #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // job
    input  logic                                                   start_valid,
    output logic                                                   start_ready,
    input  logic                       [ysr_jacobi_pkg::SizeW-1:0] start_size,
    input  logic                       [                     31:0] start_threshold,
    input  logic                       [                     31:0] start_tolerance,
    input  logic                       [                      4:0] start_sweep_limit,
    input  logic                                                   start_resume,
    input  ysr_svd_pkg::solver_state_t                             start_state,
    input  logic                                                   kill,
    output logic                                                   done,
    output logic                       [                      4:0] done_sweeps,
    output logic                       [                     31:0] done_offdiag,
    output logic                                                   stopped,
    output logic                                                   busy,
    // hold at a sweep end, save and restore
    input  logic                                                   hold_request,
    output logic                                                   held,
    output ysr_svd_pkg::solver_state_t                             held_state,
    output logic                                                   save_valid,
    input  logic                                                   save_ready,
    output logic                       [    ysr_pkg::AxiDataW-1:0] save_data,
    output logic                                                   save_last,
    input  logic                                                   hold_release,
    input  logic                                                   hold_continue,
    input  logic                                                   restore_valid,
    output logic                                                   restore_ready,
    input  logic                       [    ysr_pkg::AxiDataW-1:0] restore_data,
    // gram port
    input  logic                                                   g_rd_valid,
    input  logic                       [      ysr_pkg::FrameW-1:0] g_rd_row,
    input  logic                       [      ysr_pkg::FrameW-1:0] g_rd_col,
    output ysr_pkg::gram_entry_t                                   g_rd_data        [2],
    input  logic                                                   g_wr_valid,
    input  logic                       [      ysr_pkg::FrameW-1:0] g_wr_row,
    input  logic                       [      ysr_pkg::FrameW-1:0] g_wr_col,
    input  logic                       [                      1:0] g_wr_mask,
    input  ysr_pkg::gram_entry_t                                   g_wr_data        [2],
    // projection port
    input  logic                                                   p_rd_valid,
    input  logic                       [      ysr_pkg::FrameW-1:0] p_rd_row,
    input  logic                       [      ysr_pkg::FrameW-1:0] p_rd_row_b,
    input  logic                       [      ysr_pkg::FrameW-1:0] p_rd_col_a,
    input  logic                       [      ysr_pkg::FrameW-1:0] p_rd_col_b,
    output ysr_pkg::cfp32_t                                        p_rd_a,
    output ysr_pkg::cfp32_t                                        p_rd_b,
    input  logic                                                   p_diag_valid,
    input  logic                       [      ysr_pkg::FrameW-1:0] p_diag_index,
    output logic                       [                     31:0] p_diag,
    // statistics
    output logic                       [                     31:0] stat_steps,
    output logic                       [                     31:0] stat_skips,
    output logic                       [                     31:0] stat_cycles,
    output logic                       [                     31:0] stat_equal
);

  import ysr_jacobi_pkg::*;

  logic solver_active;
  bank_req_t a_req;
  bank_rsp_t a_rsp;
  bank_req_t v_req;
  bank_rsp_t v_rsp;
  logic d_wr_valid;
  logic [BlockW-1:0] d_wr_block;
  logic [31:0] d_wr_data[2];
  logic map_reverse;
  logic [SizeW-1:0] map_size;

  ysr_jacobi #(
      .Cfg(Cfg)
  ) u_jacobi (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start_size       (start_size),
      .start_threshold  (start_threshold),
      .start_tolerance  (start_tolerance),
      .start_sweep_limit(start_sweep_limit),
      .start_resume     (start_resume),
      .start_state      (start_state),
      .kill             (kill),
      .done             (done),
      .done_sweeps      (done_sweeps),
      .done_offdiag     (done_offdiag),
      .stopped          (stopped),
      .busy             (busy),
      .hold_request     (hold_request),
      .held             (held),
      .held_state       (held_state),
      .save_valid       (save_valid),
      .save_ready       (save_ready),
      .save_data        (save_data),
      .save_last        (save_last),
      .hold_release     (hold_release),
      .hold_continue    (hold_continue),
      .restore_valid    (restore_valid),
      .restore_ready    (restore_ready),
      .restore_data     (restore_data),
      .solver_active    (solver_active),
      .a_req            (a_req),
      .a_rsp            (a_rsp),
      .v_req            (v_req),
      .v_rsp            (v_rsp),
      .d_wr_valid       (d_wr_valid),
      .d_wr_block       (d_wr_block),
      .d_wr_data        (d_wr_data),
      .map_reverse      (map_reverse),
      .map_size         (map_size),
      .stat_steps       (stat_steps),
      .stat_skips       (stat_skips),
      .stat_cycles      (stat_cycles),
      .stat_equal       (stat_equal)
  );

  ysr_svd_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .g_rd_valid   (g_rd_valid),
      .g_rd_row     (g_rd_row),
      .g_rd_col     (g_rd_col),
      .g_rd_data    (g_rd_data),
      .g_wr_valid   (g_wr_valid),
      .g_wr_row     (g_wr_row),
      .g_wr_col     (g_wr_col),
      .g_wr_mask    (g_wr_mask),
      .g_wr_data    (g_wr_data),
      .p_rd_valid   (p_rd_valid),
      .p_rd_row     (p_rd_row),
      .p_rd_row_b   (p_rd_row_b),
      .p_rd_col_a   (p_rd_col_a),
      .p_rd_col_b   (p_rd_col_b),
      .p_rd_a       (p_rd_a),
      .p_rd_b       (p_rd_b),
      .p_diag_valid (p_diag_valid),
      .p_diag_index (p_diag_index),
      .p_diag       (p_diag),
      .solver_active(solver_active),
      .a_req        (a_req),
      .a_rsp        (a_rsp),
      .v_req        (v_req),
      .v_rsp        (v_rsp),
      .d_wr_valid   (d_wr_valid),
      .d_wr_block   (d_wr_block),
      .d_wr_data    (d_wr_data),
      .map_reverse  (map_reverse),
      .map_size     (map_size)
  );

endmodule
