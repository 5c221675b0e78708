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

    // Change of local time, registered bank and synchronized time
    input logic               now_changed,
    input logic               active_bank,
    input logic  [SYNC_W-1:0] sync_time,
    input logic               sync_valid,

    // Configuration of the port
    input shaper_entry_t  [    NUM_TC-1:0] shaper,
    input gate_schedule_t [           1:0] schedule,
    input gate_timing_t   [           1:0] timing,
    input logic           [           1:0] edit_mode,
    input logic           [   LIMIT_W-1:0] byte_limit,
    input logic           [HOLDOVER_W-1:0] holdover,

    // Queue heads of the port
    input logic        [NUM_TC-1:0] tq_nonempty,
    input cht_tx_rec_t [NUM_TC-1:0] tq_head,
    input logic        [NUM_TC-1:0] backlogged,

    // Channels the queue manager can take a frame for, and frames sent
    input logic [CHANNELS-1:0] channel_allow,
    input logic [CHANNELS-1:0] frame_sent,

    // Dequeues of the port
    input logic                             accepted,
    input logic                             visit_valid,
    input tc_t                              dequeue_class,
    input logic                             dequeue_channel,
    input logic                             charge_valid,
    input tc_t                              charge_class,
    input logic                             charge_channel,
    input logic [  WIRE_W-1:0]              charge_bytes,
    input logic [  WIRE_W-1:0]              edited_bytes,
    input logic [CHANNELS-1:0][        3:0] mac_bytes,

    // Projection updates
    input logic                   update_express_valid,
    input time_t                  update_express,
    input logic  [FRACTION_W-1:0] update_express_slack,
    input logic                   update_all_valid,
    input time_t                  update_all,
    input logic  [FRACTION_W-1:0] update_all_slack,
    input time_t                  update_all_ahead,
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
    output logic                 offer,
    output logic                 best_channel,
    output tc_t                  best_class,
    output logic                 best_visit,
    output logic                 has_class,
    output logic                 port_open,
    output logic                 held,
    output logic                 view_running,
    output time_t [CHANNELS-1:0] start_view,
    output logic                 gate_bank,
    output logic                 hold_request,

    // Kept state
    output logic  [  CHANNELS-1:0][OUTSTANDING_W-1:0] outstanding,
    output time_t                                     projected_express,
    output logic  [FRACTION_W-1:0]                    express_slack,
    output time_t                                     projected_all,
    output logic  [FRACTION_W-1:0]                    all_slack
);

  localparam int GATED_HOLD = 8;
  localparam int HOLD_W = $clog2(GATED_HOLD + 1);
  localparam int FLIGHT_DEPTH = 8;
  localparam int FLIGHT_INDEX_W = $clog2(FLIGHT_DEPTH);
  localparam int FLIGHT_W = FLIGHT_INDEX_W + 1;

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  logic [NUM_TC-1:0] preemptable;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      preemptable[class_index] = shaper[class_index].preemptable;
    end
  end

  // ===========================================================================
  // Credits, deficits and gates
  // ===========================================================================

  logic [  NUM_TC-1:0] credit_ok;
  logic [  NUM_TC-1:0] deficit_ok;
  tc_t  [CHANNELS-1:0] pointer;
  logic [  NUM_TC-1:0] gate_open;
  logic                hold_previous;
  logic                advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) advance <= 1'b0;
    else advance <= now_changed;
  end

  cht_tx_select_shaper u_shaper (
      .clk          (clk),
      .rst_n        (rst_n),
      .shaper       (shaper),
      .backlogged   (backlogged),
      .advance      (advance),
      .visit_valid  (visit_valid),
      .visit_class  (dequeue_class),
      .visit_channel(dequeue_channel),
      .charge_valid (charge_valid),
      .charge_class (charge_class),
      .charge_bytes (charge_bytes),
      .credit_ok    (credit_ok),
      .deficit_ok   (deficit_ok),
      .pointer      (pointer)
  );

  cht_tx_select_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_time        (sync_time),
      .sync_valid       (sync_valid),
      .active_bank      (active_bank),
      .schedule         (schedule),
      .timing           (timing),
      .projected_express(projected_express),
      .projected_all    (projected_all),
      .holdover         (holdover),
      .preemptable      (preemptable),
      .tq_nonempty      (tq_nonempty),
      .tq_head          (tq_head),
      .edit_mode        (edit_mode),
      .fetch_pending    (fetch_pending),
      .fetch_bank       (fetch_bank),
      .fetch_index      (fetch_index),
      .fetch_grant      (fetch_grant),
      .fetched_valid    (fetched_valid),
      .fetched          (fetched),
      .gate_open        (gate_open),
      .view_running     (view_running),
      .start_view       (start_view),
      .gate_bank        (gate_bank),
      .hold_request     (hold_request),
      .hold_previous    (hold_previous)
  );

  // ===========================================================================
  // Frames in flight
  // ===========================================================================
  // Each channel keeps the classes of its frames in flight in dequeue order,
  // so that a frame_sent pulse names the class it ends. Each class counts its
  // frames and keeps the channel they were dequeued on, which is one channel
  // at a time because a class waits for the other channel to empty.

  tc_t     [CHANNELS-1:0][FLIGHT_DEPTH-1:0] flight_class;
  flight_t [CHANNELS-1:0]                   flight_head;
  flight_t [CHANNELS-1:0]                   flight_tail;
  flight_t [  NUM_TC-1:0]                   class_flights;
  logic    [  NUM_TC-1:0]                   class_channel;
  tc_t     [CHANNELS-1:0]                   sent_class;
  logic    [  NUM_TC-1:0]                   blocked;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      sent_class[channel] = flight_class[channel][flight_head[channel][FLIGHT_INDEX_W-1:0]];
    end
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      blocked[class_index] = class_flights[class_index] != '0
          && class_channel[class_index] != preemptable[class_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_head   <= '0;
      flight_tail   <= '0;
      class_flights <= '0;
      class_channel <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (frame_sent[channel]) flight_head[channel] <= flight_head[channel] + 1'b1;
        if (accepted && dequeue_channel == 1'(channel)) begin
          flight_tail[channel] <= flight_tail[channel] + 1'b1;
        end
      end
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        logic arrived;
        logic left;
        arrived = accepted && dequeue_class == tc_t'(class_index);
        left = 1'b0;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          left |= frame_sent[channel] && sent_class[channel] == tc_t'(class_index);
        end
        class_flights[class_index] <= class_flights[class_index] + flight_t'(arrived)
            - flight_t'(left);
        if (arrived) class_channel[class_index] <= dequeue_channel;
      end
    end
  end

  logic [FLIGHT_INDEX_W-1:0] flight_slot;

  assign flight_slot = flight_tail[dequeue_channel][FLIGHT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (accepted) flight_class[dequeue_channel][flight_slot] <= dequeue_class;
  end

  // ===========================================================================
  // Class pick
  // ===========================================================================
  // The offers give the channel, express first, so one pick with that
  // channel's DRR pointer serves both channels.

  logic [  NUM_TC-1:0] class_eligible;
  logic [  NUM_TC-1:0] drr_class;
  logic [  NUM_TC-1:0] channel_classes;
  logic [CHANNELS-1:0] channel_has_class;
  logic [CHANNELS-1:0] channel_open;
  logic [CHANNELS-1:0] channel_offer;

  always_comb begin
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      class_eligible[class_index] = tq_nonempty[class_index] && gate_open[class_index]
          && (shaper[class_index].algorithm != ALG_CBS || credit_ok[class_index])
          && !blocked[class_index];
      drr_class[class_index] = shaper[class_index].algorithm == ALG_DRR;
    end

    channel_has_class[0] = (class_eligible & ~preemptable) != '0;
    channel_has_class[1] = (class_eligible & preemptable) != '0;
    channel_offer        = channel_has_class & channel_open & channel_allow;
    offer                = channel_offer != '0;
    best_channel         = !channel_offer[0];
    has_class            = channel_has_class != '0;
    port_open            = (channel_has_class & channel_open) != '0;
  end

  logic [NUM_TC-1:0] eligible;
  logic [NUM_TC-1:0] drr_eligible;
  tc_t               served_pointer;
  logic              strict_found;
  tc_t               strict_class;
  logic              drr_found;
  tc_t               drr_pick;

  assign channel_classes = best_channel ? preemptable : ~preemptable;
  assign eligible        = class_eligible & channel_classes;
  assign drr_eligible    = eligible & drr_class;
  assign served_pointer  = pointer[best_channel];

  always_comb begin
    // Strict and CBS classes by priority
    strict_found = 1'b0;
    strict_class = '0;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      if (eligible[class_index] && !drr_eligible[class_index]) begin
        strict_found = 1'b1;
        strict_class = tc_t'(class_index);
      end
    end

    // Round robin from the pointer, the pointer itself last
    drr_found = 1'b0;
    drr_pick  = served_pointer;
    for (int offset = 1; offset <= NUM_TC; offset++) begin
      tc_t candidate;
      candidate = served_pointer + tc_t'(offset);
      if (!drr_found && drr_eligible[candidate]) begin
        drr_found = 1'b1;
        drr_pick  = candidate;
      end
    end

    if (strict_found) begin
      best_class = strict_class;
      best_visit = 1'b0;
    end else if (drr_eligible[served_pointer] && deficit_ok[served_pointer]) begin
      best_class = served_pointer;
      best_visit = 1'b0;
    end else begin
      best_class = drr_pick;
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

  outstanding_t                charged_outstanding;
  outstanding_t [CHANNELS-1:0] outstanding_added;

  assign charged_outstanding = outstanding[charge_channel] + outstanding_t'(edited_bytes);

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      outstanding_added[channel] = (charge_valid && charge_channel == 1'(channel))
          ? charged_outstanding : outstanding[channel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding  <= '0;
      channel_open <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        outstanding[channel]  <= outstanding_added[channel] - outstanding_t'(mac_bytes[channel]);
        channel_open[channel] <= outstanding[channel] < outstanding_t'(byte_limit);
      end
    end
  end

  // ===========================================================================
  // Projected wire-free times
  // ===========================================================================
  // While the MAC holds the preemptable channel, the bytes it keeps are
  // still owed, so Xa moves with synchronized time instead of falling stale.
  // Xa less s of the cycle before is kept beside Xa, so that the advance by
  // the step of s is one add of s to it.

  time_t sync_now;
  time_t all_ahead;
  time_t all_over;

  assign sync_now = sync_time[TIME_W-1:0];
  assign all_over = projected_all - sync_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      projected_express <= '0;
      express_slack     <= '0;
      projected_all     <= '0;
      all_slack         <= '0;
      all_ahead         <= '0;
    end else begin
      if (rebase_valid) begin
        projected_express <= rebase_projected;
        express_slack     <= rebase_slack;
      end else if (update_express_valid) begin
        projected_express <= update_express;
        express_slack     <= update_express_slack;
      end else if (time_stale(projected_express, sync_now)) begin
        projected_express <= sync_now;
        express_slack     <= '0;
      end

      if (update_all_valid) begin
        projected_all <= update_all;
        all_slack     <= update_all_slack;
        all_ahead     <= update_all_ahead;
      end else if (hold_previous) begin
        projected_all <= all_ahead + sync_now;
      end else if (all_over[TIME_W-1] || all_over[TIME_W-2]) begin
        projected_all <= sync_now;
        all_slack     <= '0;
        all_ahead     <= '0;
      end else begin
        all_ahead <= all_over;
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [CHANNELS-1:0] outstanding_short;
  logic [CHANNELS-1:0] flight_full;
  logic [CHANNELS-1:0] flight_empty;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      outstanding_short[channel] = outstanding_added[channel] < outstanding_t'(mac_bytes[channel]);
      flight_full[channel] = flight_tail[channel] - flight_head[channel] == flight_t'(FLIGHT_DEPTH);
      flight_empty[channel] = flight_tail[channel] == flight_head[channel];
    end
  end

  a_outstanding_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_short == '0);

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted |-> !flight_full[dequeue_channel] || frame_sent[dequeue_channel]);

  a_sent_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_sent & flight_empty) == '0);

  a_class_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted && class_flights[dequeue_class] != '0
        |-> class_channel[dequeue_class] == dequeue_channel);

  time_t sync_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_before <= '0;
    else sync_before <= sync_now;
  end

  a_all_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) all_ahead == projected_all - sync_before);
`endif

endmodule
