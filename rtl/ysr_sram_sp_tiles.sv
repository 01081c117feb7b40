module ysr_sram_sp_tiles #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // deep arrays take the 2048-word macro, the rest the 256-word one
  localparam bit Deep = Depth > 1024;
  localparam int unsigned TileDepth = Deep ? 2048 : 256;
  localparam int unsigned TileWidth = Deep ? 39 : 32;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * TileWidth;

  logic [PaddedWidth-1:0] padded_wdata;
  logic [PaddedWidth-1:0] row_rdata[Rows];
  logic [RowW-1:0] row_select;
  logic [RowW-1:0] read_row;
  logic [TileAddrW-1:0] tile_addr;

  assign padded_wdata = PaddedWidth'(wdata);
  assign tile_addr = TileAddrW'(addr);
  assign row_select = (Rows > 1) ? RowW'(addr >> TileAddrW) : '0;

  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_row <= row_select;
    end
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_enable;
    assign row_enable = en && (row_select == RowW'(row));
    for (genvar column = 0; column < Columns; column++) begin : g_column
      if (Deep) begin : g_deep
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (row_enable),
            .we_in (we),
            .addr_in(tile_addr),
            .wd_in (padded_wdata[column*TileWidth+:TileWidth]),
            .rd_out(row_rdata[row][column*TileWidth+:TileWidth])
        );
      end else begin : g_shallow
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (row_enable),
            .we_in (we),
            .addr_in(tile_addr),
            .wd_in (padded_wdata[column*TileWidth+:TileWidth]),
            .rd_out(row_rdata[row][column*TileWidth+:TileWidth])
        );
      end
    end
  end

  assign rdata = Width'(row_rdata[read_row]);

endmodule
