module ysr_compound_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 64,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  T                  in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output T                  out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned HeadDepth = 3;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

  logic push;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] stored;
  logic read;
  logic read_pending;
  logic [Width-1:0] read_data;
  logic head_ready;
  logic [HeadCountW-1:0] head_count;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready = rst_n && (32'(count) < Depth);
  assign push = in_valid && in_ready;

  // a word is read only after the cycle of its write, so the old-data hazard of the RAM never arises
  assign read = stored != '0 && 32'(head_count) + 32'(read_pending) < HeadDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (read) begin
        read_ptr <= next_ptr(read_ptr);
      end
      stored <= stored + CountW'(push) - CountW'(read);
      read_pending <= read;
    end
  end

  assign count = stored + CountW'(read_pending) + CountW'(head_count);

  // storage
  ysr_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk(clk),
      .re(read),
      .raddr(read_ptr),
      .rdata(read_data),
      .we(push),
      .waddr(write_ptr),
      .wdata(in_data)
  );

  // head registers, filled ahead of demand for a beat per cycle
  ysr_fifo #(
      .T(T),
      .Depth(HeadDepth)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending),
      .in_ready(head_ready),
      .in_data(T'(read_data)),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(head_count)
  );

`ifndef SYNTHESIS
  head_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> head_ready)
  else $error("ysr_compound_fifo: head registers refused a word");

  count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth)
  else $error("ysr_compound_fifo: count above depth");

  initial begin
    depth_above_head :
    assert (Depth > HeadDepth)
    else $fatal(1, "ysr_compound_fifo: depth %0d too small", Depth);
  end
`endif

endmodule
