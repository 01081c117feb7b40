module ysr_tile_buffer
  import ysr_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Rows = Cfg.max_frames,
    localparam int unsigned RowW = Cfg.tile_pixels * 32,
    localparam int unsigned RowAddrW = $clog2(Rows)
) (
    input logic clk,
    input logic rst_n,

    input logic                wr_valid,
    input logic                wr_half,
    input logic [RowAddrW-1:0] wr_row,
    input logic [    RowW-1:0] wr_data,

    input  logic                rd_valid,
    input  logic                rd_half,
    input  logic [RowAddrW-1:0] rd_row,
    output logic [    RowW-1:0] rd_data
);

  logic [RowW-1:0] half_data [2];
  logic            rd_half_q;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                enable;
    logic                write;
    logic [RowAddrW-1:0] address;

    assign write   = wr_valid && (wr_half == 1'(h));
    assign enable  = write || (rd_valid && (rd_half == 1'(h)));
    assign address = write ? wr_row : rd_row;

    ysr_ram_sp #(
        .Depth(Rows),
        .Width(RowW)
    ) u_ram (
        .clk(clk),
        .en(enable),
        .we(write),
        .addr(address),
        .wdata(wr_data),
        .rdata(half_data[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_half_q <= 1'b0;
    end else if (rd_valid) begin
      rd_half_q <= rd_half;
    end
  end

  assign rd_data = half_data[rd_half_q];

`ifndef SYNTHESIS
  one_access_per_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_valid && rd_valid && (wr_half == rd_half)));
`endif

endmodule
