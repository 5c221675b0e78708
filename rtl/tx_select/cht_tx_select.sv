// =============================================================================
// cht_tx_select.sv : strict-priority classes, round-robin ports, byte limit
// =============================================================================

module cht_tx_select
  import cht_pkg::*;
#(
    parameter  cht_cfg_t CFG    = CHT_LARGE,
    localparam int       NUM_TQ = tx_queues(CFG)
) (
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    /* verilator lint_off UNUSEDSIGNAL */  // only the port fields are used
    input cht_csr_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t    now,

    // Queue heads from the queue manager
    input logic        [NUM_TQ-1:0] tq_nonempty,
    input cht_tx_rec_t [NUM_TQ-1:0] tq_head,

    // Dequeue requests
    output logic         dequeue_valid,
    input  logic         dequeue_ready,
    output cht_dequeue_t dequeue,

    // Bytes accepted by each MAC
    input logic [CFG.ports-1:0][3:0] mac_bytes,

    // Ports the queue manager can take a frame for
    input logic [CFG.ports-1:0] port_allow
);

  localparam int PORTS = CFG.ports;
  localparam int PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int INDEX_W = $clog2(NUM_TQ);
  localparam int OUTSTANDING_W = LIMIT_W + 1;
  localparam int WIRE_W = LEN_W + 1;
  localparam int FRACTION_W = 16;
  localparam int RATE_HALF_W = RATE_W / 2;
  localparam int PARTIAL_W = WIRE_W + RATE_HALF_W;
  localparam int PRODUCT_W = WIRE_W + RATE_W;
  localparam int WHOLE_W = PRODUCT_W - FRACTION_W;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [WIRE_W-1:0] wire_len_t;
  typedef logic [FRACTION_W:0] fraction_sum_t;

  function automatic logic stale(time_t projected, time_t current);
    time_t ahead;
    ahead = projected - current;
    return ahead[TIME_W-1] || ahead[TIME_W-2];
  endfunction

  // ===========================================================================
  // Class eligibility
  // ===========================================================================
  // Gates and shaper credits will be ANDed into class_eligible.

  logic [PORTS-1:0][NUM_TC-1:0] class_eligible;
  tc_t  [PORTS-1:0]             best_class;
  logic [PORTS-1:0]             port_has_class;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      class_eligible[port] = tq_nonempty[port*NUM_TC+:NUM_TC];
      port_has_class[port] = (class_eligible[port] != '0);
      best_class[port]     = '0;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        if (class_eligible[port][class_index]) begin
          best_class[port] = tc_t'(class_index);
        end
      end
    end
  end

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  logic        [PORTS-1:0] port_open;
  logic        [PORTS-1:0] port_settling;
  logic        [PORTS-1:0] port_request;
  /* verilator lint_off UNUSEDSIGNAL */  // the winner is taken from grant_index
  logic        [PORTS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  port_index_t             grant_index;
  logic                    grant_valid;

  logic                    pending;
  logic                    can_select;
  logic                    select;
  logic                    accept;
  logic        [PORTS-1:0] port_waiting;

  assign port_waiting = port_has_class & port_allow;
  assign can_select   = enable && !pending;
  assign port_request = can_select ? (port_waiting & port_open & ~port_settling) : '0;
  assign select       = can_select && grant_valid;

  cht_rr_arb #(
      .REQUESTERS(PORTS)
  ) u_port_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (port_request),
      .advance    (select),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (!enable) begin
      pending <= 1'b0;
    end else if (select) begin
      pending <= 1'b1;
    end else if (accept) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      dequeue.port          <= port_t'(grant_index);
      dequeue.traffic_class <= best_class[grant_index];
    end
  end

  assign dequeue_valid = pending && enable;
  assign accept        = dequeue_valid && dequeue_ready;

  // ===========================================================================
  // Dequeued frame lengths
  // ===========================================================================
  // issued: head fields taken in the cycle of the acceptance
  // sized: edited and wire lengths
  // counted: outstanding count holds the frame, port_open follows next cycle

  typedef struct packed {
    port_index_t port;
    len_t        length;
    logic        tag_present;
  } issued_t;

  typedef struct packed {
    port_index_t port;
    wire_len_t   edited_bytes;
    wire_len_t   wire_bytes;
  } sized_t;

  logic        [INDEX_W-1:0] dequeue_index;
  logic                      issued_valid;
  issued_t                   issued;
  logic                      sized_valid;
  sized_t                    sized;
  logic                      counted_valid;
  port_index_t               counted_port;
  logic        [        1:0] edit_mode;
  wire_len_t                 edited_length;
  wire_len_t                 wire_length;

  assign dequeue_index = INDEX_W'(dequeue.port * NUM_TC) + INDEX_W'(dequeue.traffic_class);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid  <= 1'b0;
      sized_valid   <= 1'b0;
      counted_valid <= 1'b0;
    end else begin
      issued_valid  <= accept;
      sized_valid   <= issued_valid;
      counted_valid <= sized_valid;
    end
  end

  // Insert mode updates a tag that is already there, strip mode pads to 64
  assign edit_mode = csr.port[issued.port].edit_mode;

  always_comb begin
    case (edit_mode)
      EDIT_INSERT: begin
        edited_length = issued.tag_present ? wire_len_t'(issued.length)
                                           : wire_len_t'(issued.length) + wire_len_t'(TAG_BYTES);
        wire_length   = issued.tag_present ? wire_len_t'(issued.length) + wire_len_t'(WIRE_OVERHEAD)
                                           : wire_len_t'(issued.length)
                                             + wire_len_t'(TAG_BYTES + WIRE_OVERHEAD);
      end
      EDIT_STRIP: begin
        if (!issued.tag_present) begin
          edited_length = wire_len_t'(issued.length);
          wire_length   = wire_len_t'(issued.length) + wire_len_t'(WIRE_OVERHEAD);
        end else if (issued.length < len_t'(MIN_FRAME + TAG_BYTES)) begin
          edited_length = wire_len_t'(MIN_FRAME);
          wire_length   = wire_len_t'(MIN_FRAME + WIRE_OVERHEAD);
        end else begin
          edited_length = wire_len_t'(issued.length) - wire_len_t'(TAG_BYTES);
          wire_length   = wire_len_t'(issued.length) + wire_len_t'(WIRE_OVERHEAD - TAG_BYTES);
        end
      end
      default: begin
        edited_length = wire_len_t'(issued.length);
        wire_length   = wire_len_t'(issued.length) + wire_len_t'(WIRE_OVERHEAD);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      issued.port        <= port_index_t'(dequeue.port);
      issued.length      <= tq_head[dequeue_index].length;
      issued.tag_present <= tq_head[dequeue_index].tag_present;
    end
    if (issued_valid) begin
      sized.port <= issued.port;
      sized.edited_bytes <= edited_length;
      sized.wire_bytes <= wire_length;
    end
    if (sized_valid) begin
      counted_port <= sized.port;
    end
  end

  // A port stays out of the arbitration until its outstanding count and
  // port_open both include the frame it has just dequeued
  always_comb begin
    port_settling = '0;
    if (issued_valid) port_settling[issued.port] = 1'b1;
    if (sized_valid) port_settling[sized.port] = 1'b1;
    if (counted_valid) port_settling[counted_port] = 1'b1;
  end

  // ===========================================================================
  // Outstanding bytes
  // ===========================================================================

  outstanding_t [PORTS-1:0] outstanding;
  outstanding_t [PORTS-1:0] outstanding_added;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      outstanding_added[port] = outstanding[port];
      if (sized_valid && sized.port == port_index_t'(port)) begin
        outstanding_added[port] = outstanding[port] + outstanding_t'(sized.edited_bytes);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      port_open   <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        outstanding[port] <= outstanding_added[port] - outstanding_t'(mac_bytes[port]);
        port_open[port]   <= outstanding[port] < outstanding_t'(csr.port[port].byte_limit);
      end
    end
  end

  // ===========================================================================
  // Projected wire-free time
  // ===========================================================================
  // The wire duration multiply is split into two half-rate products so that
  // each stage holds one narrow multiply or one add.

  typedef struct packed {
    port_index_t          port;
    logic [PARTIAL_W-1:0] low;
    logic [PARTIAL_W-1:0] high;
  } partial_t;

  typedef struct packed {
    port_index_t          port;
    logic [PRODUCT_W-1:0] scaled;
  } duration_t;

  typedef struct packed {
    port_index_t        port;
    time_t              base;
    logic [WHOLE_W-1:0] whole;
    fraction_sum_t      fraction;
  } based_t;

  logic                                   partial_valid;
  partial_t                               partial;
  logic                                   duration_valid;
  duration_t                              duration;
  logic                                   based_valid;
  based_t                                 based;
  logic      [RATE_W-1:0]                 rate;
  logic                                   base_stale;

  time_t     [ PORTS-1:0]                 free_time;
  logic      [ PORTS-1:0][FRACTION_W-1:0] free_fraction;

  assign rate = csr.port[sized.port].ticks_per_byte;
  assign base_stale = stale(free_time[duration.port], now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid  <= 1'b0;
      duration_valid <= 1'b0;
      based_valid    <= 1'b0;
    end else begin
      partial_valid  <= sized_valid;
      duration_valid <= partial_valid;
      based_valid    <= duration_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sized_valid) begin
      partial.port <= sized.port;
      partial.low  <= PARTIAL_W'(sized.wire_bytes) * PARTIAL_W'(rate[RATE_HALF_W-1:0]);
      partial.high <= PARTIAL_W'(sized.wire_bytes) * PARTIAL_W'(rate[RATE_W-1:RATE_HALF_W]);
    end
    if (partial_valid) begin
      duration.port   <= partial.port;
      duration.scaled <= PRODUCT_W'(partial.low) + (PRODUCT_W'(partial.high) << RATE_HALF_W);
    end
    if (duration_valid) begin
      based.port <= duration.port;
      based.base <= base_stale ? now : free_time[duration.port];
      based.whole <= duration.scaled[PRODUCT_W-1:FRACTION_W];
      based.fraction <= fraction_sum_t'(duration.scaled[FRACTION_W-1:0])
                        + (base_stale ? '0 : fraction_sum_t'(free_fraction[duration.port]));
    end
  end

  // A stored time base_stale local time, or 2^30 ticks or more ahead of it, is
  // replaced by local time. The second case only arises after reset or a
  // time load, because the byte limit keeps a real projection far closer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_time     <= '0;
      free_fraction <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (based_valid && based.port == port_index_t'(port)) begin
          free_time[port]     <= based.base + time_t'(based.whole)
                                 + time_t'(based.fraction[FRACTION_W]);
          free_fraction[port] <= based.fraction[FRACTION_W-1:0];
        end else if (stale(free_time[port], now)) begin
          free_time[port]     <= now;
          free_fraction[port] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [NUM_TQ-1:0] awaiting_low;
  logic [ PORTS-1:0] underflow;
  logic [ PORTS-1:0] mac_beat_too_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_low <= '0;
    end else begin
      awaiting_low <= awaiting_low & tq_nonempty;
      if (accept) begin
        awaiting_low[dequeue_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      underflow[port]         = outstanding_added[port] < outstanding_t'(mac_bytes[port]);
      mac_beat_too_wide[port] = mac_bytes[port] > 4'(AXIS_KEEP_W);
    end
  end

  a_valid_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_valid |-> enable);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dequeue_valid && !dequeue_ready |=> !enable || dequeue_valid && $stable(
      dequeue
  ));

  a_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !dequeue_valid);

  a_request_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    dequeue_valid |-> tq_nonempty[dequeue_index]);

  a_one_dequeue_per_head :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !awaiting_low[dequeue_index]);

  a_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_valid |-> 32'(dequeue.port) < PORTS);

  a_outstanding_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) underflow == '0);

  a_mac_bytes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mac_beat_too_wide == '0);
`endif

endmodule
