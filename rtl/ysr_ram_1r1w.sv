module ysr_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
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

`ifdef SYNTHESIS
  if (Depth * Width > 4096) begin : g_macro
    ysr_sram_1r1w_tiles #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_flops
`endif
    logic [Width-1:0] mem[Depth];

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end
`ifdef SYNTHESIS
  end
`endif

`ifndef SYNTHESIS
  read_in_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < Depth))
  else $error("ysr_ram_1r1w: read address %0d beyond depth %0d", raddr, Depth);

  write_in_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < Depth))
  else $error("ysr_ram_1r1w: write address %0d beyond depth %0d", waddr, Depth);
`endif

endmodule
