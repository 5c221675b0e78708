// =============================================================================
// cht_tx_select_shaper.sv : CBS credits and DRR deficits of one port
// =============================================================================

module cht_tx_select_shaper
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input shaper_entry_t [NUM_TC-1:0] shaper,
    input logic          [NUM_TC-1:0] backlogged,
    input logic                       advance,

    // Visit at acceptance, charge two cycles later
    input logic           visit_valid,
    input tc_t            visit_class,
    input logic           visit_channel,
    input logic           charge_valid,
    input tc_t            charge_class,
    input logic [LEN_W:0] charge_bytes,

    output logic [  NUM_TC-1:0] credit_ok,
    output logic [  NUM_TC-1:0] deficit_ok,
    output tc_t  [CHANNELS-1:0] pointer
);

  localparam int FRACTION_W = 16;
  localparam int WHOLE_W = 18;
  localparam int CREDIT_W = WHOLE_W + FRACTION_W;
  localparam int DEFICIT_W = 18;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [DEFICIT_W:0] deficit_sum_t;

  localparam deficit_t DEFICIT_MAX = {1'b0, {(DEFICIT_W - 1) {1'b1}}};
  localparam deficit_t DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  credit_t  [NUM_TC-1:0] credit;
  deficit_t [NUM_TC-1:0] deficit;

  function automatic deficit_t saturate(deficit_sum_t sum);
    if (sum > deficit_sum_t'(DEFICIT_MAX)) return DEFICIT_MAX;
    if (sum < deficit_sum_t'(DEFICIT_MIN)) return DEFICIT_MIN;
    return deficit_t'(sum);
  endfunction

  // ===========================================================================
  // Class decode
  // ===========================================================================
  // The visited and the charged class are each picked out of the class state
  // by an AND-OR tree over a decoded select, so one adder serves every class.

  typedef struct packed {
    credit_t                   raised;
    logic [CREDIT_LIMIT_W-1:0] lo_credit;
    deficit_t                  deficit;
  } charge_pick_t;

  typedef struct packed {
    deficit_t             deficit;
    logic [QUANTUM_W-1:0] quantum;
  } visit_pick_t;

  logic         [NUM_TC-1:0] visit_select;
  logic         [NUM_TC-1:0] visit_hit;
  logic         [NUM_TC-1:0] charge_hit;
  charge_pick_t              charge_pick;
  visit_pick_t               visit_pick;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      visit_select[class_index] = visit_class == tc_t'(class_index);
      visit_hit[class_index]    = visit_valid && visit_select[class_index];
      charge_hit[class_index]   = charge_valid && charge_class == tc_t'(class_index);
    end
  end

  // ===========================================================================
  // Credit accrual
  // ===========================================================================
  // H and L are whole bytes, so their compares only need the integer part.

  credit_t [NUM_TC-1:0] raised;
  logic    [NUM_TC-1:0] below_high;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      whole_t over_high;
      raised[class_index] = credit[class_index]
          + (advance ? credit_t'(shaper[class_index].idle_slope) : credit_t'(0));
      over_high = raised[class_index][CREDIT_W-1:FRACTION_W] - whole_t'(shaper[class_index].hi_credit);
      below_high[class_index] = over_high[WHOLE_W-1];
    end
  end

  // ===========================================================================
  // Charged and visited class
  // ===========================================================================

  charge_pick_t [NUM_TC-1:0] charge_level;
  visit_pick_t  [NUM_TC-1:0] visit_level;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      charge_level[class_index] = '0;
      visit_level[class_index]  = '0;
      if (charge_hit[class_index]) begin
        charge_level[class_index].raised    = raised[class_index];
        charge_level[class_index].lo_credit = shaper[class_index].lo_credit;
        charge_level[class_index].deficit   = deficit[class_index];
      end
      if (visit_select[class_index]) begin
        visit_level[class_index].deficit = deficit[class_index];
        visit_level[class_index].quantum = shaper[class_index].quantum;
      end
    end
    for (int span = NUM_TC / 2; span > 0; span = span / 2) begin
      for (int node = 0; node < span; node++) begin
        charge_level[node] = charge_pick_t'(charge_level[2*node] | charge_level[2*node+1]);
        visit_level[node]  = visit_pick_t'(visit_level[2*node] | visit_level[2*node+1]);
      end
    end
    charge_pick = charge_level[0];
    visit_pick  = visit_level[0];
  end

  // ===========================================================================
  // Credit charge
  // ===========================================================================

  whole_t  charged_whole;
  whole_t  above_floor;
  credit_t charged;

  assign charged_whole = charge_pick.raised[CREDIT_W-1:FRACTION_W] - whole_t'(charge_bytes);
  assign above_floor = charged_whole + whole_t'(charge_pick.lo_credit);
  assign charged = above_floor[WHOLE_W-1]
      ? -credit_t'({charge_pick.lo_credit, {FRACTION_W{1'b0}}})
      : {charged_whole, charge_pick.raised[FRACTION_W-1:0]};

  // ===========================================================================
  // Credit rules
  // ===========================================================================

  credit_t [NUM_TC-1:0] credit_next;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      if (shaper[class_index].algorithm != ALG_CBS) begin
        credit_next[class_index] = '0;
      end else if (charge_hit[class_index]) begin
        credit_next[class_index] = charged;
      end else if (backlogged[class_index]) begin
        credit_next[class_index] = below_high[class_index] ? raised[class_index]
                                               : credit_t'({shaper[class_index].hi_credit,
                                                            {FRACTION_W{1'b0}}});
      end else if (credit[class_index][CREDIT_W-1]) begin
        credit_next[class_index] = raised[class_index][CREDIT_W-1] ? raised[class_index] : '0;
      end else begin
        credit_next[class_index] = '0;
      end
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================
  // visit_valid follows dequeue_ready, which arrives late in the cycle. The
  // visited sum is therefore formed for the addressed class whether or not the
  // visit takes place, and visit_valid only selects it ahead of the register.

  deficit_t visited;
  deficit_t paid;

  assign visited = saturate(
      deficit_sum_t'(visit_pick.deficit) + deficit_sum_t'({1'b0, visit_pick.quantum})
  );
  assign paid = saturate(
      deficit_sum_t'(charge_pick.deficit) - deficit_sum_t'({1'b0, charge_bytes})
  );

  deficit_t [NUM_TC-1:0] deficit_kept;
  deficit_t [NUM_TC-1:0] deficit_next;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      if (charge_hit[class_index]) begin
        deficit_kept[class_index] = paid;
      end else if (!backlogged[class_index]) begin
        deficit_kept[class_index] = '0;
      end else begin
        deficit_kept[class_index] = deficit[class_index];
      end

      if (shaper[class_index].algorithm != ALG_DRR) begin
        deficit_next[class_index] = '0;
      end else if (visit_hit[class_index]) begin
        deficit_next[class_index] = visited;
      end else begin
        deficit_next[class_index] = deficit_kept[class_index];
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit  <= '0;
      deficit <= '0;
      pointer <= '0;
    end else begin
      credit  <= credit_next;
      deficit <= deficit_next;
      if (visit_valid) begin
        pointer[visit_channel] <= visit_class;
      end
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      credit_ok[class_index]  = !credit[class_index][CREDIT_W-1];
      deficit_ok[class_index] = !deficit[class_index][DEFICIT_W-1];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic visit_meets_charge;

  assign visit_meets_charge = visit_valid && charge_valid && visit_class == charge_class;

  a_visit_apart_from_charge :
  assert property (@(posedge clk) disable iff (!rst_n) !visit_meets_charge);

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_hit));

  a_one_charge :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(charge_hit));
`endif

endmodule
