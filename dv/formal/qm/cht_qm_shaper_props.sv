// =============================================================================
// cht_qm_shaper_props.sv : shaper queue order and integrity proof
// =============================================================================

module cht_qm_shaper_props
  import cht_pkg::*;
#(
    parameter int DESCRIPTORS = 4,
    parameter int LATENCY_CLASSES = 2,
    localparam cht_cfg_t CFG = '{
        ports: 1,
        line_rate_mbps: 2500,
        streams: 4,
        meters: 4,
        descriptors: DESCRIPTORS,
        latency_classes: LATENCY_CLASSES,
        traffic_classes: 1,
        ring_entries: 4,
        staging_entries: 4,
        lookahead_cycles: 4,
        scan_lanes: 4
    },
    localparam int NUM_SQ = shaper_queues(CFG),
    localparam int DEPTH = CFG.descriptors,
    localparam int SQ_BITS = $clog2(NUM_SQ),
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic               enqueue_lookup,
    input logic               enqueue_commit,
    input logic [SQ_BITS-1:0] enqueue_index,
    input logic [ ADDR_W-1:0] enqueue_address,
    input logic               enqueue_marked,

    input logic               pop_request,
    input logic [SQ_BITS-1:0] pop_index,
    input logic               pop_drop,

    input logic [ADDR_W-1:0] tracked_address
);

  localparam int QUEUE_COUNT_W = $clog2(DEPTH + 1);

  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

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
  // Slot phase
  // ===========================================================================

  logic phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  // Records carry their identifier and one payload bit, the other fields are
  // zero to keep the state small. They travel in the same RAM word and
  // forwarding paths as the identifier.
  logic            enqueue_valid;
  sq_t             enqueue_sq;
  cht_head_t       enqueue_head;
  desc_id_t        tracked_id;

  logic            pop_valid;
  cht_cal_pop_t    pop;
  logic            update_valid;
  cht_cal_update_t update;
  logic            expire_valid;
  desc_id_t        expire_id;

  always_comb begin
    enqueue_valid       = enqueue_lookup && enqueue_commit;
    enqueue_sq          = sq_t'(enqueue_index);
    enqueue_head        = '0;
    enqueue_head.id     = desc_id_t'(enqueue_address);
    enqueue_head.marked = enqueue_marked;
    tracked_id          = desc_id_t'(tracked_address);
  end

  cht_qm_shaper #(
      .CFG(CFG)
  ) u_shaper (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .enqueue_lookup(enqueue_lookup),
      .enqueue_sq    (enqueue_sq),
      .enqueue_valid (enqueue_valid),
      .enqueue_head  (enqueue_head),
      .pop_valid     (pop_valid),
      .pop           (pop),
      .update_valid  (update_valid),
      .update        (update),
      .expire_valid  (expire_valid),
      .expire_id     (expire_id)
  );

  // ===========================================================================
  // Calendar abstraction
  // ===========================================================================
  // The calendar holds the head that the last update gave each queue and may
  // pop it in any later phase-1 cycle.

  logic      [NUM_SQ-1:0] head_valid;
  cht_head_t              head       [NUM_SQ];

  assign pop_valid = rst_n && phase && pop_request && head_valid[pop_index];

  always_comb begin
    pop      = '0;
    pop.sq   = sq_t'(pop_index);
    pop.drop = pop_drop;
    pop.head = head[pop_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else begin
      if (pop_valid) begin
        head_valid[pop_index] <= 1'b0;
      end
      if (update_valid) begin
        head_valid[SQ_BITS'(update.sq)] <= update.set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid && update.set) begin
      head[SQ_BITS'(update.sq)] <= update.head;
    end
  end

  // ===========================================================================
  // Free list abstraction
  // ===========================================================================
  // A descriptor is enqueued only while it is in no queue, and comes back one
  // cycle after its pop, the earliest that expire_valid frees it.

  logic [ DEPTH-1:0] in_use;
  logic              popped;
  logic [ADDR_W-1:0] popped_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      popped <= 1'b0;
    end else begin
      popped <= pop_valid;
      if (popped) begin
        in_use[popped_address] <= 1'b0;
      end
      if (enqueue_valid) begin
        in_use[enqueue_address] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      popped_address <= ADDR_W'(pop.head.id);
    end
  end

  always_comb begin
    if (enqueue_lookup) begin
      assume (!phase);
      assume (32'(enqueue_address) < DEPTH);
    end
    if (enqueue_valid) begin
      assume (!in_use[enqueue_address]);
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Queue lengths for every queue, and one symbolic descriptor followed from
  // enqueue to pop with the number of descriptors ahead of it in its queue.
  // The tracked descriptor is free in the first cycle and constant after it.

  logic [ADDR_W-1:0] tracked_address_last;

  always_ff @(posedge clk) begin
    tracked_address_last <= tracked_address;
  end

  always_comb begin
    assume (32'(tracked_address) < DEPTH);
    if (!first_cycle) begin
      assume (tracked_address == tracked_address_last);
    end
  end

  queue_count_t               queue_count     [NUM_SQ];
  logic                       tracked_queued;
  logic         [SQ_BITS-1:0] tracked_index;
  logic                       tracked_marked;
  queue_count_t               tracked_ahead;
  queue_count_t               tracked_start;
  logic                       enqueued;
  logic         [SQ_BITS-1:0] enqueued_index;
  cht_head_t                  enqueued_head;
  logic                       enqueued_empty;
  logic         [SQ_BITS-1:0] popped_index;
  logic                       tracked_enqueue;

  assign tracked_enqueue = enqueue_valid && enqueue_address == tracked_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_SQ; queue++) begin
        queue_count[queue] <= '0;
      end
      tracked_queued <= 1'b0;
      tracked_ahead  <= '0;
      tracked_start  <= '0;
      enqueued       <= 1'b0;
    end else begin
      enqueued <= enqueue_valid;
      if (enqueue_valid) begin
        queue_count[enqueue_index] <= queue_count[enqueue_index] + 1'b1;
      end
      if (pop_valid) begin
        queue_count[pop_index] <= queue_count[pop_index] - 1'b1;
      end

      if (tracked_enqueue) begin
        tracked_queued <= 1'b1;
        tracked_ahead  <= queue_count[enqueue_index];
        tracked_start  <= queue_count[enqueue_index];
      end else if (pop_valid && tracked_queued && pop_index == tracked_index) begin
        if (pop.head.id == tracked_id) begin
          tracked_queued <= 1'b0;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_valid) begin
      enqueued_index <= enqueue_index;
      enqueued_head  <= enqueue_head;
      enqueued_empty <= queue_count[enqueue_index] == '0;
    end
    if (tracked_enqueue) begin
      tracked_index  <= enqueue_index;
      tracked_marked <= enqueue_marked;
    end
    if (pop_valid) begin
      popped_index <= pop_index;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic tracked_popped;
  logic tracked_queue_popped;

  assign tracked_popped       = pop_valid && pop.head.id == tracked_id;
  assign tracked_queue_popped = pop_valid && tracked_queued && pop_index == tracked_index;

  always_comb begin
    if (rst_n) begin
      // Popped only while queued, in its own queue, with its own record
      assert (!tracked_popped || (tracked_queued && pop_index == tracked_index));
      assert (!tracked_popped || pop.head.marked == tracked_marked);

      // Popped exactly when every descriptor enqueued before it has gone
      assert (!tracked_queue_popped || ((pop.head.id == tracked_id) == (tracked_ahead == '0)));

      // Every pop is answered in the next cycle, empty only when nothing is left
      assert (!popped || (update_valid && update.sq == sq_t'(popped_index)));
      assert (!popped || update.set == (queue_count[popped_index] != '0));

      // An enqueue to an empty queue hands its record over as the new head
      assert (!(enqueued && enqueued_empty) ||
              (update_valid && update.sq == sq_t'(enqueued_index) && update.set &&
               update.head == enqueued_head));

      // No other updates
      assert (!update_valid || popped || (enqueued && enqueued_empty));
    end
  end

  // Reachability, so that the proof is not vacuous
  logic enqueue_meets_pop;

  assign enqueue_meets_pop = tracked_popped && tracked_queued && enqueued &&
                             enqueued_index == tracked_index && tracked_start == '0;

  always_comb begin
    if (rst_n) begin
      cover (tracked_popped && tracked_queued && tracked_start == queue_count_t'(1));
      cover (enqueue_meets_pop);
      // Needs at least three descriptors
`ifdef SHAPER_DEEP_COVER
      cover (tracked_popped && tracked_queued && tracked_start == queue_count_t'(2));
`endif
    end
  end

endmodule
