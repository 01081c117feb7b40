module ysr_ram_sp #(
    parameter int unsigned Depth = 256,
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

`ifdef SYNTHESIS
  if (Depth * Width > 4096) begin : g_macro
    ysr_sram_sp_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
`endif
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
`ifdef SYNTHESIS
  end
`endif

`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk) en |-> (32'(addr) < Depth))
  else $error("ysr_ram_sp: address %0d beyond depth %0d", addr, Depth);
`endif

endmodule
