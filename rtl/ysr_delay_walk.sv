module ysr_delay_walk
  import ysr_pkg::*;
  import ysr_delay_pkg::*;
#(
    parameter int unsigned OutputLatency = 21,
    parameter int unsigned Angles = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               token_valid,
    output logic               token_ready,
    input  token_t             token,
    input  logic               pixel_hold,
    input  bank_cfg_t          bank_cfg       [2],
    input  angle_entry_t       bank_angle     [2][Angles],
    input  logic         [1:0] bank_in_flight,
    input  logic               start_in_flight,
    output logic               load_start,
    output ctx_t               load_ctx,
    output logic               load_bank,
    input  logic               load_busy,
    input  logic               load_done,
    output logic               advance,
    output logic               step_valid,
    output walk_step_t         step
);

  typedef enum logic [1:0] {
    WalkIdle   = 2'd0,
    WalkArmed  = 2'd1,
    WalkPixels = 2'd2
  } walk_state_e;

  // stall control
  logic hold_q;
  logic stall_odd;
  logic alive;
  logic parity;

  // waiting token
  logic nxt_valid;
  token_t nxt_tok;
  logic nxt_loaded;
  logic nxt_load_sent;
  logic nxt_prepared;
  logic nxt_bank;
  angle_entry_t nxt_angle;

  // current token and walk counters
  walk_state_e state;
  token_t cur_tok;
  logic cur_bank;
  logic signed [TxDelayW-1:0] cur_dcol;
  logic signed [TxDelayW-1:0] cur_drow;
  logic [SlotIndexW-1:0] slot;
  logic [GridDimW-1:0] row;
  logic [ColumnGroupW-1:0] column_group;
  logic [PixelW-1:0] pixel;

  // running geometry
  logic signed [TxFullW-1:0] tx_pixel;
  logic signed [TxFullW-1:0] tx_row;
  logic signed [TxFullW-1:0] tx_group;
  logic signed [OffsetW-1:0] offset_pixel;
  logic signed [OffsetW-1:0] offset_group;
  logic signed [StepW-1:0] lateral_pixel;
  logic signed [StepW-1:0] lateral_group;
  logic [DepthW-1:0] depth;
  logic [DepthStepW-1:0] depth_step;

  // bank parameters are read field by field
  // verilator lint_off UNUSEDSIGNAL
  bank_cfg_t cur_cfg;
  bank_cfg_t nxt_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic parity_ok;
  logic issue_pixel;
  logic issue_tag;
  logic last_pixel;
  logic finishing;
  logic take;
  logic accept;
  logic start_pending;
  logic signed [TxFullW-1:0] dcol_wide;
  logic signed [TxFullW-1:0] drow_wide;

  assign cur_cfg   = bank_cfg[cur_bank];
  assign nxt_bank  = nxt_tok.first ? !cur_bank : cur_bank;
  assign nxt_cfg   = bank_cfg[nxt_bank];
  assign dcol_wide = TxFullW'(cur_dcol);
  assign drow_wide = TxFullW'(cur_drow);

  // stall runs are stretched to an even length so that the output parity follows the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      stall_odd <= 1'b0;
      alive <= 1'b0;
      parity <= 1'b0;
    end else begin
      hold_q <= pixel_hold;
      stall_odd <= advance ? 1'b0 : !stall_odd;
      alive <= 1'b1;
      parity <= !parity;
    end
  end

  assign advance = alive && !hold_q && !stall_odd;
  assign parity_ok = parity == OutputLatency[0];

  // issue decisions
  assign last_pixel = (slot == SlotIndexW'(SlotCount - 1)) && (row == cur_cfg.rows - 1'b1) &&
      (column_group == cur_cfg.column_groups - 1'b1);
  assign issue_pixel = advance && cur_tok.full &&
      ((state == WalkPixels) || (state == WalkArmed && parity_ok));
  assign issue_tag = advance && (state == WalkArmed) && !cur_tok.full;
  assign finishing = issue_tag || (issue_pixel && last_pixel);
  assign take = advance && nxt_valid && nxt_prepared && ((state == WalkIdle) || finishing);
  assign accept = token_valid && token_ready;
  // a token enters only an empty waiting register, which keeps the walk decisions off the token_ready port
  assign token_ready = alive && !nxt_valid;

  // bank load requests
  assign start_pending = ((state == WalkArmed) && cur_tok.full) ||
      ((state == WalkPixels) && (column_group == '0) && (row == '0));
  assign load_start = nxt_valid && nxt_tok.first && !nxt_load_sent && !load_busy &&
      !bank_in_flight[!cur_bank] && !start_in_flight && !start_pending;
  assign load_ctx = nxt_tok.ctx;
  assign load_bank = !cur_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid <= 1'b0;
      nxt_tok <= '0;
      nxt_loaded <= 1'b0;
      nxt_load_sent <= 1'b0;
      nxt_prepared <= 1'b0;
    end else begin
      if (accept) begin
        nxt_valid <= 1'b1;
        nxt_tok <= token;
        nxt_loaded <= 1'b0;
        nxt_load_sent <= 1'b0;
        nxt_prepared <= 1'b0;
      end else begin
        if (take) begin
          nxt_valid <= 1'b0;
        end
        if (load_start) begin
          nxt_load_sent <= 1'b1;
        end
        if (load_done) begin
          nxt_loaded <= 1'b1;
        end
        nxt_prepared <= nxt_valid && !take && (!nxt_tok.first || nxt_loaded);
      end
    end
  end

  // angle entry of the waiting token, settled one cycle before it is taken
  always_ff @(posedge clk) begin
    nxt_angle <= bank_angle[nxt_bank][nxt_tok.angle];
  end

  // walk sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WalkIdle;
      cur_tok <= '0;
      cur_bank <= 1'b1;
      slot <= '0;
      row <= '0;
      column_group <= '0;
      pixel <= '0;
    end else if (advance) begin
      if (take) begin
        state <= WalkArmed;
        cur_tok <= nxt_tok;
        cur_bank <= nxt_bank;
        slot <= '0;
        row <= '0;
        column_group <= '0;
        pixel <= '0;
      end else if (finishing) begin
        state <= WalkIdle;
      end else if (issue_pixel) begin
        state <= WalkPixels;
        pixel <= pixel + 1'b1;
        slot  <= slot + 1'b1;
        if (slot == SlotIndexW'(SlotCount - 1)) begin
          if (row == cur_cfg.rows - 1'b1) begin
            row <= '0;
            column_group <= column_group + 1'b1;
          end else begin
            row <= row + 1'b1;
          end
        end
      end
    end
  end

  // running geometry, one add per register per cycle
  always_ff @(posedge clk) begin
    if (advance) begin
      if (take) begin
        cur_dcol <= nxt_angle.dcol;
        cur_drow <= nxt_angle.drow;
        tx_pixel <= TxFullW'(nxt_angle.origin);
        tx_row <= TxFullW'(nxt_angle.origin);
        tx_group <= TxFullW'(nxt_angle.origin);
        offset_pixel <= nxt_cfg.b0;
        offset_group <= nxt_cfg.b0;
        lateral_pixel <= nxt_cfg.lateral_first;
        lateral_group <= nxt_cfg.lateral_first;
        depth <= nxt_cfg.z0;
        depth_step <= nxt_cfg.dz_first;
      end else if (issue_pixel) begin
        if (slot != SlotIndexW'(SlotCount - 1)) begin
          tx_pixel <= tx_pixel + dcol_wide;
          offset_pixel <= offset_pixel + OffsetW'(cur_cfg.dx);
          lateral_pixel <= lateral_pixel + StepW'(cur_cfg.lateral_inc);
        end else if (row != cur_cfg.rows - 1'b1) begin
          tx_pixel <= tx_row + drow_wide;
          tx_row <= tx_row + drow_wide;
          offset_pixel <= offset_group;
          lateral_pixel <= lateral_group;
          depth <= depth + DepthW'(cur_cfg.dz);
          if (row != '0) begin
            depth_step <= depth_step + cur_cfg.dz_inc;
          end
        end else begin
          tx_pixel <= tx_group + (dcol_wide <<< 3);
          tx_row <= tx_group + (dcol_wide <<< 3);
          tx_group <= tx_group + (dcol_wide <<< 3);
          offset_pixel <= offset_group + (OffsetW'(cur_cfg.dx) <<< 3);
          offset_group <= offset_group + (OffsetW'(cur_cfg.dx) <<< 3);
          if (column_group != '0) begin
            lateral_pixel <= lateral_group + StepW'(cur_cfg.lateral_group_inc);
            lateral_group <= lateral_group + StepW'(cur_cfg.lateral_group_inc);
          end else begin
            lateral_pixel <= lateral_group;
          end
          depth <= cur_cfg.z0;
          depth_step <= cur_cfg.dz_first;
        end
      end
    end
  end

  // issued step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else if (advance) begin
      step_valid <= issue_pixel || issue_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      step.pixel <= issue_pixel;
      step.tag <= issue_tag;
      step.bank <= cur_bank;
      step.kind <= (row != '0) ? StepDepth : ((column_group == '0) ? StepStart : StepLateral);
      step.from_loop <= (row != '0) || ((column_group != '0) && (cur_cfg.rows == GridDimW'(1)));
      step.side_write <= issue_pixel && (row == '0);
      step.slot <= slot;
      step.tx <= tx_pixel;
      step.column_offset <= offset_pixel;
      step.depth <= depth;
      step.depth_step <= depth_step;
      step.lateral_step <= lateral_pixel;
      step.info.ctx <= cur_tok.ctx;
      step.info.angle <= cur_tok.angle;
      step.info.slot <= cur_tok.slot;
      step.info.first_angle <= cur_tok.first;
      step.info.last_angle <= cur_tok.last;
      step.info.first_pixel <= issue_pixel && (pixel == '0);
      step.info.last_pixel <= issue_pixel && last_pixel;
      step.info.broken <= cur_tok.broken;
      step.info.idle <= issue_tag;
      step.info.pixel <= issue_tag ? '0 : pixel;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) token_valid && !token_ready |=> token_valid)
  else $error("token_valid dropped without handshake");
  assert property (@(posedge clk) disable iff (!rst_n) token_valid && !token_ready |=> $stable(
      token
  ))
  else $error("token changed without handshake");
  assert property (@(posedge clk) disable iff (!rst_n) issue_pixel && (pixel == '0) |-> parity_ok)
  else $error("firing started on the wrong parity");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !(nxt_tok.first && !nxt_loaded))
  else $error("group started before its bank was loaded");
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_pixel && issue_tag))
  else $error("pixel and tag issued together");

endmodule
