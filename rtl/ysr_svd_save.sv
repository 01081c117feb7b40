module ysr_svd_save
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
#(
    parameter type save_beat_t = ysr_pkg::save_beat_t,
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,

    // scheduler and job
    input logic                                          start,
    input logic                                          stop,
    input logic                                          cancel,
    input ctx_t                                          job_ctx,
    input logic                       [FrameNumberW-1:0] job_first_frame,
    input logic                       [ FrameCountW-1:0] job_frames,
    input ysr_svd_pkg::solver_state_t                    held_state,

    // store blocks from the solver
    input  logic                block_valid,
    output logic                block_ready,
    input  logic [AxiDataW-1:0] block_data,
    input  logic                block_last,

    // save stream to the DMA engine
    output logic       save_start_valid,
    output ctx_t       save_start_ctx,
    output logic       save_valid,
    input  logic       save_ready,
    output save_beat_t save_beat,
    output logic       save_abort_valid,
    output ctx_t       save_abort_ctx
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned HeaderWords = 10;

  typedef enum logic [1:0] {
    StIdle,
    StHeader,
    StBlocks,
    StPad
  } state_e;

  state_e                          state_q;
  ctx_t                            ctx_q;
  logic       [HeaderWords*32-1:0] header_q;
  logic       [               1:0] group_q;
  logic                            push;
  logic                            push_last;
  logic       [      AxiDataW-1:0] push_data;
  logic                            room;

  // beat fifo, emptied at once by an abort
  save_beat_t                      storage_q [Depth];
  logic       [          PtrW-1:0] write_q;
  logic       [          PtrW-1:0] read_q;
  logic       [        CountW-1:0] count_q;
  logic                            pop;
  logic                            flush;

  assign room  = (32'(count_q) < Depth);
  assign flush = stop || cancel;

  always_comb begin
    push = 1'b0;
    push_last = 1'b0;
    push_data = '0;
    block_ready = 1'b0;
    unique case (state_q)
      StHeader: begin
        push = room;
        if (group_q == '0) begin
          push_data = AxiDataW'(header_q);
        end
      end
      StBlocks: begin
        block_ready = room;
        push = room && block_valid;
        push_data = block_data;
        push_last = block_last && (group_q == 2'(TileBeats - 1));
      end
      StPad: begin
        push = room;
        push_last = (group_q == 2'(TileBeats - 1));
      end
      default: ;
    endcase
  end

  // header, blocks, padding to whole bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      ctx_q <= '0;
      header_q <= '0;
      group_q <= '0;
      save_start_valid <= 1'b0;
      save_abort_valid <= 1'b0;
    end else begin
      save_start_valid <= 1'b0;
      save_abort_valid <= stop;

      if (flush) begin
        state_q <= StIdle;
      end else if (start) begin
        state_q <= StHeader;
        ctx_q <= job_ctx;
        group_q <= '0;
        save_start_valid <= 1'b1;
        header_q <= {
          held_state.equal,
          held_state.skips,
          held_state.steps,
          held_state.stop_level,
          held_state.skip_level,
          held_state.trace,
          27'(0),
          held_state.sweeps,
          32'(job_frames),
          job_first_frame,
          32'(job_ctx)
        };
      end else if (push) begin
        group_q <= group_q + 1'b1;
        unique case (state_q)
          StHeader: begin
            if (group_q == 2'(TileBeats - 1)) begin
              state_q <= StBlocks;
            end
          end
          StBlocks: begin
            if (block_last) begin
              state_q <= push_last ? StIdle : StPad;
            end
          end
          StPad: begin
            if (push_last) begin
              state_q <= StIdle;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign save_start_ctx = ctx_q;
  assign save_abort_ctx = ctx_q;

  assign save_valid = (count_q != '0);
  assign save_beat = storage_q[read_q];
  assign pop = save_valid && save_ready;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= next_ptr(write_q);
      end
      if (pop) begin
        read_q <= next_ptr(read_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !flush) begin
      storage_q[write_q].ctx  <= ctx_q;
      storage_q[write_q].data <= push_data;
      storage_q[write_q].last <= push_last;
    end
  end

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_unsupported
    $error("ysr_svd_save: depth %0d is not a power of two of at least 2", Depth);
  end

`ifndef SYNTHESIS
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);

  save_hold :
  assert property (@(posedge clk) disable iff (!rst_n) save_valid && !save_ready && !flush |=> save_valid && $stable(
      save_beat
  ));

  no_beat_with_abort :
  assert property (@(posedge clk) disable iff (!rst_n) save_abort_valid |-> !save_valid);

  start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == StIdle && count_q == '0);

  start_before_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) save_start_valid |-> !save_valid);

  blocks_only_in_save :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block_ready |-> state_q == StBlocks);
`endif

endmodule
