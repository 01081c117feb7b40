module ysr_pd_image
  import ysr_pkg::*;
#(
    parameter type image_beat_t = ysr_pkg::image_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic cancel,
    input ctx_t job_ctx,
    input logic velocity_on,

    // power beats, four per tile
    input  logic        power_valid,
    output logic        power_ready,
    input  image_beat_t power_beat,

    // velocity beats, four per two tiles
    input  logic                velocity_valid,
    output logic                velocity_ready,
    input  logic [AxiDataW-1:0] velocity_data,
    input  logic                velocity_last,

    output logic        image_valid,
    input  logic        image_ready,
    output image_beat_t image_beat,
    output logic        image_done
);

  typedef enum logic {
    FromPower,
    FromVelocity
  } source_e;

  logic    locked_q;
  source_e owner_q;
  source_e owner;
  logic [1:0] count_q;
  logic    power_done_q;
  logic    velocity_done_q;
  logic    accept;

  // a source keeps the stream from the first beat it shows until its group of four is taken
  always_comb begin
    if (locked_q) begin
      owner = owner_q;
    end else if (!power_valid && velocity_valid) begin
      owner = FromVelocity;
    end else begin
      owner = FromPower;
    end
  end

  assign image_valid = (owner == FromPower) ? power_valid : (velocity_valid && !cancel);
  assign power_ready = image_ready && (owner == FromPower);
  assign velocity_ready = image_ready && (owner == FromVelocity) && !cancel;
  assign accept = image_valid && image_ready;

  always_comb begin
    if (owner == FromPower) begin
      image_beat = power_beat;
      image_beat.last = power_beat.last && (!velocity_on || velocity_done_q);
    end else begin
      image_beat = '0;
      image_beat.ctx = job_ctx;
      image_beat.data = velocity_data;
      image_beat.velocity = 1'b1;
      image_beat.last = velocity_last && power_done_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      owner_q <= FromPower;
      count_q <= '0;
      power_done_q <= 1'b0;
      velocity_done_q <= 1'b0;
      image_done <= 1'b0;
    end else if (cancel || start) begin
      locked_q <= 1'b0;
      owner_q <= FromPower;
      count_q <= '0;
      power_done_q <= 1'b0;
      velocity_done_q <= 1'b0;
      image_done <= 1'b0;
    end else begin
      image_done <= accept && image_beat.last;

      if (image_valid && !locked_q) begin
        locked_q <= 1'b1;
        owner_q  <= owner;
      end
      if (accept) begin
        count_q <= count_q + 1'b1;
        if (count_q == 2'd3) begin
          locked_q <= 1'b0;
        end
        if (owner == FromPower && power_beat.last) begin
          power_done_q <= 1'b1;
        end
        if (owner == FromVelocity && velocity_last) begin
          velocity_done_q <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  velocity_only_when_on :
  assert property (@(posedge clk) disable iff (!rst_n) velocity_valid |-> velocity_on);

  group_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_q |-> count_q == '0);

  one_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && image_beat.last |-> !(power_done_q && velocity_done_q));
`endif

endmodule
