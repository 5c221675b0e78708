// =============================================================================
// cht_tx_select.sv : strict-priority classes, round-robin ports, byte limit
// =============================================================================

module cht_tx_select
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
#(
    parameter  cht_cfg_t CFG       = CHT_LARGE,
    parameter  type      dequeue_t = cht_dequeue_t,
    localparam int       NUM_TQ    = tx_queues(CFG)
) (
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    /* verilator lint_off UNUSEDSIGNAL */  // only the port fields and the bank are used
    input cht_csr_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t    now,

    // Synchronized time for the gates
    input logic [SYNC_W-1:0] sync_time,
    input logic              sync_time_valid,

    // Queue heads from the queue manager
    input logic        [NUM_TQ-1:0] tq_nonempty,
    input cht_tx_rec_t [NUM_TQ-1:0] tq_head,

    // Dequeue requests
    output logic     dequeue_valid,
    input  logic     dequeue_ready,
    output dequeue_t dequeue,

    // Bytes accepted by each MAC channel, and the last beats of frames
    input logic [CFG.ports-1:0][CHANNELS-1:0][3:0] mac_bytes,
    input logic [CFG.ports-1:0][CHANNELS-1:0]      frame_sent,

    // Channels the queue manager can take a frame for
    input logic [CFG.ports-1:0][CHANNELS-1:0] port_allow,

    // Shaper and gate tables
    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp,

    // Bank of the gate list each port runs, and the MAC merge hold
    output logic [CFG.ports-1:0] gate_bank,
    output logic [CFG.ports-1:0] hold_request
);

  localparam int PORTS = CFG.ports;
  localparam int PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int INDEX_W = $clog2(NUM_TQ);
  localparam int OUTSTANDING_W = LIMIT_W + 1;
  localparam int WIRE_W = LEN_W + 1;
  localparam int FRACTION_W = 16;
  localparam int NS_HALF_W = NS_PER_BYTE_W / 2;
  localparam int QUEUE_INDEX_W = $clog2(NUM_TQ);
  localparam int LIST_ADDR_W = $clog2(PORTS * 2 * GATE_ENTRIES);
  localparam int REBASE_W = OUTSTANDING_W + 1;
  localparam int NS_BYTES_W = REBASE_W;
  localparam int NS_PARTIAL_W = NS_BYTES_W + NS_HALF_W;
  localparam int NS_PRODUCT_W = NS_BYTES_W + NS_PER_BYTE_W + 1;
  localparam int REBASE_PARTIAL_W = REBASE_W + NS_HALF_W;
  localparam int REBASE_PRODUCT_W = REBASE_W + NS_PER_BYTE_W;
  // A rebase lands 5 cycles after its pick, and G(p) is read 3 cycles before
  // the selection that uses it
  localparam int REBASE_STAGES = 5;
  localparam int VIEW_STAGES = 3;
  localparam int SWEEP_LAST = PORTS + REBASE_STAGES + VIEW_STAGES - 2;
  localparam int SWEEP_W = $clog2(SWEEP_LAST + 1);
  localparam int FRAME_BOUND_SHIFT = 6;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [OUTSTANDING_W-1:0] outstanding_t;
  typedef logic [WIRE_W-1:0] wire_len_t;
  typedef logic [FRACTION_W:0] fraction_sum_t;

  // ===========================================================================
  // Dequeue pipeline
  // ===========================================================================
  // issued: head fields taken in the cycle of the acceptance
  // sized: edited and wire lengths
  // counted: outstanding count holds the frame, port_open follows next cycle
  // aged: last cycle in which the queue counts as backlogged

  typedef struct packed {
    port_index_t              port;
    logic [QUEUE_INDEX_W-1:0] tq;
    logic                     channel;
    time_t                    start;
    len_t                     length;
    logic                     tag_present;
    edit_mode_t               edit_mode;
  } issued_t;

  typedef struct packed {
    port_index_t              port;
    logic [QUEUE_INDEX_W-1:0] tq;
    logic                     channel;
    time_t                    start;
    wire_len_t                edited_bytes;
    wire_len_t                wire_bytes;
  } sized_t;

  logic           [      INDEX_W-1:0]                 dequeue_index;
  logic                                               issued_valid;
  issued_t                                            issued;
  logic                                               sized_valid;
  sized_t                                             sized;
  logic                                               counted_valid;
  port_index_t                                        counted_port;
  logic           [QUEUE_INDEX_W-1:0]                 counted_queue;
  logic                                               aged_valid;
  logic           [QUEUE_INDEX_W-1:0]                 aged_queue;
  logic           [              1:0]                 edit_mode;
  wire_len_t                                          edited_length;
  wire_len_t                                          wire_length;

  // ===========================================================================
  // Tables and list fetches
  // ===========================================================================

  logic                                               active_bank;
  time_t                                              now_previous;
  logic                                               now_changed;
  logic           [       NUM_TQ-1:0]                 nonempty_previous;
  logic           [       NUM_TQ-1:0]                 backlogged;
  logic           [       SYNC_W-1:0]                 sync_q;
  logic                                               sync_valid_q;

  shaper_entry_t  [       NUM_TQ-1:0]                 shaper;
  gate_schedule_t [              1:0][     PORTS-1:0] schedule;
  gate_timing_t   [              1:0][     PORTS-1:0] timing;
  logic                                               fetch_slot;
  logic                                               fetch_valid;
  logic           [  LIST_ADDR_W-1:0]                 fetch_address;
  gate_entry_t                                        fetch_data;

  logic                                               visit_valid;
  logic                                               charge_valid;

  // Offers and kept state of the ports
  logic           [        PORTS-1:0]                 port_offer;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the cover points only
  logic           [        PORTS-1:0]                 port_has_class;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [        PORTS-1:0]                 best_channel;
  tc_t            [        PORTS-1:0]                 best_class;
  logic           [        PORTS-1:0]                 best_visit;
  time_t          [        PORTS-1:0][  CHANNELS-1:0] start_view;
  logic           [        PORTS-1:0]                 view_running;
  outstanding_t   [        PORTS-1:0][  CHANNELS-1:0] outstanding;
  time_t          [        PORTS-1:0]                 projected_express;
  logic           [        PORTS-1:0][FRACTION_W-1:0] express_slack;
  time_t          [        PORTS-1:0]                 projected_all;
  logic           [        PORTS-1:0][FRACTION_W-1:0] all_slack;

  logic                                               enabled;

  // Local time advances are seen one cycle late, like the bank, and each
  // port registers the change itself, so that no single flip-flop drives the
  // credit accrual of every port. Enable is registered so that no input port
  // reaches dequeue_valid combinationally.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled           <= 1'b0;
      active_bank       <= 1'b0;
      now_previous      <= '0;
      nonempty_previous <= '0;
      sync_q            <= '0;
      sync_valid_q      <= 1'b0;
    end else begin
      enabled           <= enable;
      active_bank       <= csr.active_bank;
      now_previous      <= now;
      nonempty_previous <= tq_nonempty;
      sync_q            <= sync_time;
      sync_valid_q      <= sync_time_valid;
    end
  end

  assign now_changed = now != now_previous;

  cht_tx_select_tables #(
      .CFG(CFG)
  ) u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .active_bank     (active_bank),
      .next_active_bank(csr.active_bank),
      .tbl_req         (tbl_req),
      .tbl_rsp         (tbl_rsp),
      .shaper          (shaper),
      .schedule        (schedule),
      .timing          (timing),
      .fetch_slot      (fetch_slot),
      .fetch_valid     (fetch_valid),
      .fetch_address   (fetch_address),
      .fetch_data      (fetch_data)
  );

  logic        [PORTS-1:0]                   fetch_pending;
  logic        [PORTS-1:0]                   fetch_bank;
  logic        [PORTS-1:0][GATE_INDEX_W-1:0] fetch_index;
  /* verilator lint_off UNUSEDSIGNAL */  // the read address is taken from fetch_port
  logic        [PORTS-1:0]                   fetch_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  port_index_t                               fetch_port;
  logic                                      fetch_any;

  cht_rr_arb #(
      .REQUESTERS(PORTS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_slot ? fetch_pending : '0),
      .advance    (fetch_valid),
      .grant      (fetch_grant),
      .grant_index(fetch_port),
      .grant_valid(fetch_any)
  );

  assign fetch_valid = fetch_slot && fetch_any;
  assign fetch_address = LIST_ADDR_W'({
    fetch_port, fetch_bank[fetch_port], fetch_index[fetch_port]
  });

  // Read data returns the cycle after the read and is registered once more
  logic        read_valid_q;
  port_index_t read_port_q;
  logic        fetched_valid;
  port_index_t fetched_port;
  gate_entry_t fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      fetched_valid <= 1'b0;
    end else begin
      read_valid_q  <= fetch_valid;
      fetched_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) read_port_q <= fetch_port;
    if (read_valid_q) begin
      fetched_port <= read_port_q;
      fetched      <= fetch_data;
    end
  end

  // Backlog for credits and deficits, one cycle behind the queue manager
  always_comb begin
    backlogged = nonempty_previous;
    if (sized_valid) backlogged[sized.tq] = 1'b1;
    if (counted_valid) backlogged[counted_queue] = 1'b1;
    if (aged_valid) backlogged[aged_queue] = 1'b1;
  end

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // read by the cover points only
  logic        [PORTS-1:0] port_open;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic        [PORTS-1:0] port_held;
  logic        [PORTS-1:0] port_resync;

  assign can_select = enabled && !pending;
  assign port_request = can_select ? (port_offer & ~port_settling & ~port_held & ~port_resync) : '0;
  assign select = can_select && grant_valid;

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
    end else if (!enabled) begin
      pending <= 1'b0;
    end else if (select) begin
      pending <= 1'b1;
    end else if (accept) begin
      pending <= 1'b0;
    end
  end

  logic  request_visit;
  time_t request_start;

  always_ff @(posedge clk) begin
    if (select) begin
      dequeue.port          <= port_t'(grant_index);
      dequeue.traffic_class <= best_class[grant_index];
      dequeue.edit_mode     <= csr.port[grant_index].edit_mode;
      dequeue.channel       <= best_channel[grant_index];
      request_visit         <= best_visit[grant_index];
      request_start         <= start_view[grant_index][best_channel[grant_index]];
    end
  end

  assign dequeue_valid = pending && enabled;
  assign accept        = dequeue_valid && dequeue_ready;

  // ===========================================================================
  // Dequeued frame lengths
  // ===========================================================================

  assign dequeue_index = INDEX_W'(dequeue.port * NUM_TC) + INDEX_W'(dequeue.traffic_class);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid  <= 1'b0;
      sized_valid   <= 1'b0;
      counted_valid <= 1'b0;
      aged_valid    <= 1'b0;
    end else begin
      issued_valid  <= accept;
      sized_valid   <= issued_valid;
      counted_valid <= sized_valid;
      aged_valid    <= counted_valid;
    end
  end

  // Insert mode updates a tag that is already there, strip mode pads to 64.
  // The mode is the one the request carries to the editor.
  assign edit_mode = issued.edit_mode;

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
      issued.tq          <= dequeue_index;
      issued.channel     <= dequeue.channel;
      issued.start       <= request_start;
      issued.length      <= tq_head[dequeue_index].length;
      issued.tag_present <= tq_head[dequeue_index].tag_present;
      issued.edit_mode   <= dequeue.edit_mode;
    end
    if (issued_valid) begin
      sized.port         <= issued.port;
      sized.tq           <= issued.tq;
      sized.channel      <= issued.channel;
      sized.start        <= issued.start;
      sized.edited_bytes <= edited_length;
      sized.wire_bytes   <= wire_length;
    end
    if (sized_valid) begin
      counted_port  <= sized.port;
      counted_queue <= sized.tq;
    end
    if (counted_valid) begin
      aged_queue <= counted_queue;
    end
  end

  // Visits at acceptance, charges once the wire length is known
  assign visit_valid  = accept && request_visit && shaper[dequeue_index].algorithm == ALG_DRR;
  assign charge_valid = sized_valid;

  // A port stays out of the arbitration until its outstanding count and
  // port_open both include the frame it has just dequeued
  always_comb begin
    port_settling = '0;
    if (issued_valid) port_settling[issued.port] = 1'b1;
    if (sized_valid) port_settling[sized.port] = 1'b1;
    if (counted_valid) port_settling[counted_port] = 1'b1;
  end

  // ===========================================================================
  // Projected wire-free times
  // ===========================================================================
  // The wire duration multiply is split into two half-rate products so that
  // each stage holds one narrow multiply or one add. The multiply also takes
  // the rebase of Xa(p) during a sweep, when no dequeue is in the pipeline.

  typedef struct packed {
    port_index_t             port;
    logic                    channel;
    logic                    rebase;
    logic [NS_PARTIAL_W-1:0] ns_low;
    logic [NS_PARTIAL_W-1:0] ns_high;
    time_t                   start;
  } partial_t;

  typedef struct packed {
    port_index_t           port;
    logic                  channel;
    logic                  rebase;
    time_t                 nanoseconds;
    logic [FRACTION_W-1:0] ns_fraction;
    time_t                 start;
  } duration_t;

  typedef struct packed {
    port_index_t           port;
    logic                  channel;
    logic                  rebase;
    time_t                 nanoseconds;
    time_t                 express_base;
    logic                  express_round;
    logic [FRACTION_W-1:0] express_slack;
    time_t                 all_base;
    logic                  all_round;
    logic [FRACTION_W-1:0] all_slack;
  } based_t;

  typedef struct packed {
    port_index_t              port;
    logic [REBASE_W-1:0]      bytes;
    logic [REBASE_W-1:0]      all_bytes;
    logic [NS_PER_BYTE_W-1:0] rate;
    time_t                    lead_time;
  } rebase_pick_t;

  logic                              partial_valid;
  partial_t                          partial;
  logic                              duration_valid;
  duration_t                         duration;
  logic                              based_valid;
  based_t                            based;

  logic                              pick_valid;
  rebase_pick_t                      pick;

  logic          [NS_PER_BYTE_W-1:0] ns_rate;
  logic          [   NS_BYTES_W-1:0] ns_bytes;
  logic          [ NS_PRODUCT_W-1:0] ns_scaled;
  logic                              express_from_projected;
  logic                              all_from_projected;
  fraction_sum_t                     express_excess;
  fraction_sum_t                     all_excess;

  assign ns_rate = pick_valid ? pick.rate : timing[gate_bank[sized.port]][sized.port].ns_per_byte;
  assign ns_bytes = pick_valid ? NS_BYTES_W'(pick.all_bytes) : NS_BYTES_W'(sized.wire_bytes);

  assign ns_scaled = NS_PRODUCT_W'(partial.ns_low) + (NS_PRODUCT_W'(partial.ns_high) << NS_HALF_W);

  // G(p) is held as its ceiling and the slack below it, and each frame adds
  // its exact duration, so rounding never accumulates while the line stays
  // busy. An excess above zero rounds the new end up by one.
  //
  // A start equal to G(p) came from G(p) itself, so the frame is added to
  // X(p) with its slack. Taking that start as the base would round X(p) up
  // once per frame on a busy line. A rebase always starts from s + lead.
  assign express_from_projected = !time_before(projected_express[duration.port], duration.start);
  assign all_from_projected = !duration.rebase
      && !time_before(projected_all[duration.port], duration.start);
  assign express_excess = express_from_projected
      ? fraction_sum_t'(duration.ns_fraction) - fraction_sum_t'(express_slack[duration.port])
      : fraction_sum_t'(duration.ns_fraction);
  assign all_excess = all_from_projected
      ? fraction_sum_t'(duration.ns_fraction) - fraction_sum_t'(all_slack[duration.port])
      : fraction_sum_t'(duration.ns_fraction);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid  <= 1'b0;
      duration_valid <= 1'b0;
      based_valid    <= 1'b0;
    end else begin
      partial_valid  <= sized_valid || pick_valid;
      duration_valid <= partial_valid;
      based_valid    <= duration_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sized_valid || pick_valid) begin
      partial.port <= pick_valid ? pick.port : sized.port;
      partial.channel <= sized.channel;
      partial.rebase <= pick_valid;
      partial.ns_low <= NS_PARTIAL_W'(ns_bytes) * NS_PARTIAL_W'(ns_rate[NS_HALF_W-1:0]);
      partial.ns_high <= NS_PARTIAL_W'(ns_bytes)
                         * NS_PARTIAL_W'(ns_rate[NS_PER_BYTE_W-1:NS_HALF_W]);
      partial.start <= pick_valid ? pick.lead_time : sized.start;
    end
    if (partial_valid) begin
      duration.port        <= partial.port;
      duration.channel     <= partial.channel;
      duration.rebase      <= partial.rebase;
      duration.nanoseconds <= time_t'(ns_scaled[NS_PRODUCT_W-1:FRACTION_W]);
      duration.ns_fraction <= ns_scaled[FRACTION_W-1:0];
      duration.start       <= partial.start;
    end
    if (duration_valid) begin
      based.port <= duration.port;
      based.channel <= duration.channel;
      based.rebase <= duration.rebase;
      based.nanoseconds <= duration.nanoseconds;
      based.express_base <= express_from_projected ? projected_express[duration.port]
                                                   : duration.start;
      based.express_round <= !express_excess[FRACTION_W] && express_excess[FRACTION_W-1:0] != '0;
      based.express_slack <= -express_excess[FRACTION_W-1:0];
      based.all_base <= all_from_projected ? projected_all[duration.port] : duration.start;
      based.all_round <= !all_excess[FRACTION_W] && all_excess[FRACTION_W-1:0] != '0;
      based.all_slack <= -all_excess[FRACTION_W-1:0];
    end
  end

  time_t update_express;
  time_t update_all;
  time_t update_all_ahead;

  // The update less s is summed in one carry chain, so that a port keeps how
  // far Xa(p) runs ahead of s without a subtract after this add
  assign update_express = based.express_base + based.nanoseconds + time_t'(based.express_round);
  assign update_all = based.all_base + based.nanoseconds + time_t'(based.all_round);
  assign update_all_ahead = based.all_base + based.nanoseconds + time_t'(based.all_round)
      - sync_q[TIME_W-1:0];

  // ===========================================================================
  // Rebase after a step of synchronized time
  // ===========================================================================
  // A step leaves X(p) in a time base that is gone, so dequeue updates of
  // X(p) are dropped from a low valid bit on. Once the valid bit is back and
  // the dequeue pipeline is empty, the ports are rebased one per cycle to
  // s + lead + (O + 20 * floor(O / 64) + 20) * ns_per_byte. This is an
  // upper bound of the wire time still owed, because every frame in O except
  // one partly sent holds at least 64 bytes. Xe(p) takes O(p, 0) here, and
  // Xa(p) takes O(p, 0) + O(p, 1) through the dequeue pipeline's multiply.

  typedef struct packed {
    port_index_t                 port;
    logic [REBASE_PARTIAL_W-1:0] low;
    logic [REBASE_PARTIAL_W-1:0] high;
    time_t                       lead_time;
  } rebase_partial_t;

  typedef struct packed {
    port_index_t                 port;
    logic [REBASE_PRODUCT_W-1:0] span;
    time_t                       lead_time;
  } rebase_span_t;

  logic                                resync;
  logic                                sweeping;
  logic            [      SWEEP_W-1:0] sweep_count;
  logic                                drained;
  logic                                sweep_issue;
  port_index_t                         sweep_port;
  outstanding_t                        sweep_outstanding;
  logic            [     REBASE_W-1:0] sweep_all_outstanding;
  logic            [     REBASE_W-1:0] sweep_bytes;
  logic            [     REBASE_W-1:0] sweep_all_bytes;
  logic            [NS_PER_BYTE_W-1:0] sweep_rate;
  logic            [       LEAD_W-1:0] sweep_lead;

  logic                                rebase_partial_valid;
  rebase_partial_t                     rebase_partial;
  logic                                span_valid;
  rebase_span_t                        span;
  logic                                rebase_valid;
  port_index_t                         rebase_port;
  time_t                               rebase_projected;
  logic            [   FRACTION_W-1:0] rebase_slack;

  // A rebase of Xa(p) still in the pipeline after a sweep is cut short does
  // not hold back the next sweep
  assign drained = !pending && !issued_valid && !sized_valid && !(partial_valid && !partial.rebase)
      && !(duration_valid && !duration.rebase) && !(based_valid && !based.rebase);
  assign sweep_issue = sweeping && sweep_count < SWEEP_W'(PORTS);
  assign sweep_port = port_index_t'(sweep_count);
  assign sweep_outstanding = outstanding[sweep_port][0];
  assign sweep_all_outstanding = REBASE_W'(outstanding[sweep_port][0])
      + REBASE_W'(outstanding[sweep_port][1]);
  assign sweep_rate = timing[gate_bank[sweep_port]][sweep_port].ns_per_byte;
  assign sweep_lead = timing[gate_bank[sweep_port]][sweep_port].lead;
  assign sweep_bytes = REBASE_W'(sweep_outstanding)
      + (REBASE_W'(sweep_outstanding >> FRAME_BOUND_SHIFT) << 4)
      + (REBASE_W'(sweep_outstanding >> FRAME_BOUND_SHIFT) << 2)
      + REBASE_W'(WIRE_OVERHEAD);
  assign sweep_all_bytes = sweep_all_outstanding
      + ((sweep_all_outstanding >> FRAME_BOUND_SHIFT) << 4)
      + ((sweep_all_outstanding >> FRAME_BOUND_SHIFT) << 2)
      + REBASE_W'(WIRE_OVERHEAD);

  // Every port is held until the gate view has seen the last rebase. While
  // the valid bit is low only a view still running the old list holds its
  // port, so hold masks keep working without synchronized time.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_resync[port] = sync_valid_q ? resync : view_running[port];
    end
  end

  // Sweep control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync      <= 1'b1;
      sweeping    <= 1'b0;
      sweep_count <= '0;
    end else if (!sync_valid_q) begin
      resync      <= 1'b1;
      sweeping    <= 1'b0;
      sweep_count <= '0;
    end else if (sweeping) begin
      sweep_count <= sweep_count + 1'b1;
      if (sweep_count == SWEEP_W'(SWEEP_LAST)) begin
        resync   <= 1'b0;
        sweeping <= 1'b0;
      end
    end else if (resync && drained) begin
      sweeping    <= 1'b1;
      sweep_count <= '0;
    end
  end

  // An 18 by 24-bit multiply does not fit one cycle at the slow corner, so it
  // is split into two half-rate products, with one stage each for the
  // products, their sum and the add of s + lead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid           <= 1'b0;
      rebase_partial_valid <= 1'b0;
      span_valid           <= 1'b0;
      rebase_valid         <= 1'b0;
    end else begin
      pick_valid           <= sweep_issue;
      rebase_partial_valid <= pick_valid;
      span_valid           <= rebase_partial_valid;
      rebase_valid         <= span_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_issue) begin
      pick.port      <= sweep_port;
      pick.bytes     <= sweep_bytes;
      pick.all_bytes <= sweep_all_bytes;
      pick.rate      <= sweep_rate;
      pick.lead_time <= sync_q[TIME_W-1:0] + time_t'(sweep_lead);
    end
    if (pick_valid) begin
      rebase_partial.port <= pick.port;
      rebase_partial.low <= REBASE_PARTIAL_W'(pick.bytes) * REBASE_PARTIAL_W'(pick.rate[NS_HALF_W-1:0]);
      rebase_partial.high <= REBASE_PARTIAL_W'(pick.bytes)
                             * REBASE_PARTIAL_W'(pick.rate[NS_PER_BYTE_W-1:NS_HALF_W]);
      rebase_partial.lead_time <= pick.lead_time;
    end
    if (rebase_partial_valid) begin
      span.port <= rebase_partial.port;
      span.span      <= REBASE_PRODUCT_W'(rebase_partial.low)
                        + (REBASE_PRODUCT_W'(rebase_partial.high) << NS_HALF_W);
      span.lead_time <= rebase_partial.lead_time;
    end
    if (span_valid) begin
      rebase_port <= span.port;
      rebase_projected <= span.lead_time + time_t'(span.span[REBASE_PRODUCT_W-1:FRACTION_W])
                          + time_t'(span.span[FRACTION_W-1:0] != '0);
      rebase_slack <= -span.span[FRACTION_W-1:0];
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    gate_schedule_t [1:0] port_schedule;
    gate_timing_t   [1:0] port_timing;
    logic                 port_dequeue;
    logic                 port_sized;

    assign port_schedule = {schedule[1][port], schedule[0][port]};
    assign port_timing   = {timing[1][port], timing[0][port]};
    assign port_dequeue  = dequeue.port == port_t'(port);
    assign port_sized    = sized.port == port_index_t'(port);

    logic port_based;

    assign port_based = based_valid && based.port == port_index_t'(port);

    cht_tx_select_port u_port (
        .clk                 (clk),
        .rst_n               (rst_n),
        .now_changed         (now_changed),
        .active_bank         (active_bank),
        .sync_time           (sync_q),
        .sync_valid          (sync_valid_q),
        .shaper              (shaper[port*NUM_TC+:NUM_TC]),
        .schedule            (port_schedule),
        .timing              (port_timing),
        .edit_mode           (csr.port[port].edit_mode),
        .byte_limit          (csr.port[port].byte_limit),
        .holdover            (csr.port[port].holdover),
        .tq_nonempty         (tq_nonempty[port*NUM_TC+:NUM_TC]),
        .tq_head             (tq_head[port*NUM_TC+:NUM_TC]),
        .backlogged          (backlogged[port*NUM_TC+:NUM_TC]),
        .channel_allow       (port_allow[port]),
        .frame_sent          (frame_sent[port]),
        .accepted            (accept && port_dequeue),
        .visit_valid         (visit_valid && port_dequeue),
        .dequeue_class       (dequeue.traffic_class),
        .dequeue_channel     (dequeue.channel),
        .charge_valid        (charge_valid && port_sized),
        .charge_class        (sized.tq[TC_W-1:0]),
        .charge_channel      (sized.channel),
        .charge_bytes        (sized.wire_bytes),
        .edited_bytes        (sized.edited_bytes),
        .mac_bytes           (mac_bytes[port]),
        .update_express_valid(port_based && !based.rebase && !resync && based.channel == 1'b0),
        .update_express      (update_express),
        .update_express_slack(based.express_slack),
        .update_all_valid    (port_based && (based.rebase || !resync)),
        .update_all          (update_all),
        .update_all_slack    (based.all_slack),
        .update_all_ahead    (update_all_ahead),
        .rebase_valid        (rebase_valid && rebase_port == port_index_t'(port)),
        .rebase_projected    (rebase_projected),
        .rebase_slack        (rebase_slack),
        .fetch_pending       (fetch_pending[port]),
        .fetch_bank          (fetch_bank[port]),
        .fetch_index         (fetch_index[port]),
        .fetch_grant         (fetch_valid && fetch_port == port_index_t'(port)),
        .fetched_valid       (fetched_valid && fetched_port == port_index_t'(port)),
        .fetched             (fetched),
        .offer               (port_offer[port]),
        .best_channel        (best_channel[port]),
        .best_class          (best_class[port]),
        .best_visit          (best_visit[port]),
        .has_class           (port_has_class[port]),
        .port_open           (port_open[port]),
        .held                (port_held[port]),
        .view_running        (view_running[port]),
        .start_view          (start_view[port]),
        .gate_bank           (gate_bank[port]),
        .hold_request        (hold_request[port]),
        .outstanding         (outstanding[port]),
        .projected_express   (projected_express[port]),
        .express_slack       (express_slack[port]),
        .projected_all       (projected_all[port]),
        .all_slack           (all_slack[port])
    );
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [NUM_TQ-1:0] awaiting_low;
  logic [ PORTS-1:0][CHANNELS-1:0] mac_beat_too_wide;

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
      for (int channel = 0; channel < CHANNELS; channel++) begin
        mac_beat_too_wide[port][channel] = mac_bytes[port][channel] > 4'(AXIS_KEEP_W);
      end
    end
  end

  a_valid_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_valid |-> enabled);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dequeue_valid && !dequeue_ready |=> !enabled || dequeue_valid && $stable(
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

  a_no_request_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !dequeue_valid);

  a_pipeline_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && sized_valid));

  a_mac_bytes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mac_beat_too_wide == '0);
`endif

endmodule
