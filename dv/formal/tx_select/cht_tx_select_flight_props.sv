// =============================================================================
// cht_tx_select_flight_props.sv : frames in flight of one port, proof
// =============================================================================

module cht_tx_select_flight_props
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Class configuration of the active bank, free in every cycle
    input logic [NUM_TC-1:0]      preemptable,
    input logic [NUM_TC-1:0][1:0] algorithm,

    // Queue heads, byte limit and queue manager room
    input logic [  NUM_TC-1:0] tq_nonempty,
    input logic [ LIMIT_W-1:0] byte_limit,
    input logic [CHANNELS-1:0] channel_allow,

    // Last beats of frames on each channel
    input logic [CHANNELS-1:0] frame_sent,

    // The port wins the round robin, the request is accepted or withdrawn
    input logic select_request,
    input logic accept_request,
    input logic withdraw_request,

    // Class checked in full
    input tc_t tracked_class
);

  localparam int FLIGHT_DEPTH = 8;
  localparam int FLIGHT_INDEX_W = $clog2(FLIGHT_DEPTH);
  localparam int FLIGHT_W = FLIGHT_INDEX_W + 1;

  typedef logic [FLIGHT_W-1:0] flight_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  // Formal-only initial value, the solver starts every other register free
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================
  // As in cht_tx_select, a selection needs no request pending and the request
  // is held until it is accepted or withdrawn, so at most one dequeue is
  // accepted per two cycles.

  logic pending;
  logic select;
  logic accepted;
  tc_t  request_class;
  logic request_channel;
  logic offer;
  logic best_channel;
  tc_t  best_class;

  assign select   = !pending && offer && select_request;
  assign accepted = pending && accept_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (select) begin
      pending <= 1'b1;
    end else if (accepted || withdraw_request) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      request_class   <= best_class;
      request_channel <= best_channel;
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  // The sby script cuts out the gates and shapers, so their outputs are free.
  // No bytes are charged or reported, so each channel is open by the byte
  // limit alone.

  shaper_entry_t [NUM_TC-1:0] shaper;

  always_comb begin
    shaper = '0;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      shaper[class_index].algorithm   = algorithm[class_index];
      shaper[class_index].preemptable = preemptable[class_index];
    end
  end

  logic                                             best_visit;
  logic                                             has_class;
  logic                                             port_open;
  logic                                             held;
  logic                                             view_running;
  time_t         [CHANNELS-1:0]                     start_view;
  logic                                             gate_bank;
  logic                                             hold_request;
  logic                                             fetch_pending;
  logic                                             fetch_bank;
  logic          [GATE_INDEX_W-1:0]                 fetch_index;
  logic          [    CHANNELS-1:0][LIMIT_W:0]      outstanding;
  time_t                                            projected_express;
  logic          [            15:0]                 express_slack;
  time_t                                            projected_all;
  logic          [            15:0]                 all_slack;

  cht_tx_select_port u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now_changed         (1'b0),
      .active_bank         (1'b0),
      .sync_time           ('0),
      .sync_valid          (1'b0),
      .shaper              (shaper),
      .schedule            ('0),
      .timing              ('0),
      .edit_mode           ('0),
      .byte_limit          (byte_limit),
      .holdover            ('0),
      .tq_nonempty         (tq_nonempty),
      .tq_head             ('0),
      .backlogged          ('0),
      .channel_allow       (channel_allow),
      .frame_sent          (frame_sent),
      .accepted            (accepted),
      .visit_valid         (1'b0),
      .dequeue_class       (request_class),
      .dequeue_channel     (request_channel),
      .charge_valid        (1'b0),
      .charge_class        ('0),
      .charge_channel      (1'b0),
      .charge_bytes        ('0),
      .edited_bytes        ('0),
      .mac_bytes           ('0),
      .update_express_valid(1'b0),
      .update_express      ('0),
      .update_express_slack('0),
      .update_all_valid    (1'b0),
      .update_all          ('0),
      .update_all_slack    ('0),
      .update_all_ahead    ('0),
      .rebase_valid        (1'b0),
      .rebase_projected    ('0),
      .rebase_slack        ('0),
      .fetch_pending       (fetch_pending),
      .fetch_bank          (fetch_bank),
      .fetch_index         (fetch_index),
      .fetch_grant         (1'b0),
      .fetched_valid       (1'b0),
      .fetched             ('0),
      .offer               (offer),
      .best_channel        (best_channel),
      .best_class          (best_class),
      .best_visit          (best_visit),
      .has_class           (has_class),
      .port_open           (port_open),
      .held                (held),
      .view_running        (view_running),
      .start_view          (start_view),
      .gate_bank           (gate_bank),
      .hold_request        (hold_request),
      .outstanding         (outstanding),
      .projected_express   (projected_express),
      .express_slack       (express_slack),
      .projected_all       (projected_all),
      .all_slack           (all_slack)
  );

  // ===========================================================================
  // Reference order
  // ===========================================================================
  // Each channel keeps the classes of its frames in flight, oldest in slot 0,
  // as a shift register. A frame is in flight from the cycle after its
  // acceptance to the frame_sent pulse that ends it.

  tc_t     [CHANNELS-1:0][FLIGHT_DEPTH-1:0] expected_class;
  flight_t [CHANNELS-1:0]                   expected_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        expected_count[channel] <= expected_count[channel] - flight_t'(frame_sent[channel])
            + flight_t'(accepted && request_channel == 1'(channel));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      flight_t tail;
      tail = expected_count[channel] - flight_t'(frame_sent[channel]);
      if (frame_sent[channel]) begin
        for (int slot = 0; slot < FLIGHT_DEPTH - 1; slot++) begin
          expected_class[channel][slot] <= expected_class[channel][slot+1];
        end
      end
      if (accepted && request_channel == 1'(channel) && tail < flight_t'(FLIGHT_DEPTH)) begin
        expected_class[channel][tail[FLIGHT_INDEX_W-1:0]] <= request_class;
      end
    end
  end

  // ===========================================================================
  // Followed class
  // ===========================================================================
  // One class, free in the first cycle and constant after it, is checked in
  // full. Its frames are counted per channel in the reference and in the
  // design's order.

  tc_t tracked_class_last;

  always_ff @(posedge clk) begin
    tracked_class_last <= tracked_class;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (tracked_class == tracked_class_last);
    end
  end

  flight_t [CHANNELS-1:0] expected_flights;
  flight_t [CHANNELS-1:0] order_flights;
  flight_t [CHANNELS-1:0] order_count;
  logic                   home;
  logic                   own_channel;
  logic                   blocked;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      order_count[channel]      = u_port.flight_tail[channel] - u_port.flight_head[channel];
      expected_flights[channel] = '0;
      order_flights[channel]    = '0;
      for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
        logic [FLIGHT_INDEX_W-1:0] place;
        place = u_port.flight_head[channel][FLIGHT_INDEX_W-1:0] + FLIGHT_INDEX_W'(slot);
        if (flight_t'(slot) < expected_count[channel]
            && expected_class[channel][slot] == tracked_class) begin
          expected_flights[channel] += 1'b1;
        end
        if (flight_t'(slot) < order_count[channel]
            && u_port.flight_class[channel][place] == tracked_class) begin
          order_flights[channel] += 1'b1;
        end
      end
    end
    home        = u_port.class_channel[tracked_class];
    own_channel = preemptable[tracked_class];
    blocked     = u_port.blocked[tracked_class];
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The queue manager lowers port_allow while a channel has 8 frames in
  // flight, and frame_sent ends a frame in flight.

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel_allow[channel]) begin
        assume (expected_count[channel] < flight_t'(FLIGHT_DEPTH));
      end
      if (frame_sent[channel]) begin
        assume (expected_count[channel] != '0);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Last frame of the followed class ended, and no new frame of it taken
  logic ended;
  logic ended_last;

  always_comb begin
    ended = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (frame_sent[channel] && expected_class[channel][0] == tracked_class
          && expected_flights[channel] == flight_t'(1) && expected_flights[1 - channel] == '0) begin
        ended = 1'b1;
      end
    end
    if (accepted && request_class == tracked_class) begin
      ended = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_last <= 1'b0;
    end else begin
      ended_last <= ended;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        // Order within its 8 places, one entry per frame in flight
        assert (expected_count[channel] <= flight_t'(FLIGHT_DEPTH));
        assert (order_count[channel] == expected_count[channel]);

        // Same classes in the same order as the reference
        for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
          logic [FLIGHT_INDEX_W-1:0] place;
          place = u_port.flight_head[channel][FLIGHT_INDEX_W-1:0] + FLIGHT_INDEX_W'(slot);
          if (flight_t'(slot) < expected_count[channel]) begin
            assert (u_port.flight_class[channel][place] == expected_class[channel][slot]);
          end
        end

        // Each pulse ends the oldest frame of the channel
        assert (!frame_sent[channel] || u_port.sent_class[channel] == expected_class[channel][0]);
      end

      // Count equals the entries of the class in its channel's order
      assert (u_port.class_flights[tracked_class] == order_flights[home]);
      assert (order_flights[!home] == '0);
      assert (u_port.class_flights[tracked_class] == expected_flights[0] + expected_flights[1]);

      // Frames of the class on one channel
      assert (expected_flights[!home] == '0);

      // Held back exactly while own frames are on the other channel
      assert (blocked == (expected_flights[!own_channel] != '0));

      // Free from the cycle after its last frame ended
      assert (!ended_last || !blocked);

      // Offered only on its own channel, with no frame on the other
      if (offer) begin
        assert (preemptable[best_class] == best_channel);
        assert (channel_allow[best_channel]);
        assert (best_class != tracked_class || expected_flights[!best_channel] == '0);
      end

      // A request has room and meets no frame of its class elsewhere
      if (pending) begin
        assert (expected_count[request_channel] < flight_t'(FLIGHT_DEPTH));
        assert (request_class != tracked_class || expected_flights[!request_channel] == '0);
      end
    end
  end

  // ===========================================================================
  // Reachability, so that the proof is not vacuous
  // ===========================================================================

  logic moved_offer;
  logic full_turn;
  logic blocked_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_last <= 1'b0;
    end else begin
      blocked_last <= blocked;
    end
  end

  // The followed class, last sent on the other channel, is offered while
  // that channel still holds frames of other classes
  assign moved_offer = offer && best_class == tracked_class && home != best_channel
      && u_port.class_flights[tracked_class] == '0 && expected_count[!best_channel] != '0;

  // A channel one short of full ends a frame and takes another in one cycle
  assign full_turn = accepted && frame_sent[request_channel]
      && expected_count[request_channel] == flight_t'(FLIGHT_DEPTH - 1);

  always_comb begin
    if (rst_n) begin
      cover (moved_offer);
      cover (offer && best_class == tracked_class && ended_last && blocked_last);
      cover (full_turn);
      cover (expected_count[0] == flight_t'(FLIGHT_DEPTH) && blocked);
    end
  end

endmodule
