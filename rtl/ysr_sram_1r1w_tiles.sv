module ysr_sram_1r1w_tiles #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata
);

  // Arrays of up to 64 words take the 64-word macro. Its power straps keep 0.072 um clear of the pins, where those
  // of the 128-word macro come within 0.024 um, too close for a via from M5 onto a pin.
  localparam bit Shallow = Depth <= 64;
  localparam int unsigned TileDepth = Shallow ? 64 : 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * TileWidth;

  logic [PaddedWidth-1:0] padded_wdata;
  logic [PaddedWidth-1:0] row_rdata[Rows];
  logic [RowW-1:0] read_select;
  logic [RowW-1:0] write_select;
  logic [RowW-1:0] read_row;

  assign padded_wdata = PaddedWidth'(wdata);
  assign read_select  = (Rows > 1) ? RowW'(raddr >> TileAddrW) : '0;
  assign write_select = (Rows > 1) ? RowW'(waddr >> TileAddrW) : '0;

  always_ff @(posedge clk) begin
    if (re) begin
      read_row <= read_select;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar column = 0; column < Columns; column++) begin : g_column
      if (Shallow) begin : g_shallow
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re && (read_select == RowW'(row))),
            .raddr_in (TileAddrW'(raddr)),
            .rdata_out(row_rdata[row][column*TileWidth+:TileWidth]),
            .wen_in   (we && (write_select == RowW'(row))),
            .waddr_in (TileAddrW'(waddr)),
            .wdata_in (padded_wdata[column*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end else begin : g_deep
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re && (read_select == RowW'(row))),
            .raddr_in (TileAddrW'(raddr)),
            .rdata_out(row_rdata[row][column*TileWidth+:TileWidth]),
            .wen_in   (we && (write_select == RowW'(row))),
            .waddr_in (TileAddrW'(waddr)),
            .wdata_in (padded_wdata[column*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end
  end

  assign rdata = Width'(row_rdata[read_row]);

endmodule
