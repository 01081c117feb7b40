module ysr_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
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

  T storage[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic push;
  logic pop;

  assign in_ready  = rst_n && (32'(count) < Depth);
  assign out_valid = rst_n && (count != '0);
  assign out_data  = storage[read_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth)
  else $error("ysr_fifo: count above depth");

  hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("ysr_fifo: head changed while waiting");

  push_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count) < Depth)
  else $error("ysr_fifo: push into a full fifo");
`endif

endmodule
