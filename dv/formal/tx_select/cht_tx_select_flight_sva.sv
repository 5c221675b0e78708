// =============================================================================
// cht_tx_select_flight_sva.sv : frames in flight assertions for simulation
// =============================================================================

module cht_tx_select_flight_sva
  import cht_pkg::*;
#(
    parameter  int FLIGHT_DEPTH = 8,
    localparam int FLIGHT_W     = $clog2(FLIGHT_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic accepted,
    input tc_t  dequeue_class,
    input logic dequeue_channel,

    input logic [CHANNELS-1:0] frame_sent,
    input logic [CHANNELS-1:0] channel_allow,
    input logic [  NUM_TC-1:0] preemptable,

    input logic offer,
    input logic best_channel,
    input tc_t  best_class,

    input tc_t  [CHANNELS-1:0][FLIGHT_DEPTH-1:0]               flight_class,
    input logic [CHANNELS-1:0][    FLIGHT_W-1:0]               flight_head,
    input logic [CHANNELS-1:0][    FLIGHT_W-1:0]               flight_tail,
    input logic [  NUM_TC-1:0][    FLIGHT_W-1:0]               class_flights,
    input logic [  NUM_TC-1:0]                                 class_channel,
    input tc_t  [CHANNELS-1:0]                                 sent_class,
    input logic [  NUM_TC-1:0]                                 blocked
);

  localparam int FLIGHT_INDEX_W = FLIGHT_W - 1;

  typedef logic [FLIGHT_W-1:0] flight_t;

  // ===========================================================================
  // Reference order
  // ===========================================================================
  // Classes of the frames in flight per channel, oldest in slot 0

  tc_t     [CHANNELS-1:0][FLIGHT_DEPTH-1:0] expected_class;
  flight_t [CHANNELS-1:0]                   expected_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        expected_count[channel] <= expected_count[channel] - flight_t'(frame_sent[channel])
            + flight_t'(accepted && dequeue_channel == 1'(channel));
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
      if (accepted && dequeue_channel == 1'(channel) && tail < flight_t'(FLIGHT_DEPTH)) begin
        expected_class[channel][tail[FLIGHT_INDEX_W-1:0]] <= dequeue_class;
      end
    end
  end

  // Frames per class and channel, in the reference and in the design's order
  flight_t [  NUM_TC-1:0][CHANNELS-1:0] expected_flights;
  flight_t [  NUM_TC-1:0][CHANNELS-1:0] order_flights;
  flight_t [CHANNELS-1:0]               order_count;
  logic    [  NUM_TC-1:0]               ended;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      order_count[channel] = flight_tail[channel] - flight_head[channel];
    end
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        expected_flights[class_index][channel] = '0;
        order_flights[class_index][channel]    = '0;
        for (int slot = 0; slot < FLIGHT_DEPTH; slot++) begin
          logic [FLIGHT_INDEX_W-1:0] place;
          place = flight_head[channel][FLIGHT_INDEX_W-1:0] + FLIGHT_INDEX_W'(slot);
          if (flight_t'(slot) < expected_count[channel]
              && expected_class[channel][slot] == tc_t'(class_index)) begin
            expected_flights[class_index][channel] += 1'b1;
          end
          if (flight_t'(slot) < order_count[channel]
              && flight_class[channel][place] == tc_t'(class_index)) begin
            order_flights[class_index][channel] += 1'b1;
          end
        end
      end
    end

    // Last frame of a class ended, and no new frame of it taken
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      ended[class_index] = 1'b0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (frame_sent[channel] && expected_class[channel][0] == tc_t'(class_index)
            && expected_flights[class_index][channel] == flight_t'(1)
            && expected_flights[class_index][1 - channel] == '0) begin
          ended[class_index] = 1'b1;
        end
      end
      if (accepted && dequeue_class == tc_t'(class_index)) begin
        ended[class_index] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    a_order_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      expected_count[channel] <= flight_t'(FLIGHT_DEPTH)
          && order_count[channel] == expected_count[channel]);

    a_sent_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_sent[channel] |-> sent_class[channel] == expected_class[channel][0]);

    for (genvar slot = 0; slot < FLIGHT_DEPTH; slot++) begin : g_slot
      logic [FLIGHT_INDEX_W-1:0] place;

      assign place = flight_head[channel][FLIGHT_INDEX_W-1:0] + FLIGHT_INDEX_W'(slot);

      a_order_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        flight_t'(slot) < expected_count[channel]
            |-> flight_class[channel][place] == expected_class[channel][slot]);
    end
  end

  for (genvar class_index = 0; class_index < NUM_TC; class_index++) begin : g_class
    logic home;
    logic own_channel;

    assign home        = class_channel[class_index];
    assign own_channel = preemptable[class_index];

    a_count_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      class_flights[class_index] == order_flights[class_index][home]
          && order_flights[class_index][!home] == '0);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      class_flights[class_index] ==
          expected_flights[class_index][0] + expected_flights[class_index][1]);

    a_one_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
      expected_flights[class_index][!home] == '0);

    a_blocked_own_frames :
    assert property (@(posedge clk) disable iff (!rst_n)
      blocked[class_index] == (expected_flights[class_index][!own_channel] != '0));

    a_free_after_last :
    assert property (@(posedge clk) disable iff (!rst_n) ended[class_index] |=> !blocked[class_index]);
  end

  a_offer_own_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer |-> preemptable[best_class] == best_channel && channel_allow[best_channel]
        && expected_flights[best_class][!best_channel] == '0);

  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted |-> expected_count[dequeue_channel] < flight_t'(FLIGHT_DEPTH)
        && expected_flights[dequeue_class][!dequeue_channel] == '0);

endmodule

bind cht_tx_select_port cht_tx_select_flight_sva #(
    .FLIGHT_DEPTH(FLIGHT_DEPTH)
) u_flight_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .accepted       (accepted),
    .dequeue_class  (dequeue_class),
    .dequeue_channel(dequeue_channel),
    .frame_sent     (frame_sent),
    .channel_allow  (channel_allow),
    .preemptable    (preemptable),
    .offer          (offer),
    .best_channel   (best_channel),
    .best_class     (best_class),
    .flight_class   (flight_class),
    .flight_head    (flight_head),
    .flight_tail    (flight_tail),
    .class_flights  (class_flights),
    .class_channel  (class_channel),
    .sent_class     (sent_class),
    .blocked        (blocked)
);
