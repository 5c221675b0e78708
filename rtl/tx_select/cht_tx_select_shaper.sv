// =============================================================================
// cht_tx_select_shaper.sv : CBS credits and DRR deficits per class
// =============================================================================

module cht_tx_select_shaper
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
#(
    parameter  cht_cfg_t CFG           = CHT_LARGE,
    localparam int       PORTS         = CFG.ports,
    localparam int       NUM_TQ        = tx_queues(CFG),
    localparam int       QUEUE_INDEX_W = $clog2(NUM_TQ)
) (
    input logic clk,
    input logic rst_n,

    input shaper_entry_t [NUM_TQ-1:0] shaper,
    input logic          [NUM_TQ-1:0] backlogged,
    input logic                       advance,

    // Visit at acceptance, charge two cycles later
    input logic                     visit_valid,
    input logic [QUEUE_INDEX_W-1:0] visit_queue,
    input logic                     charge_valid,
    input logic [QUEUE_INDEX_W-1:0] charge_queue,
    input logic [          LEN_W:0] charge_bytes,

    output logic [NUM_TQ-1:0] credit_ok,
    output logic [NUM_TQ-1:0] deficit_ok,
    output tc_t  [ PORTS-1:0] pointer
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

  credit_t  [NUM_TQ-1:0] credit;
  deficit_t [NUM_TQ-1:0] deficit;

  function automatic deficit_t saturate(deficit_sum_t sum);
    if (sum > deficit_sum_t'(DEFICIT_MAX)) return DEFICIT_MAX;
    if (sum < deficit_sum_t'(DEFICIT_MIN)) return DEFICIT_MIN;
    return deficit_t'(sum);
  endfunction

  // ===========================================================================
  // Queue decode
  // ===========================================================================
  // The visited and the charged queue are each picked out of the class state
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

  logic         [NUM_TQ-1:0] visit_hit;
  logic         [NUM_TQ-1:0] charge_hit;
  charge_pick_t              charge_pick;
  visit_pick_t               visit_pick;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      visit_hit[queue]  = visit_valid && visit_queue == QUEUE_INDEX_W'(queue);
      charge_hit[queue] = charge_valid && charge_queue == QUEUE_INDEX_W'(queue);
    end
  end

  // ===========================================================================
  // Credit accrual
  // ===========================================================================
  // H and L are whole bytes, so their compares only need the integer part.

  credit_t [NUM_TQ-1:0] raised;
  logic    [NUM_TQ-1:0] below_high;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      whole_t over_high;
      raised[queue] = credit[queue]
          + (advance ? credit_t'(shaper[queue].idle_slope) : credit_t'(0));
      over_high = raised[queue][CREDIT_W-1:FRACTION_W] - whole_t'(shaper[queue].hi_credit);
      below_high[queue] = over_high[WHOLE_W-1];
    end
  end

  // ===========================================================================
  // Charged and visited class
  // ===========================================================================

  charge_pick_t [NUM_TQ-1:0] charge_level;
  visit_pick_t  [NUM_TQ-1:0] visit_level;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      charge_level[queue] = '0;
      visit_level[queue]  = '0;
      if (charge_hit[queue]) begin
        charge_level[queue].raised    = raised[queue];
        charge_level[queue].lo_credit = shaper[queue].lo_credit;
        charge_level[queue].deficit   = deficit[queue];
      end
      if (visit_hit[queue]) begin
        visit_level[queue].deficit = deficit[queue];
        visit_level[queue].quantum = shaper[queue].quantum;
      end
    end
    for (int span = NUM_TQ / 2; span > 0; span = span / 2) begin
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

  credit_t [NUM_TQ-1:0] credit_next;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      if (shaper[queue].algorithm != ALG_CBS) begin
        credit_next[queue] = '0;
      end else if (charge_hit[queue]) begin
        credit_next[queue] = charged;
      end else if (backlogged[queue]) begin
        credit_next[queue] = below_high[queue] ? raised[queue]
                                               : credit_t'({shaper[queue].hi_credit,
                                                            {FRACTION_W{1'b0}}});
      end else if (credit[queue][CREDIT_W-1]) begin
        credit_next[queue] = raised[queue][CREDIT_W-1] ? raised[queue] : '0;
      end else begin
        credit_next[queue] = '0;
      end
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================

  deficit_t visited;
  deficit_t paid;

  assign visited = saturate(
      deficit_sum_t'(visit_pick.deficit) + deficit_sum_t'({1'b0, visit_pick.quantum})
  );
  assign paid = saturate(
      deficit_sum_t'(charge_pick.deficit) - deficit_sum_t'({1'b0, charge_bytes})
  );

  deficit_t [NUM_TQ-1:0] deficit_next;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      if (shaper[queue].algorithm != ALG_DRR) begin
        deficit_next[queue] = '0;
      end else if (visit_hit[queue]) begin
        deficit_next[queue] = visited;
      end else if (charge_hit[queue]) begin
        deficit_next[queue] = paid;
      end else if (!backlogged[queue]) begin
        deficit_next[queue] = '0;
      end else begin
        deficit_next[queue] = deficit[queue];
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
        pointer[visit_queue[QUEUE_INDEX_W-1:TC_W]] <= visit_queue[TC_W-1:0];
      end
    end
  end

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      credit_ok[queue]  = !credit[queue][CREDIT_W-1];
      deficit_ok[queue] = !deficit[queue][DEFICIT_W-1];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic visit_meets_charge;

  assign visit_meets_charge = visit_valid && charge_valid && visit_queue == charge_queue;

  a_visit_apart_from_charge :
  assert property (@(posedge clk) disable iff (!rst_n) !visit_meets_charge);

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(visit_hit));

  a_one_charge :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(charge_hit));
`endif

endmodule
