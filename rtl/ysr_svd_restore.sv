module ysr_svd_restore
  import ysr_pkg::*;
  import ysr_svd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job and the scheduler's record of it
    input logic                    start,
    input logic                    cancel,
    input ctx_t                    job_ctx,
    input logic [FrameNumberW-1:0] job_first_frame,
    input logic [ FrameCountW-1:0] job_frames,
    input logic [             4:0] resume_sweeps,

    // save image from the Gram unit, header first
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [AxiDataW-1:0] in_data,

    // header check
    output logic                       header_ok,
    output logic                       header_bad,
    output ysr_svd_pkg::solver_state_t start_state,
    output logic                       header_kill_valid,
    output ctx_t                       header_kill_ctx,

    // store blocks to the solver
    output logic                out_valid,
    input  logic                out_ready,
    output logic [AxiDataW-1:0] out_data
);

  localparam int unsigned HeaderWords = 10;
  localparam int unsigned BlockCountW = 2 * FrameCountW + 1;

  typedef enum logic [2:0] {
    StIdle,
    StHeader,
    StCheck,
    StBlocks,
    StBad
  } state_e;

  state_e                   state_q;
  logic   [            1:0] header_beat_q;
  logic   [           31:0] words_q       [HeaderWords];
  logic   [BlockCountW-1:0] beats_q;
  logic   [BlockCountW-1:0] forwarded_q;
  logic                     forwarding;
  logic                     match;
  logic                     taken;

  // store beats of the image: two blocks each, the padding behind them is dropped
  function automatic logic [BlockCountW-1:0] block_beats(logic [FrameCountW-1:0] frames);
    logic [BlockCountW-1:0] half;
    logic [BlockCountW-1:0] blocks;
    half   = (BlockCountW'(frames) + 1'b1) >> 1;
    blocks = ((half * (half + 1'b1)) >> 1) + half * half;
    return (blocks + 1'b1) >> 1;
  endfunction

  assign forwarding = (state_q == StBlocks) && (forwarded_q != beats_q);
  assign out_valid  = forwarding && in_valid;
  assign out_data   = in_data;

  always_comb begin
    unique case (state_q)
      StHeader: in_ready = 1'b1;
      StBlocks: in_ready = forwarding ? out_ready : 1'b1;
      default:  in_ready = 1'b0;
    endcase
  end

  assign taken = in_valid && in_ready;

  assign match = (words_q[0] == 32'(job_ctx)) && (words_q[1] == job_first_frame) &&
      (words_q[2] == 32'(job_frames)) && (words_q[3] == 32'(resume_sweeps));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      header_beat_q <= '0;
      beats_q <= '0;
      forwarded_q <= '0;
      header_ok <= 1'b0;
      header_bad <= 1'b0;
      header_kill_valid <= 1'b0;
      header_kill_ctx <= '0;
    end else begin
      header_ok <= 1'b0;
      header_bad <= 1'b0;
      header_kill_valid <= header_bad;
      header_kill_ctx <= job_ctx;

      if (cancel) begin
        state_q <= StIdle;
      end else if (start) begin
        state_q <= StHeader;
        header_beat_q <= '0;
        forwarded_q <= '0;
        beats_q <= block_beats(job_frames);
      end else begin
        unique case (state_q)
          StHeader: begin
            if (taken) begin
              header_beat_q <= header_beat_q + 1'b1;
              if (header_beat_q == 2'(TileBeats - 1)) begin
                state_q <= StCheck;
              end
            end
          end
          StCheck: begin
            header_ok  <= match;
            header_bad <= !match;
            state_q    <= match ? StBlocks : StBad;
          end
          StBlocks: begin
            if (out_valid && out_ready) begin
              forwarded_q <= forwarded_q + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // header words of the first beat
  always_ff @(posedge clk) begin
    if (state_q == StHeader && taken && header_beat_q == '0) begin
      for (int w = 0; w < HeaderWords; w++) begin
        words_q[w] <= in_data[32*w+:32];
      end
    end
  end

  assign start_state.sweeps = words_q[3][4:0];
  assign start_state.trace = words_q[4];
  assign start_state.skip_level = words_q[5];
  assign start_state.stop_level = words_q[6];
  assign start_state.steps = words_q[7];
  assign start_state.skips = words_q[8];
  assign start_state.equal = words_q[9];

`ifndef SYNTHESIS
  one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_ok && header_bad));

  blocks_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> state_q == StBlocks);

  out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !cancel && !start |=> out_valid && $stable(
      out_data
  ));

  kill_after_bad :
  assert property (@(posedge clk) disable iff (!rst_n) header_bad |=> header_kill_valid);
`endif

endmodule
