module ysr_delay_load
  import ysr_pkg::*;
  import ysr_delay_pkg::*;
#(
    parameter int unsigned Contexts = 8,
    parameter int unsigned Lanes = 128,
    parameter int unsigned Angles = 16,
    localparam int unsigned Units = Lanes / StartLanesPerUnit
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       load_start,
    input  ctx_t                       load_ctx,
    input  logic                       load_bank,
    output logic                       load_busy,
    output logic                       load_done,
    input  acq_cfg_t                   acq_cfg         [Contexts],
    output logic                       tbl_rd_valid,
    output ctx_t                       tbl_rd_ctx,
    output logic                       tbl_rd_is_window,
    output logic         [WindowW-1:0] tbl_rd_index,
    input  angle_entry_t               tbl_rd_angle,
    input  logic         [  ApodW-1:0] tbl_rd_window,
    output bank_cfg_t                  bank_cfg        [       2],
    output angle_entry_t               bank_angle      [       2][       Angles],
    output logic         [  ApodW-1:0] bank_window     [       2][WindowEntries],
    output logic                       lane_const_write,
    output logic                       lane_const_bank,
    output logic         [        7:0] lane_pitch,
    output logic         [       16:0] lane_dx_pitch,
    output start_value_t               start_value     [   Units]
);

  localparam int unsigned IsqrtLatency = SquareW / 2 + 1;
  localparam int unsigned FeedFirst = 4;
  localparam int unsigned Feeds = SlotCount * StartLanesPerUnit;
  localparam int unsigned FeedIndexW = $clog2(Feeds);
  localparam int unsigned ReadFirst = 1;
  localparam int unsigned SquareLatency = 4;
  localparam int unsigned FeedDone = FeedFirst + Feeds + SquareLatency + IsqrtLatency;
  localparam int unsigned MaxReadDone = ReadFirst + WindowEntries + Angles + 1;
  localparam int unsigned CountW = $clog2((FeedDone > MaxReadDone ? FeedDone : MaxReadDone) + 2);

  logic [CountW-1:0] count;
  logic [CountW-1:0] read_end;
  logic target;
  ctx_t context_index;
  acq_cfg_t raw;
  logic finished;
  logic unused_shifts;

  assign unused_shifts = ^{raw.sum_shift, raw.out_shift};

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_busy <= 1'b0;
      load_done <= 1'b0;
      count <= '0;
      target <= 1'b0;
      context_index <= '0;
    end else begin
      load_done <= 1'b0;
      if (load_start && !load_busy) begin
        load_busy <= 1'b1;
        count <= '0;
        target <= load_bank;
        context_index <= load_ctx;
      end else if (load_busy) begin
        count <= count + 1'b1;
        if (finished) begin
          load_busy <= 1'b0;
          load_done <= 1'b1;
        end
      end
    end
  end

  // the window is read first, then only the angles the context uses
  assign read_end = CountW'(ReadFirst + WindowEntries) +
      ((raw.angles > AngleCountW'(Angles)) ? CountW'(Angles) : CountW'(raw.angles));
  assign finished = (count > CountW'(FeedDone)) && (count > read_end + 1'b1);

  always_ff @(posedge clk) begin
    if (load_start && !load_busy) begin
      raw <= acq_cfg[load_ctx];
    end
  end

  // derived constants
  logic [DepthW+5:0] z0_dz;
  logic [9:0] dz_square;
  logic [9:0] dx_square;
  logic signed [OffsetW+5:0] b0_dx;
  logic signed [OffsetW-1:0] b0;
  logic [12:0] dx_pitch;
  logic [31:0] z0_square;

  always_ff @(posedge clk) begin
    b0 <= OffsetW'(raw.grid_x0) - OffsetW'(raw.elem_x0);
    z0_dz <= (DepthW + 6)'(raw.grid_z0) * (DepthW + 6)'(raw.grid_dz);
    dz_square <= 10'(raw.grid_dz) * 10'(raw.grid_dz);
    dx_square <= 10'(raw.grid_dx) * 10'(raw.grid_dx);
    b0_dx <= (OffsetW + 6)'(OffsetW'(raw.grid_x0) - OffsetW'(raw.elem_x0)) * $signed(
        (OffsetW + 6)'({1'b0, raw.grid_dx})
    );
    dx_pitch <= 13'(raw.grid_dx) * 13'(raw.elem_pitch);
    z0_square <= 32'(raw.grid_z0) * 32'(raw.grid_z0);
  end

  always_ff @(posedge clk) begin
    if (load_busy && count == CountW'(2)) begin
      bank_cfg[target].channels <= raw.channels;
      bank_cfg[target].samples <= raw.samples;
      bank_cfg[target].rows <= raw.rows;
      bank_cfg[target].column_groups <= ColumnGroupW'(raw.cols >> 3);
      bank_cfg[target].fnum <= raw.fnum;
      bank_cfg[target].demod_step <= raw.demod_step;
      bank_cfg[target].z0 <= DepthW'(raw.grid_z0);
      bank_cfg[target].dz <= raw.grid_dz;
      bank_cfg[target].dx <= raw.grid_dx;
      bank_cfg[target].b0 <= b0;
      bank_cfg[target].dz_first <= DepthStepW'({z0_dz, 1'b0}) + DepthStepW'(dz_square);
      bank_cfg[target].dz_inc <= DepthStepW'({dz_square, 1'b0});
      bank_cfg[target].lateral_first <= (StepW'(b0_dx) <<< 4) + StepW'({dx_square, 6'b0});
      bank_cfg[target].lateral_inc <= StepW'({dx_square, 4'b0});
      bank_cfg[target].lateral_group_inc <= StepW'({dx_square, 7'b0});
    end
  end

  // lane constants follow the bank by one cycle
  assign lane_pitch = raw.elem_pitch;
  assign lane_dx_pitch = {dx_pitch, 4'b0};
  assign lane_const_write = load_busy && count == CountW'(3);
  assign lane_const_bank = target;

  // table reads
  logic reading;
  logic [CountW-1:0] read_index;
  logic read_valid_q;
  logic read_window_q;
  logic [WindowW-1:0] read_index_q;

  assign read_index = count - CountW'(ReadFirst);
  assign reading = load_busy && count >= CountW'(ReadFirst) && count < read_end;
  assign tbl_rd_valid = reading;
  assign tbl_rd_ctx = context_index;
  assign tbl_rd_is_window = read_index < CountW'(WindowEntries);
  assign tbl_rd_index = tbl_rd_is_window ? WindowW'(read_index) :
      WindowW'(read_index - CountW'(WindowEntries));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= reading;
    end
  end

  always_ff @(posedge clk) begin
    read_window_q <= tbl_rd_is_window;
    read_index_q  <= tbl_rd_index;
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      if (read_window_q) begin
        bank_window[target][read_index_q] <= tbl_rd_window;
      end else begin
        bank_angle[target][read_index_q[$clog2(Angles)-1:0]] <= tbl_rd_angle;
      end
    end
  end

  // start values: each unit serves a few neighbouring lanes, slot-major
  logic feeding;
  logic [FeedIndexW-1:0] feed_index;

  assign feed_index = FeedIndexW'(count - CountW'(FeedFirst));
  assign feeding = load_busy && count >= CountW'(FeedFirst) && count < CountW'(FeedFirst + Feeds);

  for (genvar unit = 0; unit < Units; unit++) begin : g_unit
    logic                         valid_a;
    logic                         valid_b;
    logic                         valid_c;
    logic                         valid_d;
    logic        [FeedIndexW-1:0] tag_a;
    logic        [FeedIndexW-1:0] tag_b;
    logic        [FeedIndexW-1:0] tag_c;
    logic        [FeedIndexW-1:0] tag_d;
    logic        [   SquareW-1:0] low_sum_c;
    logic        [   OffsetW+9:0] product_high_c;
    logic signed [     OffsetW:0] offset_a;
    logic        [   OffsetW-1:0] magnitude_b;
    logic        [   SquareW-1:0] square_d;
    logic                         root_valid;
    logic        [    RangeW-1:0] root;
    logic signed [  ResidueW-1:0] residue;
    logic        [FeedIndexW-1:0] root_tag;
    logic        [           6:0] lane_index;

    assign lane_index = 7'(unit * StartLanesPerUnit) + 7'(feed_index[StartLaneW-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_a <= 1'b0;
        valid_b <= 1'b0;
        valid_c <= 1'b0;
        valid_d <= 1'b0;
      end else begin
        valid_a <= feeding;
        valid_b <= valid_a;
        valid_c <= valid_b;
        valid_d <= valid_c;
      end
    end

    // lateral offset, square, plus the depth square
    always_ff @(posedge clk) begin
      tag_a <= feed_index;
      offset_a <= (OffsetW + 1)'(bank_cfg[target].b0) +
          (OffsetW + 1)'(8'(feed_index[FeedIndexW-1:StartLaneW]) * 8'(bank_cfg[target].dx)) -
          (OffsetW + 1)'(15'(lane_index) * 15'(raw.elem_pitch));
      tag_b <= tag_a;
      magnitude_b <= offset_a[OffsetW] ? OffsetW'(-offset_a) : OffsetW'(offset_a);
      tag_c <= tag_b;
      // z0_square joins the low product, so that the square is a two-operand add
      low_sum_c <= SquareW'(magnitude_b * magnitude_b[8:0]) + SquareW'(z0_square);
      product_high_c <= (OffsetW + 10)'(magnitude_b * magnitude_b[OffsetW-1:9]);
      tag_d <= tag_c;
      square_d <= low_sum_c + (SquareW'(product_high_c) << 9);
    end

    ysr_isqrt #(
        .InW (SquareW),
        .TagW(FeedIndexW)
    ) u_isqrt (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (valid_d),
        .in_value   (square_d),
        .in_tag     (tag_d),
        .out_valid  (root_valid),
        .out_root   (root),
        .out_residue(residue),
        .out_tag    (root_tag)
    );

    assign start_value[unit].valid = root_valid;
    assign start_value[unit].lane = root_tag[StartLaneW-1:0];
    assign start_value[unit].slot = root_tag[FeedIndexW-1:StartLaneW];
    assign start_value[unit].range = root;
    assign start_value[unit].residue = residue;
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !load_busy)
  else $error("bank load requested while busy");
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_valid |-> load_busy)
  else $error("table read outside a load");

endmodule
