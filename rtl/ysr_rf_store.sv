module ysr_rf_store #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Slots = Cfg.rf_slots,
    localparam int unsigned Channels = Cfg.num_channels,
    localparam int unsigned Groups = Channels / ysr_pkg::BeatChannels,
    localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned HalfDepth = Cfg.num_samples / 2,
    localparam int unsigned HalfAddrW = (HalfDepth > 1) ? $clog2(HalfDepth) : 1
) (
    input logic clk,
    input logic rst_n,

    // write port from the ingress
    input logic                                   wr_valid,
    input ysr_pkg::slot_t                         wr_slot,
    input logic           [           GroupW-1:0] wr_group,
    input logic           [ ysr_pkg::SampleW-1:0] wr_sample,
    input logic           [ysr_pkg::AxiDataW-1:0] wr_data,

    // read port from the delay generator
    input  logic                                         rd_valid,
    input  ysr_pkg::slot_t                               rd_slot,
    input  logic           [Channels-1:0][HalfAddrW-1:0] rd_even_addr,
    input  logic           [Channels-1:0][HalfAddrW-1:0] rd_odd_addr,
    output ysr_pkg::iq16_t [Channels-1:0]                rd_even,
    output ysr_pkg::iq16_t [Channels-1:0]                rd_odd
);

  import ysr_pkg::*;

  localparam int unsigned LaneW = 2 * SampleDataW;

  // read request register
  logic read_valid;
  slot_t read_slot;
  slot_t data_slot;
  logic [Channels-1:0][HalfAddrW-1:0] read_even_addr;
  logic [Channels-1:0][HalfAddrW-1:0] read_odd_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_slot  <= '0;
      data_slot  <= '0;
    end else begin
      read_valid <= rd_valid;
      read_slot  <= rd_slot;
      data_slot  <= read_slot;
    end
  end

  always_ff @(posedge clk) begin
    read_even_addr <= rd_even_addr;
    read_odd_addr  <= rd_odd_addr;
  end

  // channel banks
  logic [Slots-1:0][Channels-1:0][LaneW-1:0] even_data;
  logic [Slots-1:0][Channels-1:0][LaneW-1:0] odd_data;
  logic [Slots-1:0][Channels-1:0] even_write;
  logic [Slots-1:0][Channels-1:0] odd_write;
  logic [Slots-1:0] slot_read;
  logic [HalfAddrW-1:0] write_addr;

  assign write_addr = HalfAddrW'(wr_sample >> 1);

  for (genvar s = 0; s < int'(Slots); s++) begin : g_slot
    assign slot_read[s] = read_valid && 32'(read_slot) == s;

    for (genvar c = 0; c < int'(Channels); c++) begin : g_channel
      localparam int unsigned Group = c / BeatChannels;
      localparam int unsigned Lane = c % BeatChannels;
      logic bank_write;

      assign bank_write = wr_valid && 32'(wr_slot) == s && 32'(wr_group) == Group;
      assign even_write[s][c] = bank_write && !wr_sample[0];
      assign odd_write[s][c] = bank_write && wr_sample[0];

      ysr_ram_sp #(
          .Depth(HalfDepth),
          .Width(LaneW)
      ) even_bank (
          .clk(clk),
          .en(even_write[s][c] || slot_read[s]),
          .we(even_write[s][c]),
          .addr(even_write[s][c] ? write_addr : read_even_addr[c]),
          .wdata(wr_data[Lane*LaneW+:LaneW]),
          .rdata(even_data[s][c])
      );

      ysr_ram_sp #(
          .Depth(HalfDepth),
          .Width(LaneW)
      ) odd_bank (
          .clk(clk),
          .en(odd_write[s][c] || slot_read[s]),
          .we(odd_write[s][c]),
          .addr(odd_write[s][c] ? write_addr : read_odd_addr[c]),
          .wdata(wr_data[Lane*LaneW+:LaneW]),
          .rdata(odd_data[s][c])
      );
    end
  end

  // slot select on the array outputs
  always_comb begin
    for (int c = 0; c < int'(Channels); c++) begin
      rd_even[c] = even_data[data_slot][c];
      rd_odd[c]  = odd_data[data_slot][c];
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < int'(Slots); s++) begin : g_checks
    no_array_read_and_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_read[s] |-> even_write[s] == '0 && odd_write[s] == '0)
    else $error("ysr_rf_store: slot %0d array read and written in one cycle", s);
  end

  no_slot_read_and_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_valid && read_valid && wr_slot == read_slot))
  else $error("ysr_rf_store: slot read and written in one cycle");

  write_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_slot) < Slots)
  else $error("ysr_rf_store: write slot beyond the slot count");

  read_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> 32'(rd_slot) < Slots)
  else $error("ysr_rf_store: read slot beyond the slot count");

  write_sample_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> 32'(wr_sample) < Cfg.num_samples && 32'(wr_group) < Groups)
  else $error("ysr_rf_store: write beyond the recorded samples");
`endif

endmodule
