module ysr_regs_tables #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned AngleDepth = Cfg.num_contexts * Cfg.max_angles,
    localparam int unsigned WindowDepth = Cfg.num_contexts * ysr_pkg::WindowEntries,
    localparam int unsigned AngleAddrW = $clog2(AngleDepth),
    localparam int unsigned WindowAddrW = $clog2(WindowDepth)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // delay generator port
    input  logic                                           tbl_rd_valid,
    input  ysr_pkg::ctx_t                                  tbl_rd_ctx,
    input  logic                                           tbl_rd_is_window,
    input  logic                  [  ysr_pkg::WindowW-1:0] tbl_rd_index,
    output ysr_pkg::angle_entry_t                          tbl_rd_angle,
    output logic                  [    ysr_pkg::ApodW-1:0] tbl_rd_window,
    // host write
    input  logic                                           host_wr_valid,
    input  logic                                           host_wr_is_window,
    input  ysr_pkg::ctx_t                                  host_wr_ctx,
    input  logic                  [  ysr_pkg::WindowW-1:0] host_wr_index,
    input  logic                  [                   1:0] host_wr_word,
    input  logic                  [ ysr_pkg::TxDelayW-1:0] host_wr_data,
    // host read, held until done
    input  logic                                           host_rd_valid,
    input  logic                                           host_rd_is_window,
    input  ysr_pkg::ctx_t                                  host_rd_ctx,
    input  logic                  [  ysr_pkg::WindowW-1:0] host_rd_index,
    input  logic                  [                   1:0] host_rd_word,
    output logic                                           host_rd_done,
    output logic                  [ysr_pkg::AxilDataW-1:0] host_rd_data
);

  import ysr_pkg::*;

  localparam int unsigned AngleWords = 3;
  localparam int unsigned AngleIndexW = $clog2(Cfg.max_angles);

  logic host_issue;
  logic host_issued_q;
  logic host_is_window_q;
  logic [1:0] host_word_q;

  logic read_is_window;
  ctx_t read_ctx;
  logic [WindowW-1:0] read_index;
  logic angle_re;
  logic window_re;
  logic [AngleAddrW-1:0] angle_raddr;
  logic [WindowAddrW-1:0] window_raddr;
  logic [AngleAddrW-1:0] angle_waddr;
  logic [WindowAddrW-1:0] window_waddr;
  logic [TxDelayW-1:0] angle_rdata[AngleWords];
  logic [ApodW-1:0] window_rdata;

  // read port arbitration
  // the delay generator always wins the read port and a host read waits for an idle cycle
  // the generator reads only while it loads a group's bank, so idle cycles come between loads
  assign host_issue = host_rd_valid && !host_issued_q && !tbl_rd_valid;

  always_comb begin
    if (tbl_rd_valid) begin
      read_is_window = tbl_rd_is_window;
      read_ctx = tbl_rd_ctx;
      read_index = tbl_rd_index;
    end else begin
      read_is_window = host_rd_is_window;
      read_ctx = host_rd_ctx;
      read_index = host_rd_index;
    end
  end

  assign angle_re = (tbl_rd_valid || host_issue) && !read_is_window;
  assign window_re = (tbl_rd_valid || host_issue) && read_is_window;
  assign angle_raddr = AngleAddrW'(read_ctx * Cfg.max_angles + 32'(read_index[AngleIndexW-1:0]));
  assign window_raddr = WindowAddrW'(read_ctx * WindowEntries + 32'(read_index));
  assign angle_waddr = AngleAddrW'(host_wr_ctx * Cfg.max_angles + 32'(host_wr_index[AngleIndexW-1:0]));
  assign window_waddr = WindowAddrW'(host_wr_ctx * WindowEntries + 32'(host_wr_index));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_issued_q <= 1'b0;
    end else begin
      host_issued_q <= host_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (host_issue) begin
      host_is_window_q <= host_rd_is_window;
      host_word_q <= host_rd_word;
    end
  end

  // storage
  for (genvar word = 0; word < AngleWords; word++) begin : g_angle
    ysr_ram_1r1w #(
        .Depth(AngleDepth),
        .Width(TxDelayW)
    ) u_angle_ram (
        .clk  (clk),
        .re   (angle_re),
        .raddr(angle_raddr),
        .rdata(angle_rdata[word]),
        .we   (host_wr_valid && !host_wr_is_window && (host_wr_word == 2'(word))),
        .waddr(angle_waddr),
        .wdata(host_wr_data)
    );
  end

  ysr_ram_1r1w #(
      .Depth(WindowDepth),
      .Width(ApodW)
  ) u_window_ram (
      .clk  (clk),
      .re   (window_re),
      .raddr(window_raddr),
      .rdata(window_rdata),
      .we   (host_wr_valid && host_wr_is_window),
      .waddr(window_waddr),
      .wdata(host_wr_data[ApodW-1:0])
  );

  // outputs
  assign tbl_rd_angle.origin = angle_rdata[0];
  assign tbl_rd_angle.dcol = angle_rdata[1];
  assign tbl_rd_angle.drow = angle_rdata[2];
  assign tbl_rd_window = window_rdata;

  assign host_rd_done = host_issued_q;

  always_comb begin
    host_rd_data = '0;
    if (host_is_window_q) begin
      host_rd_data[ApodW-1:0] = window_rdata;
    end else if (host_word_q < 2'(AngleWords)) begin
      host_rd_data[TxDelayW-1:0] = angle_rdata[host_word_q];
    end
  end

`ifndef SYNTHESIS
  unit_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_rd_valid |-> (32'(tbl_rd_ctx) < Cfg.num_contexts)
      && (tbl_rd_is_window || (32'(tbl_rd_index) < Cfg.max_angles)));

  host_read_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) host_issued_q |-> !host_issue);

  host_write_word_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_wr_valid && !host_wr_is_window |-> host_wr_word < 2'(AngleWords));
`endif

endmodule
