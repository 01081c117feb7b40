module ysr_fire_drr #(
    parameter ysr_pkg::ysr_cfg_t Cfg = ysr_pkg::YsrDefaultCfg,
    parameter int unsigned CostW = 21,
    parameter int unsigned QuantumW = 32,
    localparam int unsigned Contexts = Cfg.num_contexts,
    localparam int unsigned DeficitW = QuantumW + 2
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic          [Contexts-1:0]               eligible,
    input  logic          [Contexts-1:0][   CostW-1:0] cost,
    input  logic          [Contexts-1:0][QuantumW-1:0] quantum,
    input  logic                                       hold,
    output logic                                       admit_valid,
    output ysr_pkg::ctx_t                              admit_ctx
);

  typedef enum logic [1:0] {
    DrrLoad,
    DrrCredit,
    DrrServe
  } drr_state_e;

  drr_state_e state;
  ysr_pkg::ctx_t pointer;
  logic [Contexts-1:0][DeficitW-1:0] deficit;
  logic [DeficitW-1:0] work_deficit;
  logic [DeficitW-1:0] work_cost;
  logic [DeficitW-1:0] work_quantum;
  logic [DeficitW:0] remainder;
  logic visit_eligible;
  logic enough;
  ysr_pkg::ctx_t pointer_next;
  logic found;
  ysr_pkg::ctx_t target;

  // first eligible context at or after the pointer; the ones in between are skipped in the same cycle
  always_comb begin
    found  = 1'b0;
    target = pointer;
    for (int step = int'(Contexts) - 1; step >= 0; step--) begin
      int unsigned index;
      index = 32'(pointer) + 32'(step);
      if (index >= Contexts) begin
        index = index - Contexts;
      end
      if (eligible[index]) begin
        found  = 1'b1;
        target = ysr_pkg::ctx_t'(index);
      end
    end
  end

  assign visit_eligible = eligible[pointer];
  assign remainder = {1'b0, work_deficit} - {1'b0, work_cost};
  assign enough = !remainder[DeficitW];
  assign pointer_next = (32'(pointer) == Contexts - 1) ? '0 : pointer + 1'b1;

  assign admit_valid = (state == DrrServe) && visit_eligible && !hold && enough;
  assign admit_ctx = pointer;

  // the visited context's deficit is worked in a local register and written back when it is left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DrrLoad;
      pointer <= '0;
      deficit <= '0;
      work_deficit <= '0;
      work_cost <= '0;
      work_quantum <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (!eligible[c]) begin
          deficit[c] <= '0;
        end
      end

      unique case (state)
        DrrLoad: begin
          if (found) begin
            pointer <= target;
            work_deficit <= deficit[target];
            work_cost <= DeficitW'(cost[target]);
            work_quantum <= DeficitW'(quantum[target]);
            state <= DrrCredit;
          end
        end

        DrrCredit: begin
          if (visit_eligible) begin
            work_deficit <= work_deficit + work_quantum;
            state <= DrrServe;
          end else begin
            pointer <= pointer_next;
            state   <= DrrLoad;
          end
        end

        DrrServe: begin
          if (!visit_eligible) begin
            pointer <= pointer_next;
            state   <= DrrLoad;
          end else if (!hold) begin
            if (enough) begin
              work_deficit <= remainder[DeficitW-1:0];
            end else begin
              deficit[pointer] <= work_deficit;
              pointer <= pointer_next;
              state <= DrrLoad;
            end
          end
        end

        default: state <= DrrLoad;
      endcase
    end
  end

`ifndef SYNTHESIS
  admit_only_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> eligible[admit_ctx])
  else $error("ysr_fire_drr: admission of an ineligible context");

  admit_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> !hold)
  else $error("ysr_fire_drr: admission while the next group is pending");

  deficit_below_cost :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DrrLoad && found |-> deficit[target] < DeficitW'(cost[target]))
  else $error("ysr_fire_drr: stored deficit reached the cost");

  ineligible_without_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) state == DrrLoad && !found |=> deficit == '0)
  else $error("ysr_fire_drr: deficit kept by an ineligible context");

  credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == DrrCredit && visit_eligible |-> !(work_deficit[DeficitW-1] || work_quantum[DeficitW-1]))
  else $error("ysr_fire_drr: deficit overflow");
`endif

endmodule
