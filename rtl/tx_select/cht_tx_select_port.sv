// =============================================================================
// cht_tx_select_port.sv : class pick and kept state of one port
// =============================================================================

module cht_tx_select_port
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
#(
    localparam int FRACTION_W = 16,
    localparam int OUTSTANDING_W = LIMIT_W + 1,
    localparam int WIRE_W = LEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Times, registered bank and time advance
    input time_t              now,
    input logic               advance,
    input logic               active_bank,
    input logic  [SYNC_W-1:0] sync_time,
    input logic               sync_valid,

    // Configuration of the port
    input shaper_entry_t  [ NUM_TC-1:0] shaper,
    input gate_schedule_t [        1:0] schedule,
    input gate_timing_t   [        1:0] timing,
    input logic           [        1:0] edit_mode,
    input logic           [LIMIT_W-1:0] byte_limit,

    // Queue heads of the port
    input logic        [NUM_TC-1:0] tq_nonempty,
    input cht_tx_rec_t [NUM_TC-1:0] tq_head,
    input logic        [NUM_TC-1:0] backlogged,

    // Dequeues of the port
    input logic              accepted,
    input logic              visit_valid,
    input tc_t               visit_class,
    input logic              charge_valid,
    input tc_t               charge_class,
    input logic [WIRE_W-1:0] charge_bytes,
    input logic [WIRE_W-1:0] edited_bytes,
    input logic [       3:0] mac_bytes,

    // Projection updates
    input logic                   update_valid,
    input logic                   update_ns_valid,
    input time_t                  update_free,
    input logic  [FRACTION_W-1:0] update_free_fraction,
    input time_t                  update_projected,
    input logic  [FRACTION_W-1:0] update_projected_slack,
    input logic                   rebase_valid,
    input time_t                  rebase_projected,
    input logic  [FRACTION_W-1:0] rebase_slack,

    // List fetches
    output logic                           fetch_pending,
    output logic                           fetch_bank,
    output logic        [GATE_INDEX_W-1:0] fetch_index,
    input  logic                           fetch_grant,
    input  logic                           fetched_valid,
    input  gate_entry_t                    fetched,

    // Offer
    output logic  has_class,
    output tc_t   best_class,
    output logic  best_visit,
    output logic  port_open,
    output logic  held,
    output logic  view_running,
    output time_t start_view,
    output logic  gate_bank,

    // Kept state
    output logic  [OUTSTANDING_W-1:0] outstanding,
    output time_t                     free_time,
    output logic  [   FRACTION_W-1:0] free_fraction,
    output time_t                     projected_ns,
    output logic  [   FRACTION_W-1:0] projected_slack
);

  localparam int GATED_HOLD = 8;
  localparam int HOLD_W = $clog2(GATED_HOLD + 1);

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  // ===========================================================================
  // Credits, deficits and gates
  // ===========================================================================

  logic [NUM_TC-1:0] credit_ok;
  logic [NUM_TC-1:0] deficit_ok;
  tc_t               pointer;
  logic [NUM_TC-1:0] gate_open;

  cht_tx_select_shaper u_shaper (
      .clk         (clk),
      .rst_n       (rst_n),
      .shaper      (shaper),
      .backlogged  (backlogged),
      .advance     (advance),
      .visit_valid (visit_valid),
      .visit_class (visit_class),
      .charge_valid(charge_valid),
      .charge_class(charge_class),
      .charge_bytes(charge_bytes),
      .credit_ok   (credit_ok),
      .deficit_ok  (deficit_ok),
      .pointer     (pointer)
  );

  cht_tx_select_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync_time    (sync_time),
      .sync_valid   (sync_valid),
      .active_bank  (active_bank),
      .schedule     (schedule),
      .timing       (timing),
      .projected    (projected_ns),
      .tq_nonempty  (tq_nonempty),
      .tq_head      (tq_head),
      .edit_mode    (edit_mode),
      .fetch_pending(fetch_pending),
      .fetch_bank   (fetch_bank),
      .fetch_index  (fetch_index),
      .fetch_grant  (fetch_grant),
      .fetched_valid(fetched_valid),
      .fetched      (fetched),
      .gate_open    (gate_open),
      .view_running (view_running),
      .start_view   (start_view),
      .gate_bank    (gate_bank)
  );

  // ===========================================================================
  // Class pick
  // ===========================================================================

  logic [NUM_TC-1:0] class_eligible;
  logic [NUM_TC-1:0] drr_eligible;
  logic              strict_found;
  logic              drr_found;
  tc_t               strict_class;
  tc_t               drr_class;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      class_eligible[class_index] = tq_nonempty[class_index] && gate_open[class_index]
          && (shaper[class_index].algorithm != ALG_CBS || credit_ok[class_index]);
      drr_eligible[class_index] = class_eligible[class_index]
          && shaper[class_index].algorithm == ALG_DRR;
    end
    has_class = class_eligible != '0;

    // Strict and CBS classes by priority
    strict_found = 1'b0;
    strict_class = '0;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      if (class_eligible[class_index] && !drr_eligible[class_index]) begin
        strict_found = 1'b1;
        strict_class = tc_t'(class_index);
      end
    end

    // Round robin from the pointer, the pointer itself last
    drr_found = 1'b0;
    drr_class = pointer;
    for (int offset = 1; offset <= NUM_TC; offset++) begin
      tc_t candidate;
      candidate = pointer + tc_t'(offset);
      if (!drr_found && drr_eligible[candidate]) begin
        drr_found = 1'b1;
        drr_class = candidate;
      end
    end

    if (strict_found) begin
      best_class = strict_class;
      best_visit = 1'b0;
    end else if (drr_eligible[pointer] && deficit_ok[pointer]) begin
      best_class = pointer;
      best_visit = 1'b0;
    end else begin
      best_class = drr_class;
      best_visit = 1'b1;
    end
  end

  // ===========================================================================
  // Hold after a dequeue
  // ===========================================================================
  // A running gate list waits for the nanosecond projection of the last frame

  logic [HOLD_W-1:0] hold_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (accepted) begin
      hold_count <= HOLD_W'(GATED_HOLD);
    end else if (hold_count != '0) begin
      hold_count <= hold_count - 1'b1;
    end
  end

  assign held = view_running && hold_count != '0;

  // ===========================================================================
  // Outstanding bytes
  // ===========================================================================
  // The edited length is added in the cycle of the charge

  outstanding_t outstanding_added;

  assign outstanding_added = charge_valid ? outstanding + outstanding_t'(edited_bytes) : outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      port_open   <= 1'b0;
    end else begin
      outstanding <= outstanding_added - outstanding_t'(mac_bytes);
      port_open   <= outstanding < outstanding_t'(byte_limit);
    end
  end

  // ===========================================================================
  // Projected wire-free times
  // ===========================================================================

  time_t sync_now;

  assign sync_now = sync_time[TIME_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      projected_ns    <= '0;
      projected_slack <= '0;
      free_time       <= '0;
      free_fraction   <= '0;
    end else begin
      if (rebase_valid) begin
        projected_ns    <= rebase_projected;
        projected_slack <= rebase_slack;
      end else if (update_ns_valid) begin
        projected_ns    <= update_projected;
        projected_slack <= update_projected_slack;
      end else if (time_stale(projected_ns, sync_now)) begin
        projected_ns    <= sync_now;
        projected_slack <= '0;
      end
      if (update_valid) begin
        free_time     <= update_free;
        free_fraction <= update_free_fraction;
      end else if (time_stale(free_time, now)) begin
        free_time     <= now;
        free_fraction <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_outstanding_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_added >= outstanding_t'(mac_bytes));
`endif

endmodule
