module ysr_dma_program
  import ysr_pkg::*;
  import ysr_dma_pkg::*;
#(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned CtxIndexW = clog2_min1(Contexts),
    localparam int unsigned Programs = ProgramKinds * Contexts,
    localparam int unsigned ProgramW = clog2_min1(Programs)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic     [Contexts-1:0] run,
    input  logic     [Contexts-1:0] dead,
    input  logic     [Contexts-1:0] kill,
    input  logic     [Contexts-1:0] run_set,
    input  logic     [Contexts-1:0] wake,
    input  logic     [AxiAddrW-1:0] ring_cmdptr     [Contexts],
    input  logic     [AxiAddrW-1:0] image_cmdptr    [Contexts],
    input  logic     [AxiAddrW-1:0] filter_cmdptr   [Contexts],
    output logic     [Contexts-1:0] rd_valid,
    input  logic     [Contexts-1:0] rd_ready,
    output dma_req_t                rd_req          [Contexts],
    input  logic                    r_valid,
    input  ctx_t                    r_ctx,
    input  logic     [AxiDataW-1:0] r_data,
    output logic     [Programs-1:0] head_valid,
    output buffer_t                 head            [Programs],
    input  logic     [Programs-1:0] head_pop,
    output logic     [Programs-1:0] ended,
    output logic     [Contexts-1:0] program_error,
    output logic     [AxiAddrW-1:0] ring_cmdptr_rb  [Contexts],
    output logic     [AxiAddrW-1:0] image_cmdptr_rb [Contexts],
    output logic     [AxiAddrW-1:0] filter_cmdptr_rb[Contexts],
    output logic     [Contexts-1:0] busy
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankDepth = Programs * 2;
  localparam int unsigned BankAddrW = clog2_min1(BankDepth);

  typedef enum logic [1:0] {
    SlotEmpty,
    SlotWant,
    SlotFetching,
    SlotReady
  } slot_e;

  typedef enum logic [1:0] {
    RereadNone,
    RereadWant,
    RereadBusy
  } reread_e;

  // per program
  slot_e slot_state[Programs];
  logic [DescAddrW-1:0] slot_addr[Programs];
  logic [DescZW-1:0] slot_z[Programs];
  logic [DescZW-1:0] slot_index[Programs];
  logic [AxiAddrW-1:0] slot_branch[Programs];
  logic [Programs-1:0] loading;
  logic [Programs-1:0] load_due;
  logic [Programs-1:0] at_end;
  logic [Programs-1:0] last_valid;
  logic [DescAddrW-1:0] last_desc[Programs];
  reread_e reread[Programs];
  logic [Programs-1:0] wake_flag;
  logic [AxiAddrW-1:0] view[Programs];

  // per context descriptor read in flight
  logic [Contexts-1:0] op_busy;
  logic [1:0] op_kind[Contexts];
  logic [Contexts-1:0] op_branch;
  logic [1:0] op_offset[Contexts];
  logic [DescZW-1:0] op_count[Contexts];
  logic [1:0] op_beats[Contexts];
  logic [1:0] op_beat[Contexts];
  logic [DescAddrW-1:0] op_block[Contexts];

  // program p = 3 * ctx + kind, decoded by table because the program count is not a power of two
  function automatic logic [CtxIndexW-1:0] ctx_of(logic [ProgramW-1:0] index);
    logic [CtxIndexW-1:0] ctx;
    ctx = '0;
    for (int p = 0; p < Programs; p++) begin
      if (index == ProgramW'(p)) begin
        ctx = CtxIndexW'(p / ProgramKinds);
      end
    end
    return ctx;
  endfunction

  function automatic logic [1:0] kind_of(logic [ProgramW-1:0] index);
    logic [1:0] kind;
    kind = '0;
    for (int p = 0; p < Programs; p++) begin
      if (index == ProgramW'(p)) begin
        kind = 2'(p % ProgramKinds);
      end
    end
    return kind;
  endfunction

  function automatic logic [ProgramW-1:0] program_of(logic [CtxIndexW-1:0] ctx, logic [1:0] kind);
    return ProgramW'(ctx) * ProgramW'(ProgramKinds) + ProgramW'(kind);
  endfunction

  function automatic logic bad_z(logic [DescZW-1:0] z);
    return 32'(z) > BlockMax;
  endfunction

  // descriptor read arbitration
  logic [Programs-1:0] fetch_want;
  logic [Programs-1:0] fetch_grant;
  logic [ProgramW-1:0] fetch_index;
  logic fetch_valid;
  logic fetch_run;
  logic fetch_take;
  logic [Contexts-1:0] run_q;
  logic [Programs-1:0] program_run;
  logic a_valid;
  logic a_move;
  logic a_branch;
  logic [DescAddrW-1:0] a_base;
  logic [DescZW-1:0] a_count;
  // one issue slot per context, so a context at its read limit holds only its own fetch
  logic [Contexts-1:0] b_valid;
  logic [Contexts-1:0] b_second;
  logic [Contexts-1:0] b_two;
  logic [AxiAddrW-1:0] b_addr[Contexts][2];
  logic [7:0] b_len[Contexts][2];
  logic [Contexts-1:0] b_done;
  logic [CtxIndexW-1:0] a_ctx;
  logic [1:0] a_kind;

  // the requests see run one cycle late, because the port's delay and the 24-way arbiter do not fit one
  // cycle, and the grant is checked against the port so that no fetch starts once run has fallen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      run_q <= run;
    end
  end

  always_comb begin
    for (int p = 0; p < Programs; p++) begin
      fetch_want[p] = !dead[p/ProgramKinds] && run_q[p/ProgramKinds] && !op_busy[p/ProgramKinds] &&
          ((slot_state[p] == SlotWant) || (reread[p] == RereadWant));
      program_run[p] = run[p/ProgramKinds];
    end
  end

  ysr_rr_arb #(
      .N(Programs)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_want),
      .advance    (fetch_take),
      .grant      (fetch_grant),
      .grant_index(fetch_index),
      .grant_valid(fetch_valid)
  );

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      b_done[c] = b_valid[c] && rd_ready[c] && (!b_two[c] || b_second[c]);
    end
  end

  assign a_move = a_valid && (!b_valid[a_ctx] || b_done[a_ctx]);
  assign fetch_run = |(fetch_grant & program_run);
  assign fetch_take = fetch_valid && fetch_run && (!a_valid || a_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid  <= 1'b0;
      a_ctx    <= '0;
      a_kind   <= '0;
      a_branch <= 1'b0;
      a_base   <= '0;
      a_count  <= '0;
    end else begin
      if (fetch_take) begin
        a_valid <= 1'b1;
        a_ctx <= ctx_of(fetch_index);
        a_kind <= kind_of(fetch_index);
        a_branch <= (slot_state[fetch_index] != SlotWant);
        a_base <= (slot_state[fetch_index] == SlotWant) ? slot_addr[fetch_index] :
            last_desc[fetch_index];
        a_count <= (slot_state[fetch_index] == SlotWant) ? slot_z[fetch_index] : DescZW'(1);
      end else if (a_move) begin
        a_valid <= 1'b0;
      end
    end
  end

  // burst split at the 4 KB line
  logic [DescAddrW-3:0] a_beat_addr;
  logic [1:0] a_beats;
  logic [6:0] a_room;
  logic [1:0] a_first_beats;

  assign a_beat_addr = a_base[DescAddrW-1:2];
  assign a_beats = 2'(({2'b00, a_base[1:0]} + a_count - 1'b1) >> 2) + 1'b1;
  assign a_room = 7'd64 - {1'b0, a_beat_addr[5:0]};
  assign a_first_beats = (7'(a_beats) <= a_room) ? a_beats : 2'(a_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= '0;
      b_second <= '0;
      b_two    <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (a_move && (a_ctx == CtxIndexW'(c))) begin
          b_valid[c]  <= 1'b1;
          b_second[c] <= 1'b0;
          b_two[c]    <= (a_first_beats != a_beats);
        end else if (b_done[c]) begin
          b_valid[c] <= 1'b0;
        end else if (b_valid[c] && rd_ready[c]) begin
          b_second[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_move) begin
      b_addr[a_ctx][0] <= {a_beat_addr, 6'd0};
      b_len[a_ctx][0]  <= 8'(a_first_beats - 1'b1);
      b_addr[a_ctx][1] <= {a_beat_addr[DescAddrW-3:6] + 1'b1, 12'd0};
      b_len[a_ctx][1]  <= 8'(a_beats) - 8'(a_first_beats) - 8'd1;
    end
  end

  assign rd_valid = b_valid;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      rd_req[c] = '0;
      rd_req[c].ctx = ctx_t'(c);
      rd_req[c].cls = TcDescriptor;
      rd_req[c].addr = b_addr[c][b_second[c]];
      rd_req[c].len = b_len[c][b_second[c]];
      rd_req[c].size = BeatSize;
    end
  end

  // descriptor data
  logic r1_valid;
  logic [CtxIndexW-1:0] r1_ctx;
  logic [AxiDataW-1:0] r1_data;
  logic [ProgramW-1:0] r1_prog;
  logic r1_final;
  logic [Banks-1:0] bank_we;
  logic [BankAddrW-1:0] bank_waddr[Banks];
  desc_entry_t bank_wdata[Banks];
  logic [AxiAddrW-1:0] r1_branch_block;
  logic [AxiAddrW-1:0] r1_branch_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_ctx   <= '0;
    end else begin
      r1_valid <= r_valid && !dead[r_ctx[CtxIndexW-1:0]] && op_busy[r_ctx[CtxIndexW-1:0]];
      r1_ctx   <= r_ctx[CtxIndexW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      r1_data <= r_data;
    end
  end

  assign r1_prog  = program_of(r1_ctx, op_kind[r1_ctx]);
  assign r1_final = (op_beat[r1_ctx] == op_beats[r1_ctx] - 1'b1);

  always_comb begin
    logic [1:0] slot;
    logic signed [5:0] index;
    // the status word of a descriptor is not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [127:0] words;
    /* verilator lint_on UNUSEDSIGNAL */
    r1_branch_block = '0;
    r1_branch_word  = r1_data[128*op_offset[r1_ctx]+64+:32];
    for (int b = 0; b < Banks; b++) begin
      slot = 2'(b) + op_offset[r1_ctx];
      index = $signed({2'b00, op_beat[r1_ctx], 2'b00}) + $signed({4'b0000, slot}) -
          $signed({4'b0000, op_offset[r1_ctx]});
      words = r1_data[128*slot+:128];
      bank_we[b] = r1_valid && !dead[r1_ctx] && !op_branch[r1_ctx] && (index >= 0) &&
          (index < $signed({2'b00, op_count[r1_ctx]}));
      bank_waddr[b] = BankAddrW'({r1_prog, index[2]});
      bank_wdata[b] = '{
          bad:
          (
          words[31:29] != '0
          ) || (
          words[27:24] != '0
          ) || (
          words[7:0] != '0
          ) || (
          words[23:8] == '0
          ) || (
          words[39:32] != '0
          ),
          irq: words[28],
          page: words[63:40],
          count: words[23:8]
      };
      if (index == $signed({2'b00, op_count[r1_ctx]}) - 6'sd1) begin
        r1_branch_block = words[95:64];
      end
    end
  end

  // prefetch banks, one descriptor per bank and row
  logic load_take;
  logic [Programs-1:0] load_want;
  logic [Programs-1:0] load_grant;
  logic [Programs-1:0] slot_last;
  logic [Programs-1:0] branch_on;
  logic [ProgramW-1:0] load_index;
  desc_entry_t bank_rdata[Banks];
  logic ld_valid;
  logic [ProgramW-1:0] ld_prog;
  logic [1:0] ld_bank;
  logic [DescAddrW-1:0] ld_block;
  logic [CtxIndexW-1:0] ld_ctx;
  logic [DescZW-1:0] ld_z;
  logic [DescZW-1:0] ld_index;
  logic ld_end;
  desc_entry_t ld_entry;
  logic [DescAddrW-1:0] ld_desc;
  logic load_last;
  logic [DescZW-1:0] load_branch_z;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    ysr_ram_1r1w #(
        .Depth(BankDepth),
        .Width($bits(desc_entry_t))
    ) u_bank (
        .clk  (clk),
        .re   (load_take),
        .raddr(BankAddrW'({load_index, slot_index[load_index][2]})),
        .rdata(bank_rdata[b]),
        .we   (bank_we[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b])
    );
  end

  // the block end and branch of every slot are decoded ahead of the grant, which then selects them
  always_comb begin
    for (int p = 0; p < Programs; p++) begin
      load_want[p] = (slot_state[p] == SlotReady) && !head_valid[p] && !loading[p] &&
          !dead[p/ProgramKinds];
      slot_last[p] = (slot_index[p] + 1'b1 == slot_z[p]);
      branch_on[p] = (slot_branch[p][3:0] != '0) && !bad_z(slot_branch[p][3:0]);
    end
  end

  ysr_rr_arb #(
      .N(Programs)
  ) u_load_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (load_want),
      .advance    (load_take),
      .grant      (load_grant),
      .grant_index(load_index),
      .grant_valid(load_take)
  );

  // load_due mirrors load_want from a register, so that busy covers a ready slot waiting for its head load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_due <= '0;
    end else begin
      for (int p = 0; p < Programs; p++) begin
        if (load_grant[p] || kill[p/ProgramKinds] || run_set[p/ProgramKinds] || dead[p/ProgramKinds]) begin
          load_due[p] <= 1'b0;
        end else if (r1_valid && r1_final && !op_branch[r1_ctx] && (r1_prog == ProgramW'(p)) &&
                     (!head_valid[p] || head_pop[p])) begin
          load_due[p] <= 1'b1;
        end else if ((slot_state[p] == SlotReady) && (head_pop[p] ||
                     (ld_valid && (ld_prog == ProgramW'(p)) && ld_entry.bad))) begin
          load_due[p] <= 1'b1;
        end
      end
    end
  end

  assign load_last = |(load_grant & slot_last);
  assign load_branch_z = slot_branch[load_index][DescZW-1:0];
  assign ld_entry = bank_rdata[ld_bank];
  assign ld_desc = ld_block + DescAddrW'(ld_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      ld_prog <= '0;
      ld_ctx <= '0;
      ld_bank <= '0;
      ld_block <= '0;
      ld_z <= '0;
      ld_index <= '0;
      ld_end <= 1'b0;
    end else begin
      ld_valid <= load_take;
      if (load_take) begin
        ld_prog <= load_index;
        ld_ctx <= ctx_of(load_index);
        ld_bank <= slot_index[load_index][1:0];
        ld_block <= slot_addr[load_index];
        ld_z <= slot_z[load_index];
        ld_index <= slot_index[load_index];
        ld_end <= load_last && (load_branch_z == '0);
      end
    end
  end

  logic [AxiAddrW-1:0] start_ptr[Programs];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      start_ptr[ProgramKinds*c+ProgramRing] = ring_cmdptr[c];
      start_ptr[ProgramKinds*c+ProgramImage] = image_cmdptr[c];
      start_ptr[ProgramKinds*c+ProgramFiltered] = filter_cmdptr[c];
    end
  end

  // program state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Programs; p++) begin
        slot_state[p] <= SlotEmpty;
        slot_addr[p] <= '0;
        slot_z[p] <= '0;
        slot_index[p] <= '0;
        slot_branch[p] <= '0;
        last_desc[p] <= '0;
        reread[p] <= RereadNone;
        view[p] <= '0;
        head[p] <= '0;
      end
      loading <= '0;
      at_end <= '1;
      last_valid <= '0;
      wake_flag <= '0;
      head_valid <= '0;
      op_busy <= '0;
      op_branch <= '0;
      for (int c = 0; c < Contexts; c++) begin
        op_kind[c]   <= '0;
        op_offset[c] <= '0;
        op_count[c]  <= '0;
        op_beats[c]  <= '0;
        op_beat[c]   <= '0;
        op_block[c]  <= '0;
      end
    end else begin
      // load into the head
      for (int p = 0; p < Programs; p++) begin
        if (load_grant[p]) begin
          loading[p] <= 1'b1;
          slot_index[p] <= slot_index[p] + 1'b1;
          if (slot_last[p]) begin
            if (branch_on[p]) begin
              slot_state[p] <= SlotWant;
              slot_addr[p] <= slot_branch[p][AxiAddrW-1:4];
              slot_z[p] <= slot_branch[p][3:0];
            end else begin
              slot_state[p] <= SlotEmpty;
            end
          end
        end
      end

      if (ld_valid) begin
        loading[ld_prog] <= 1'b0;
        if (!dead[ld_ctx]) begin
          view[ld_prog] <= {ld_block, ld_z};
          if (!ld_entry.bad) begin
            head_valid[ld_prog] <= 1'b1;
            head[ld_prog] <= '{
                desc: ld_desc,
                page: ld_entry.page,
                count: ld_entry.count,
                irq: ld_entry.irq
            };
          end
          if (ld_end) begin
            at_end[ld_prog] <= 1'b1;
            last_valid[ld_prog] <= 1'b1;
            last_desc[ld_prog] <= ld_desc;
          end
        end
      end

      // descriptor read finished
      if (r1_valid && !dead[r1_ctx]) begin
        op_beat[r1_ctx] <= op_beat[r1_ctx] + 1'b1;
        if (r1_final) begin
          op_busy[r1_ctx] <= 1'b0;
          if (!op_branch[r1_ctx]) begin
            slot_state[r1_prog]  <= SlotReady;
            slot_index[r1_prog]  <= '0;
            slot_branch[r1_prog] <= r1_branch_block;
          end else begin
            reread[r1_prog] <= RereadNone;
            view[r1_prog]   <= r1_branch_word;
            if ((r1_branch_word[3:0] != '0) && !bad_z(r1_branch_word[3:0])) begin
              slot_state[r1_prog] <= SlotWant;
              slot_addr[r1_prog] <= r1_branch_word[AxiAddrW-1:4];
              slot_z[r1_prog] <= r1_branch_word[3:0];
              at_end[r1_prog] <= 1'b0;
            end
          end
        end
      end

      // descriptor read granted
      if (fetch_take) begin
        op_busy[ctx_of(fetch_index)] <= 1'b1;
        if (slot_state[fetch_index] == SlotWant) begin
          slot_state[fetch_index] <= SlotFetching;
        end else begin
          reread[fetch_index] <= RereadBusy;
          wake_flag[fetch_index] <= 1'b0;
        end
      end
      if (a_move) begin
        op_kind[a_ctx]   <= a_kind;
        op_branch[a_ctx] <= a_branch;
        op_offset[a_ctx] <= a_base[1:0];
        op_count[a_ctx]  <= a_count;
        op_beats[a_ctx]  <= a_beats;
        op_beat[a_ctx]   <= '0;
        op_block[a_ctx]  <= a_base;
      end

      for (int p = 0; p < Programs; p++) begin
        if (head_pop[p]) begin
          head_valid[p] <= 1'b0;
          if (at_end[p] && (slot_state[p] == SlotEmpty)) begin
            view[p] <= slot_branch[p];
          end
        end
        if (wake[p/ProgramKinds] && !dead[p/ProgramKinds]) begin
          wake_flag[p] <= 1'b1;
        end
        if (at_end[p] && last_valid[p] && wake_flag[p] && (reread[p] == RereadNone) &&
            (slot_state[p] == SlotEmpty) && !loading[p] && !dead[p/ProgramKinds]) begin
          reread[p] <= RereadWant;
        end
      end

      // kill freezes the programs, run set restarts them
      for (int c = 0; c < Contexts; c++) begin
        for (int k = 0; k < ProgramKinds; k++) begin
          if (kill[c]) begin
            slot_state[ProgramKinds*c+k] <= SlotEmpty;
            reread[ProgramKinds*c+k] <= RereadNone;
            head_valid[ProgramKinds*c+k] <= 1'b0;
            if (op_busy[c] && !op_branch[c] && (op_kind[c] == 2'(k))) begin
              view[ProgramKinds*c+k] <= {op_block[c], op_count[c]};
            end
          end
          if (run_set[c]) begin
            slot_addr[ProgramKinds*c+k] <= start_ptr[ProgramKinds*c+k][AxiAddrW-1:4];
            slot_z[ProgramKinds*c+k] <= start_ptr[ProgramKinds*c+k][3:0];
            slot_index[ProgramKinds*c+k] <= '0;
            slot_state[ProgramKinds*c+k] <= ((start_ptr[ProgramKinds*c+k][3:0] != '0) && !bad_z(
                start_ptr[ProgramKinds*c+k][3:0]
            )) ? SlotWant : SlotEmpty;
            at_end[ProgramKinds*c+k] <= (start_ptr[ProgramKinds*c+k][3:0] == '0);
            last_valid[ProgramKinds*c+k] <= 1'b0;
            head_valid[ProgramKinds*c+k] <= 1'b0;
            wake_flag[ProgramKinds*c+k] <= 1'b0;
            reread[ProgramKinds*c+k] <= RereadNone;
            view[ProgramKinds*c+k] <= start_ptr[ProgramKinds*c+k];
          end
        end
        if (kill[c] || run_set[c]) begin
          op_busy[c] <= 1'b0;
        end
      end
    end
  end

  // program errors: a malformed descriptor, a branch with Z above eight, a bad start
  always_comb begin
    program_error = '0;
    if (ld_valid && ld_entry.bad) begin
      program_error[ld_ctx] = 1'b1;
    end
    if (load_take && load_last && bad_z(load_branch_z)) begin
      program_error[ctx_of(load_index)] = 1'b1;
    end
    if (r1_valid && r1_final && op_branch[r1_ctx] && bad_z(r1_branch_word[3:0])) begin
      program_error[r1_ctx] = 1'b1;
    end
    for (int c = 0; c < Contexts; c++) begin
      for (int k = 0; k < ProgramKinds; k++) begin
        if (run_set[c] && bad_z(start_ptr[ProgramKinds*c+k][3:0])) begin
          program_error[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Programs; p++) begin
      ended[p] = !head_valid[p] && !loading[p] && (slot_state[p] == SlotEmpty) && at_end[p] &&
          (reread[p] == RereadNone) && !(wake_flag[p] && last_valid[p]);
    end
    for (int c = 0; c < Contexts; c++) begin
      ring_cmdptr_rb[c] = view[ProgramKinds*c+ProgramRing];
      image_cmdptr_rb[c] = view[ProgramKinds*c+ProgramImage];
      filter_cmdptr_rb[c] = view[ProgramKinds*c+ProgramFiltered];
      busy[c] = op_busy[c] || (loading[ProgramKinds*c+:ProgramKinds] != '0) ||
          (load_due[ProgramKinds*c+:ProgramKinds] != '0) ||
          (a_valid && (a_ctx == CtxIndexW'(c))) ||
          b_valid[c] || (r1_valid && (r1_ctx == CtxIndexW'(c)));
    end
  end

`ifndef SYNTHESIS
  fetch_only_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> run[ctx_of(fetch_index)])
  else $error("ysr_dma_program: descriptor read granted while run is clear");

  one_read_per_context :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> !op_busy[ctx_of(fetch_index)])
  else $error("ysr_dma_program: second descriptor read for a context");

  // a waiting request keeps its slot and burst
  for (genvar c = 0; c < Contexts; c++) begin : g_slots
    logic waited;
    logic waited_second;

    always_ff @(posedge clk) begin
      waited <= rd_valid[c] && !rd_ready[c];
      waited_second <= b_second[c];
    end

    request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited |-> rd_valid[c] && (b_second[c] == waited_second))
    else $error("ysr_dma_program: request of context %0d changed while waiting", c);
  end

  fetch_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && !dead[a_ctx] |-> a_move)
  else $error("ysr_dma_program: fetch stage held by another fetch of its context");

  for (genvar p = 0; p < Programs; p++) begin : g_load_due
    load_due_exact :
    assert property (@(posedge clk) disable iff (!rst_n) !dead[p/ProgramKinds] |-> load_due[p] == load_want[p])
    else $error("ysr_dma_program: load_due of program %0d differs from a waiting head load", p);
  end

  load_from_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take |-> slot_index[load_index] < slot_z[load_index])
  else $error("ysr_dma_program: load past the end of the block");
`endif

endmodule
