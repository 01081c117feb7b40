module ysr_compound_buffer
  import ysr_pkg::*;
#(
    parameter ysr_cfg_t Cfg = YsrDefaultCfg
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               rd_valid,
    input  logic               rd_buffer,
    input  logic  [PixelW-1:0] rd_position,
    output iq24_t              rd_data,
    input  logic               wr_valid,
    input  logic               wr_buffer,
    input  logic  [PixelW-1:0] wr_position,
    input  iq24_t              wr_data
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankDepth = Cfg.max_pixels / 2;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;

  // bank = {buffer, walk position parity}
  logic [1:0] rd_bank;
  logic [1:0] wr_bank;
  logic [BankAddrW-1:0] rd_addr;
  logic [BankAddrW-1:0] wr_addr;
  logic [Banks-1:0] rd_hit;
  logic [Banks-1:0] wr_hit;
  iq24_t bank_rdata[Banks];
  logic [1:0] rd_bank_q;

  assign rd_bank = {rd_buffer, rd_position[0]};
  assign wr_bank = {wr_buffer, wr_position[0]};
  assign rd_addr = rd_position[BankAddrW:1];
  assign wr_addr = wr_position[BankAddrW:1];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign rd_hit[bank] = rd_valid && (rd_bank == 2'(bank));
    assign wr_hit[bank] = wr_valid && (wr_bank == 2'(bank));

    ysr_ram_sp #(
        .Depth(BankDepth),
        .Width($bits(iq24_t))
    ) u_ram (
        .clk(clk),
        .en(rd_hit[bank] || wr_hit[bank]),
        .we(wr_hit[bank]),
        .addr(wr_hit[bank] ? wr_addr : rd_addr),
        .wdata(wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  // a bank that is written and read in one cycle loses the read
  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    no_bank_conflict :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_hit[bank] && wr_hit[bank]))
    else $error("ysr_compound_buffer: read and write on bank %0d in one cycle", bank);
  end
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      no_bank_conflict_proof : assert ((rd_hit & wr_hit) == '0);
    end
  end
`endif

endmodule
