module ysr_jacobi_apply #(
    parameter int unsigned BlocksMax = 128,
    parameter int unsigned Units = 4
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic flush,
    // the pair count of this stage is not needed
    // verilator lint_off UNUSEDSIGNAL
    input ysr_jacobi_pkg::item_t item_return,
    // verilator lint_on UNUSEDSIGNAL
    input ysr_jacobi_pkg::item_t item_data,
    input ysr_jacobi_pkg::store_word_t data[Units][ysr_jacobi_pkg::EntriesPerUnit],
    input logic [31:0] skip_level,
    output ysr_pkg::cfp32_t result[Units][ysr_jacobi_pkg::EntriesPerUnit],
    output ysr_jacobi_pkg::item_t applied,
    output logic param_valid,
    output logic [ysr_jacobi_pkg::BlockW:0] param_index,
    output logic [31:0] param_app,
    output logic [31:0] param_aqq,
    output logic [31:0] param_magnitude,
    output ysr_pkg::cfp32_t param_offdiag,
    output logic param_skip,
    output logic param_equal,
    output logic reserve,
    output logic rotations_settled
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned DiagAddrW = $clog2(BlocksMax);
  localparam int unsigned RotW = 3 * Fp32W;
  localparam int unsigned UnitShift = $clog2(Units);
  localparam int unsigned UnitW = (Units > 1) ? UnitShift : 1;

  typedef logic [BlockW-1:0] block_t;

  typedef struct packed {
    logic [Fp32W-1:0] sin_im;
    logic [Fp32W-1:0] sin_re;
    logic [Fp32W-1:0] cos;
  } rotation_t;

  // parameter unit
  logic param_in_valid;
  logic [BlockW:0] param_in_index;
  logic [31:0] param_in_app;
  logic [31:0] param_in_aqq;
  cfp32_t param_in_apq;
  logic [31:0] param_cos;
  cfp32_t param_sin;

  ysr_jacobi_param #(
      .IndexW(BlockW + 1)
  ) u_param (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (param_in_valid),
      .in_index     (param_in_index),
      .in_app       (param_in_app),
      .in_aqq       (param_in_aqq),
      .in_apq       (param_in_apq),
      .skip_level   (skip_level),
      .out_valid    (param_valid),
      .out_index    (param_index),
      .out_cosine   (param_cos),
      .out_sine     (param_sin),
      .out_app      (param_app),
      .out_aqq      (param_aqq),
      .out_magnitude(param_magnitude),
      .out_offdiag  (param_offdiag),
      .out_skip     (param_skip),
      .out_equal    (param_equal)
  );

  // rotation copies: one per block unit for its column pair, one for the row pair of the item
  // each copy holds the even and the odd step in RAMs of their own
  localparam int unsigned Copies = Units + 1;
  localparam int unsigned RowCopy = Units;
  localparam int unsigned Fields = RotW / Fp32W;

  rotation_t rotation_word;
  block_t copy_raddr[Copies];
  rotation_t copy_rdata[Copies][2];
  rotation_t copy_rotation[Copies];
  rotation_t col_rotation[Units];
  rotation_t row_rotation;

  assign rotation_word = '{sin_im: param_sin.im, sin_re: param_sin.re, cos: param_cos};

  // unit u of a near-diagonal item pairs Uj+u with the next pair, so its row rotation is the column rotation of unit u-1
  always_comb begin
    for (int unit = 0; unit < Units; unit++) begin
      copy_raddr[unit] = block_t'(Units * 32'(item_return.col) + unit + ((item_return.kind == KindA1) ? 1 : 0));
    end
    copy_raddr[RowCopy] = (item_return.kind == KindA1) ? block_t'(Units * 32'(item_return.col)) : item_return.row;
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      ysr_ram_1r1w #(
          .Depth(BlocksMax),
          .Width(RotW)
      ) u_copy (
          .clk  (clk),
          .re   (item_return.valid && (item_return.odd == 1'(parity))),
          .raddr(DiagAddrW'(copy_raddr[copy])),
          .rdata(copy_rdata[copy][parity]),
          .we   (param_valid && (param_index[BlockW] == 1'(parity))),
          .waddr(DiagAddrW'(param_index[BlockW-1:0])),
          .wdata(rotation_word)
      );
    end
  end

  // the step of the read selects the RAM, registered once per copy and field
  // these registers are kept, because the copies read with one step and synthesis would join their selects
  // into a single register in front of every copy's output mux
  (* keep *) logic [Fields-1:0] read_odd[Copies];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < Copies; copy++) begin
        read_odd[copy] <= '0;
      end
    end else if (item_return.valid) begin
      for (int copy = 0; copy < Copies; copy++) begin
        read_odd[copy] <= {Fields{item_return.odd}};
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int field = 0; field < Fields; field++) begin
        copy_rotation[copy][field*Fp32W+:Fp32W] = read_odd[copy][field]
            ? copy_rdata[copy][1][field*Fp32W+:Fp32W] : copy_rdata[copy][0][field*Fp32W+:Fp32W];
      end
    end
    for (int unit = 0; unit < Units; unit++) begin
      col_rotation[unit] = copy_rotation[unit];
    end
    row_rotation = copy_rotation[RowCopy];
  end

  // conjugate column rotation of an edge column item, decided with the read address
  logic [Units-1:0] conjugate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conjugate <= '0;
    end else if (kill) begin
      conjugate <= '0;
    end else begin
      conjugate <= {Units{item_return.kind == KindEdgeCol}};
    end
  end

  // block units
  logic data_is_v;
  logic [31:0] unit_cos[Units];
  cfp32_t unit_sin[Units];
  logic [31:0] row_cos[Units];
  cfp32_t row_sin[Units];

  // V and the unpaired edges of an odd step use the first rank only
  assign data_is_v = (item_data.kind == KindV) || (item_data.kind == KindEdgeRow)
      || (item_data.kind == KindEdgeCol);

  for (genvar unit = 0; unit < Units; unit++) begin : g_units
    rotation_t row_word;
    cfp32_t unit_data[EntriesPerUnit];

    assign row_word = (item_data.kind == KindA1 && unit > 0) ? col_rotation[(unit+Units-1)%Units]
        : row_rotation;
    assign unit_cos[unit] = col_rotation[unit].cos;
    assign unit_sin[unit] = '{
            re: col_rotation[unit].sin_re,
            im: {
              col_rotation[unit].sin_im[Fp32W-1] ^ conjugate[unit],
              col_rotation[unit].sin_im[Fp32W-2:0]
            }
        };
    assign row_cos[unit] = row_word.cos;
    assign row_sin[unit] = '{re: row_word.sin_re, im: fp_negate(row_word.sin_im)};

    for (genvar slot = 0; slot < EntriesPerUnit; slot++) begin : g_slot
      assign unit_data[slot] = data[unit][slot][2*Fp32W-1:0];
    end

    ysr_jacobi_unit u_unit (
        .clk       (clk),
        .direct    (data_is_v),
        .col_cosine(unit_cos[unit]),
        .col_sine  (unit_sin[unit]),
        .row_cosine(row_cos[unit]),
        .row_sine  (row_sin[unit]),
        .data      (unit_data),
        .result    (result[unit])
    );
  end

  // item at the lane outputs
  item_t apply_line[ApplyLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= '0;
      end
    end else if (kill) begin
      for (int stage = 0; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= '0;
      end
    end else begin
      apply_line[0] <= ((item_data.kind == KindA) || (item_data.kind == KindA1) || data_is_v) ? item_data : '0;
      for (int stage = 1; stage < ApplyLatency; stage++) begin
        apply_line[stage] <= apply_line[stage-1];
      end
    end
  end

  assign applied = apply_line[ApplyLatency-1];

  // next step's off-diagonal elements, taken from the near-diagonal and edge results as they are written
  typedef struct packed {
    logic   valid;
    logic   odd;
    block_t pair;
    cfp32_t apq;
  } feed_t;

  // the queue holds the elements of one item behind its first
  localparam int unsigned QueueDepth = (Units > 1) ? Units - 1 : 1;

  feed_t arriving[Units];
  feed_t queue[QueueDepth];
  feed_t feed_read;
  logic arriving_any;
  logic queue_busy;
  block_t partner[Units];
  block_t last_pair;
  block_t last_col;
  logic [UnitW-1:0] last_unit;

  assign last_pair = applied.pairs - 1'b1;
  assign last_col  = last_pair >> UnitShift;
  assign last_unit = UnitW'(last_pair & block_t'(Units - 1));

  always_comb begin
    arriving_any = 1'b0;
    queue_busy = 1'b0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      queue_busy |= queue[entry].valid;
    end
    for (int unit = 0; unit < Units; unit++) begin
      partner[unit] = block_t'(Units * 32'(applied.col) + unit);
      arriving[unit] = '0;
      arriving[unit].odd = !applied.odd;
      unique case (applied.kind)
        KindA1: begin
          arriving[unit].valid = (32'(partner[unit]) + 1 < 32'(applied.pairs));
          arriving[unit].pair  = applied.odd ? partner[unit] + 1'b1 : partner[unit];
          arriving[unit].apq   = result[unit][1];
        end
        KindEdgeRow: begin
          arriving[unit].valid = (unit == 0) && (applied.col == '0) && (applied.pairs != '0);
          arriving[unit].pair  = '0;
          arriving[unit].apq   = result[unit][1];
        end
        // the last pair's element comes first, so it enters the parameter unit at once
        KindEdgeCol: begin
          arriving[unit].valid = (unit == 0) && (applied.pairs != '0) && (applied.col == last_col);
          arriving[unit].pair  = applied.pairs;
          arriving[unit].apq   = result[last_unit][0];
        end
        default: arriving[unit] = '0;
      endcase
      if (!(applied.valid && applied.forward)) begin
        arriving[unit].valid = 1'b0;
      end
      arriving_any |= arriving[unit].valid;
    end
  end

  // the first element of an item goes straight to the parameter unit and the rest wait in the queue
  feed_t feed_head;

  assign feed_head = arriving_any ? arriving[0] : queue[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        queue[entry] <= '0;
      end
      feed_read <= '0;
    end else if (kill || flush) begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        queue[entry] <= '0;
      end
      feed_read <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (arriving_any) begin
          queue[entry] <= (entry + 1 < Units) ? arriving[(entry+1)%Units] : '0;
        end else begin
          queue[entry] <= (entry + 1 < QueueDepth) ? queue[(entry+1)%QueueDepth] : '0;
        end
      end
      feed_read <= feed_head;
    end
  end

  // rotated diagonals by position, even and odd banks, written with every rotation
  logic [DiagAddrW-1:0] even_raddr;
  logic [DiagAddrW-1:0] odd_raddr;
  logic [DiagAddrW-1:0] even_waddr;
  logic [DiagAddrW-1:0] odd_waddr;
  logic [31:0] even_wdata;
  logic [31:0] odd_wdata;
  logic [31:0] even_rdata;
  logic [31:0] odd_rdata;

  always_comb begin
    odd_raddr  = DiagAddrW'(feed_head.pair);
    even_raddr = DiagAddrW'(feed_head.pair + block_t'(feed_head.odd));
    odd_waddr  = DiagAddrW'(param_index[BlockW-1:0]);
    even_waddr = DiagAddrW'(param_index[BlockW-1:0] + block_t'(param_index[BlockW]));
    // the pair is written exchanged, so position p takes the new a_qq
    even_wdata = param_index[BlockW] ? param_app : param_aqq;
    odd_wdata  = param_index[BlockW] ? param_aqq : param_app;
  end

  ysr_ram_1r1w #(
      .Depth(BlocksMax),
      .Width(Fp32W)
  ) u_even_diag (
      .clk  (clk),
      .re   (feed_head.valid),
      .raddr(even_raddr),
      .rdata(even_rdata),
      .we   (param_valid),
      .waddr(even_waddr),
      .wdata(even_wdata)
  );

  ysr_ram_1r1w #(
      .Depth(BlocksMax),
      .Width(Fp32W)
  ) u_odd_diag (
      .clk  (clk),
      .re   (feed_head.valid),
      .raddr(odd_raddr),
      .rdata(odd_rdata),
      .we   (param_valid),
      .waddr(odd_waddr),
      .wdata(odd_wdata)
  );

  // parameter inputs: diagonal items from the store at a sweep start, forwarded elements within a sweep
  logic diag_item;

  assign diag_item = item_data.valid && (item_data.kind == KindDiag);

  always_comb begin
    if (feed_read.valid) begin
      param_in_valid = 1'b1;
      param_in_index = {feed_read.odd, feed_read.pair};
      param_in_app   = feed_read.odd ? odd_rdata : even_rdata;
      param_in_aqq   = feed_read.odd ? even_rdata : odd_rdata;
      param_in_apq   = feed_read.apq;
    end else begin
      param_in_valid = diag_item;
      param_in_index = {item_data.odd, item_data.row};
      param_in_app   = data[0][0][31:0];
      param_in_aqq   = data[0][2][31:0];
      param_in_apq   = data[0][1][63:0];
    end
  end

  assign reserve = feed_read.valid;

  // rotations in flight
  logic [BlockW+1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (kill || flush) begin
      pending <= '0;
    end else begin
      pending <= pending + (BlockW + 2)'(param_in_valid) - (BlockW + 2)'(param_valid);
    end
  end

  assign rotations_settled = (pending == '0) && !arriving_any && !queue_busy && !feed_read.valid;

  conjugate_follows_item :
  assert property (@(posedge clk) disable iff (!rst_n) conjugate == {Units{item_data.kind == KindEdgeCol}});

  // an item that feeds the parameter unit finds the queue drained
  feed_queue_drained :
  assert property (@(posedge clk) disable iff (!rst_n) arriving_any |-> !queue_busy)
  else $error("ysr_jacobi_apply: forwarded elements overran the feed queue");

  one_parameter_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(feed_read.valid && diag_item))
  else $error("ysr_jacobi_apply: a diagonal item met a forwarded element");

  pending_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) param_valid |-> (pending != '0));

endmodule
