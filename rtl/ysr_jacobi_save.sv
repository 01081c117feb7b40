module ysr_jacobi_save #(
    parameter int unsigned ColGroups = 8
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input ysr_jacobi_pkg::state_e state,
    input logic [ysr_jacobi_pkg::BlockW-1:0] blocks,
    // read-out of the held store
    output ysr_jacobi_pkg::item_t save_item,
    output ysr_jacobi_pkg::entry_t save_entry[ysr_jacobi_pkg::EntriesPerUnit],
    // only the FP32 pair of each word is saved
    // verilator lint_off UNUSEDSIGNAL
    input ysr_jacobi_pkg::store_word_t data[ysr_jacobi_pkg::EntriesPerUnit],
    // verilator lint_on UNUSEDSIGNAL
    output logic save_valid,
    input logic save_ready,
    output logic [ysr_pkg::AxiDataW-1:0] save_data,
    output logic save_last,
    output logic save_empty,
    // write-back of the restore stream
    input logic restore_valid,
    output logic restore_ready,
    input logic [ysr_pkg::AxiDataW-1:0] restore_data,
    output logic restore_done,
    output logic restore_write,
    output ysr_jacobi_pkg::image_block_t restore_block,
    output logic [ysr_jacobi_pkg::ImageHalfW-1:0] restore_words
);

  import ysr_pkg::*;
  import ysr_jacobi_pkg::*;

  localparam int unsigned BufferDepth = 8;
  localparam int unsigned CountW = $clog2(BufferDepth + 1);

  typedef logic [BlockW-1:0] block_t;

  typedef struct packed {
    logic valid;
    logic low;
    logic high;
    logic last;
    logic low_spare;
    logic high_spare;
  } read_meta_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
  } beat_t;

  function automatic logic is_spare_owner(image_block_t at);
    return !at.in_v && (at.row == at.col);
  endfunction

  // first cycle of each phase
  state_e state_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last <= StIdle;
    end else begin
      state_last <= state;
    end
  end

  logic holding;
  logic hold_fresh;
  logic restoring;
  logic restore_fresh;

  assign holding = (state == StHold);
  assign hold_fresh = holding && (state_last != StHold);
  assign restoring = (state == StRestore);
  assign restore_fresh = restoring && (state_last != StRestore);

  // read cursor: a beat is read in one cycle when its two blocks are in one store and in different groups,
  // and in two cycles otherwise
  image_block_t read_at_q;
  logic read_half_q;
  logic read_finished_q;
  image_block_t read_at;
  logic read_half;
  logic read_finished;
  image_block_t read_next;
  image_block_t read_after_next;
  logic read_at_last;
  logic [3:0] read_group;
  logic [3:0] next_group;
  logic [3:0] high_group;
  logic pair_ok;
  logic credit;
  logic go;
  logic take_low;
  logic take_high;
  image_block_t high_at;
  logic item_last;
  read_meta_t meta_next;

  assign read_at = hold_fresh ? '0 : read_at_q;
  assign read_half = hold_fresh ? 1'b0 : read_half_q;
  assign read_finished = hold_fresh ? 1'b0 : read_finished_q;
  assign read_next = next_block(read_at, blocks);
  assign read_after_next = next_block(read_next, blocks);
  assign read_at_last = last_block(read_at, blocks);
  assign read_group = group_of(read_at.row[3:0], read_at.col[3:0]);
  assign next_group = group_of(read_next.row[3:0], read_next.col[3:0]);
  assign high_group = group_of(high_at.row[3:0], high_at.col[3:0]);
  assign pair_ok = !read_half && !read_at_last && (read_at.in_v == read_next.in_v) && (read_group != next_group);

  assign go = holding && !read_finished && credit;
  assign take_low = go && !read_half;
  assign take_high = go && (read_half || pair_ok);
  assign high_at = read_half ? read_at : read_next;
  assign item_last = (read_half || !pair_ok) ? read_at_last : last_block(read_next, blocks);

  always_comb begin
    meta_next = '0;
    meta_next.valid = go;
    meta_next.low = take_low;
    meta_next.high = take_high;
    meta_next.last = item_last;
    meta_next.low_spare = is_spare_owner(read_at);
    meta_next.high_spare = is_spare_owner(high_at);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_at_q <= '0;
      read_half_q <= 1'b0;
      read_finished_q <= 1'b1;
    end else begin
      read_at_q <= read_at;
      read_half_q <= read_half;
      read_finished_q <= read_finished;
      if (go) begin
        if (read_half) begin
          read_at_q <= read_next;
          read_half_q <= 1'b0;
          read_finished_q <= read_at_last;
        end else if (pair_ok) begin
          read_at_q <= read_after_next;
          read_finished_q <= last_block(read_next, blocks);
        end else if (read_at_last) begin
          read_finished_q <= 1'b1;
        end else begin
          read_at_q   <= read_next;
          read_half_q <= 1'b1;
        end
      end
    end
  end

  // read entries: the low block in slots 0 to 3, the high block in slots 4 to 7, quarter 2r+s in slot 2r+s
  logic [SizeW-1:0] low_row;
  logic [SizeW-1:0] low_col;
  logic [SizeW-1:0] high_row;
  logic [SizeW-1:0] high_col;

  always_comb begin
    save_item = '0;
    save_item.valid = go;
    save_item.kind = (take_low ? read_at.in_v : high_at.in_v) ? KindSaveV : KindSaveA;
    save_item.row = read_at.row;
    save_item.col = read_at.col;
    for (int quarter = 0; quarter < Quarters; quarter++) begin
      low_row = SizeW'({read_at.row, 1'(quarter >> 1)});
      low_col = SizeW'({read_at.col, 1'(quarter & 1)});
      high_row = SizeW'({high_at.row, 1'(quarter >> 1)});
      high_col = SizeW'({high_at.col, 1'(quarter & 1)});
      save_entry[quarter] = index_entry(low_row, low_col, take_low, ColGroups);
      save_entry[Quarters+quarter] = index_entry(high_row, high_col, take_high, ColGroups);
    end
  end

  // item description, aligned with the data of its read
  read_meta_t meta_line[SolverReadLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SolverReadLatency; stage++) begin
        meta_line[stage] <= '0;
      end
    end else if (kill || !holding) begin
      for (int stage = 0; stage < SolverReadLatency; stage++) begin
        meta_line[stage] <= '0;
      end
    end else begin
      meta_line[0] <= meta_next;
      for (int stage = 1; stage < SolverReadLatency; stage++) begin
        meta_line[stage] <= meta_line[stage-1];
      end
    end
  end

  // beats
  read_meta_t arrived;
  logic [ImageHalfW-1:0] low_half;
  logic [ImageHalfW-1:0] high_half;
  logic [ImageHalfW-1:0] low_held;
  beat_t beat_in;
  logic beat_push;

  assign arrived = meta_line[SolverReadLatency-1];

  // the spare lower quarter of a diagonal block of A goes out as zero
  always_comb begin
    for (int quarter = 0; quarter < Quarters; quarter++) begin
      low_half[quarter*ImageWordW+:ImageWordW] = (arrived.low_spare && quarter == 2) ? '0
          : data[quarter][ImageWordW-1:0];
      high_half[quarter*ImageWordW+:ImageWordW] = (arrived.high_spare && quarter == 2) ? '0
          : data[Quarters+quarter][ImageWordW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (arrived.valid && arrived.low) begin
      low_held <= low_half;
    end
  end

  assign beat_push = arrived.valid && (arrived.high || arrived.last);
  assign beat_in.data = {arrived.high ? high_half : '0, arrived.low ? low_half : low_held};
  assign beat_in.last = arrived.last;

  // outstanding beats, so that the buffer never refuses one
  logic [CountW-1:0] buffer_count;
  logic [CountW-1:0] owed;
  logic buffer_in_ready;
  logic buffer_out_valid;
  logic buffer_out_ready;
  beat_t buffer_out;

  always_comb begin
    owed = buffer_count;
    for (int stage = 0; stage < SolverReadLatency; stage++) begin
      owed += CountW'(meta_line[stage].valid && (meta_line[stage].high || meta_line[stage].last));
    end
  end

  assign credit = (32'(owed) < BufferDepth);

  // outside the held state the buffer drains without a valid beat at the port
  assign buffer_out_ready = save_ready || !holding;

  // the last flags have a buffer of their own, so that no flop memory exceeds 4,096 bits
  logic last_in_ready;
  logic last_out_valid;
  logic [CountW-1:0] last_count;

  ysr_fifo #(
      .T    (logic [AxiDataW-1:0]),
      .Depth(BufferDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (buffer_in_ready),
      .in_data  (beat_in.data),
      .out_valid(buffer_out_valid),
      .out_ready(buffer_out_ready),
      .out_data (buffer_out.data),
      .count    (buffer_count)
  );

  ysr_fifo #(
      .T    (logic),
      .Depth(BufferDepth)
  ) u_lasts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (last_in_ready),
      .in_data  (beat_in.last),
      .out_valid(last_out_valid),
      .out_ready(buffer_out_ready),
      .out_data (buffer_out.last),
      .count    (last_count)
  );

  assign save_valid = buffer_out_valid && holding;
  assign save_data  = buffer_out.data;
  assign save_last  = buffer_out.last;
  assign save_empty = (buffer_count == '0);

  // restore: one block per cycle, the beat taken with its second block or with the last block
  image_block_t restore_at_q;
  logic restore_half_q;
  logic restore_finished_q;
  image_block_t restore_at;
  logic restore_half;
  logic restore_finished;
  logic restore_take;

  assign restore_at = restore_fresh ? '0 : restore_at_q;
  assign restore_half = restore_fresh ? 1'b0 : restore_half_q;
  assign restore_finished = restore_fresh ? 1'b0 : restore_finished_q;
  assign restore_take = restoring && !restore_finished && restore_valid;
  assign restore_ready = restoring && !restore_finished && (restore_half || last_block(restore_at, blocks));
  assign restore_done = restoring && restore_finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_at_q <= '0;
      restore_half_q <= 1'b0;
      restore_finished_q <= 1'b1;
      restore_write <= 1'b0;
    end else begin
      restore_at_q <= restore_at;
      restore_half_q <= restore_half;
      restore_finished_q <= restore_finished;
      restore_write <= restore_take && !kill;
      if (restore_take) begin
        restore_at_q <= next_block(restore_at, blocks);
        restore_half_q <= !restore_half;
        restore_finished_q <= last_block(restore_at, blocks);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restore_take) begin
      restore_block <= restore_at;
      restore_words <= restore_half ? restore_data[ImageHalfW+:ImageHalfW] : restore_data[ImageHalfW-1:0];
    end
  end

  // the credit keeps the buffer from refusing a beat
  beat_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> buffer_in_ready)
  else $error("ysr_jacobi_save: the beat buffer refused a beat");

  // a held beat stays until it is taken or the held state ends
  save_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (save_valid && !save_ready && !kill) |=> !holding || (save_valid && $stable({save_data, save_last})))
  else $error("ysr_jacobi_save: a save beat changed before it was taken");

  // a read-out starts from an empty buffer
  save_starts_empty :
  assert property (@(posedge clk) disable iff (!rst_n) hold_fresh |-> (owed == '0))
  else $error("ysr_jacobi_save: a read-out started with beats of an earlier one");

  // two blocks read in one cycle come from one store and from different groups
  save_pair_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_low && take_high) |-> (read_at.in_v == high_at.in_v) && (read_group != high_group))
  else $error("ysr_jacobi_save: two save blocks of one cycle share a bank");

  restore_only_when_restoring :
  assert property (@(posedge clk) disable iff (!rst_n) restore_ready |-> restoring);

  beat_buffers_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_count == buffer_count && last_out_valid == buffer_out_valid && last_in_ready == buffer_in_ready)
  else $error("ysr_jacobi_save: the beat and last buffers differ");

endmodule
