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
  localparam int CREDIT_W = 18 + FRACTION_W;
  localparam int DEFICIT_W = 18;

  typedef logic signed [CREDIT_W-1:0] credit_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [DEFICIT_W:0] deficit_sum_t;

  localparam deficit_t DEFICIT_MAX = {1'b0, {(DEFICIT_W - 1) {1'b1}}};
  localparam deficit_t DEFICIT_MIN = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  credit_t  [NUM_TQ-1:0] credit;
  deficit_t [NUM_TQ-1:0] deficit;

  // ===========================================================================
  // Credits
  // ===========================================================================
  // The charge cycle skips the hi_credit clamp, so it needs one add and one
  // compare like the accrual. A class is backlogged in every charge cycle.

  credit_t  [NUM_TQ-1:0] credit_next;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      credit_t accrual;
      credit_t raised;
      credit_t over_high;
      credit_t charged;
      credit_t above_floor;
      credit_t high;
      credit_t floor_value;
      credit_t cost;

      accrual     = advance ? credit_t'(shaper[queue].idle_slope) : '0;
      high        = credit_t'({shaper[queue].hi_credit, {FRACTION_W{1'b0}}});
      floor_value = credit_t'({shaper[queue].lo_credit, {FRACTION_W{1'b0}}});
      cost        = credit_t'({charge_bytes, {FRACTION_W{1'b0}}});

      raised      = credit[queue] + accrual;
      over_high   = raised - high;
      charged     = raised - cost;
      above_floor = charged + floor_value;

      if (shaper[queue].algorithm != ALG_CBS) begin
        credit_next[queue] = '0;
      end else if (charge_valid && charge_queue == QUEUE_INDEX_W'(queue)) begin
        credit_next[queue] = above_floor[CREDIT_W-1] ? -floor_value : charged;
      end else if (backlogged[queue]) begin
        credit_next[queue] = over_high[CREDIT_W-1] ? raised : high;
      end else if (credit[queue][CREDIT_W-1]) begin
        credit_next[queue] = raised[CREDIT_W-1] ? raised : '0;
      end else begin
        credit_next[queue] = '0;
      end
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================

  deficit_t [NUM_TQ-1:0] deficit_next;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      deficit_sum_t sum;
      if (visit_valid && visit_queue == QUEUE_INDEX_W'(queue)) begin
        sum = deficit_sum_t'(deficit[queue]) + deficit_sum_t'({1'b0, shaper[queue].quantum});
      end else begin
        sum = deficit_sum_t'(deficit[queue]) - deficit_sum_t'({1'b0, charge_bytes});
      end

      if (shaper[queue].algorithm != ALG_DRR) begin
        deficit_next[queue] = '0;
      end else if ((visit_valid && visit_queue == QUEUE_INDEX_W'(queue))
                   || (charge_valid && charge_queue == QUEUE_INDEX_W'(queue))) begin
        if (sum > deficit_sum_t'(DEFICIT_MAX)) deficit_next[queue] = DEFICIT_MAX;
        else if (sum < deficit_sum_t'(DEFICIT_MIN)) deficit_next[queue] = DEFICIT_MIN;
        else deficit_next[queue] = deficit_t'(sum);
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
`endif

endmodule
