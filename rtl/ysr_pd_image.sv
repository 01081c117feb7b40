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
    input logic record_on,

    // power beats, four per tile
    input  logic        power_valid,
    input  logic        power_pending,
    output logic        power_ready,
    input  image_beat_t power_beat,

    // velocity beats, four per two tiles
    input  logic                velocity_valid,
    input  logic                velocity_pending,
    output logic                velocity_ready,
    input  logic [AxiDataW-1:0] velocity_data,
    input  logic                velocity_last,

    // cutoff record beats, after every power and velocity beat
    input  logic                record_valid,
    output logic                record_ready,
    input  logic [AxiDataW-1:0] record_data,
    input  logic                record_last,

    output logic        image_valid,
    input  logic        image_ready,
    output image_beat_t image_beat,
    output logic        image_done
);

  typedef enum logic [1:0] {
    FromPower,
    FromVelocity,
    FromRecord
  } source_e;

  logic    locked_q;
  source_e owner_q;
  source_e owner;
  logic [1:0] count_q;
  logic    power_done_q;
  logic    velocity_done_q;
  logic    accept;
  logic    images_done;
  logic    source_pending;

  // the record waits until both images have left, and its beats come in groups of four as well
  assign images_done = power_done_q && (!velocity_on || velocity_done_q);

  // a source keeps the stream from the first beat it shows until its group of four is taken
  always_comb begin
    if (locked_q) begin
      owner = owner_q;
    end else if (record_on && images_done) begin
      owner = FromRecord;
    end else if (!power_pending && velocity_pending) begin
      owner = FromVelocity;
    end else begin
      owner = FromPower;
    end
  end

  always_comb begin
    unique case (owner)
      FromVelocity: source_pending = velocity_pending;
      FromRecord: source_pending = record_valid;
      default: source_pending = power_pending;
    endcase
  end

  // cancel gates the valid last and never the owner, to keep the cancel input off the beat select
  assign image_valid = source_pending && !cancel;
  assign power_ready = image_ready && (owner == FromPower);
  assign velocity_ready = image_ready && (owner == FromVelocity) && !cancel;
  assign record_ready = image_ready && (owner == FromRecord) && !cancel;
  assign accept = image_valid && image_ready;

  always_comb begin
    image_beat = '0;
    image_beat.ctx = job_ctx;
    unique case (owner)
      FromVelocity: begin
        image_beat.data = velocity_data;
        image_beat.velocity = 1'b1;
        image_beat.last = velocity_last && power_done_q && !record_on;
      end
      FromRecord: begin
        image_beat.data = record_data;
        image_beat.record = 1'b1;
        image_beat.last = record_last;
      end
      default: begin
        image_beat = power_beat;
        image_beat.last = power_beat.last && (!velocity_on || velocity_done_q) && !record_on;
      end
    endcase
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
  record_only_after_images :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_ready |-> record_on && images_done);

  velocity_only_when_on :
  assert property (@(posedge clk) disable iff (!rst_n) velocity_valid |-> velocity_on);

  power_pending_gated :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid == (power_pending && !cancel));

  velocity_pending_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      velocity_valid == (velocity_pending && !cancel));

  group_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_q |-> count_q == '0);

  one_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && image_beat.last && (owner != FromRecord) |-> !(power_done_q && velocity_done_q));
`endif

endmodule
