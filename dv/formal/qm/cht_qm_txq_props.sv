// =============================================================================
// cht_qm_txq_props.sv : transmission queue order and integrity proof
// =============================================================================

module cht_qm_txq_props
  import cht_pkg::*;
#(
    parameter int DESCRIPTORS = 2,
    parameter int TRAFFIC_CLASSES = 2,
    localparam cht_cfg_t CFG = '{
        ports: 1,
        line_rate_mbps: 2500,
        streams: 4,
        meters: 4,
        descriptors: DESCRIPTORS,
        latency_classes: 1,
        traffic_classes: TRAFFIC_CLASSES,
        ring_entries: 4,
        staging_entries: 4,
        lookahead_cycles: 4,
        scan_lanes: 4
    },
    localparam int NUM_TQ = tx_queues(CFG),
    localparam int INDEX_W = $clog2(NUM_TQ),
    localparam int ADDR_W = $clog2(DESCRIPTORS)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]              append_request,
    input logic [1:0][INDEX_W-1:0] append_index,
    input logic [1:0][ ADDR_W-1:0] append_address,
    input logic [1:0]              append_marked,

    input logic               dequeue_request,
    input logic [INDEX_W-1:0] dequeue_index,

    input logic [ADDR_W-1:0] tracked_address
);

  localparam int KINDS = 2;
  localparam int SHAPED = 0;
  localparam int UNSHAPED = 1;
  localparam int QUEUE_COUNT_W = $clog2(DESCRIPTORS + 1);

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
  // Design under proof
  // ===========================================================================

  // Records carry their identifier and one payload bit, the other fields are
  // zero to keep the state small. They travel in the same registers and RAM
  // words as the identifier.
  logic        [ KINDS-1:0] append_valid;
  logic        [ KINDS-1:0] append_ready;
  logic        [ KINDS-1:0] append_fire;
  tq_t         [ KINDS-1:0] append_tq;
  cht_tx_rec_t [ KINDS-1:0] append_rec;
  logic                     dequeue_valid;
  logic                     dequeue_ready;
  logic                     dequeue_fire;
  tq_t                      dequeue_tq;
  logic        [NUM_TQ-1:0] tq_nonempty;
  cht_tx_rec_t [NUM_TQ-1:0] tq_head;
  logic                     popped_valid;
  tq_t                      popped_tq;
  cht_tx_rec_t              popped_rec;
  desc_id_t                 tracked_id;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      append_tq[kind]         = tq_t'(append_index[kind]);
      append_rec[kind]        = '0;
      append_rec[kind].id     = desc_id_t'(append_address[kind]);
      append_rec[kind].marked = append_marked[kind];
      append_fire[kind]       = append_valid[kind] && append_ready[kind];
    end
    dequeue_tq   = tq_t'(dequeue_index);
    dequeue_fire = dequeue_valid && dequeue_ready;
    tracked_id   = desc_id_t'(tracked_address);
  end

  cht_qm_txq #(
      .CFG(CFG)
  ) u_txq (
      .clk           (clk),
      .rst_n         (rst_n),
      .shaped_valid  (append_valid[SHAPED]),
      .shaped_ready  (append_ready[SHAPED]),
      .shaped_tq     (append_tq[SHAPED]),
      .shaped_rec    (append_rec[SHAPED]),
      .unshaped_valid(append_valid[UNSHAPED]),
      .unshaped_ready(append_ready[UNSHAPED]),
      .unshaped_tq   (append_tq[UNSHAPED]),
      .unshaped_rec  (append_rec[UNSHAPED]),
      .tq_nonempty   (tq_nonempty),
      .tq_head       (tq_head),
      .dequeue_valid (dequeue_valid),
      .dequeue_ready (dequeue_ready),
      .dequeue_tq    (dequeue_tq),
      .popped_valid  (popped_valid),
      .popped_tq     (popped_tq),
      .popped_rec    (popped_rec)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Requests are held until taken. A descriptor is appended only while it is
  // in no queue and comes back one cycle after its pop. A queue takes one
  // kind of append while it holds frames, and the two kinds never meet on
  // one queue in one cycle. A dequeue names a queue with a visible head.

  logic         [      KINDS-1:0]              append_waiting;
  logic         [      KINDS-1:0][INDEX_W-1:0] waiting_index;
  logic         [      KINDS-1:0][ ADDR_W-1:0] waiting_address;
  logic         [      KINDS-1:0]              waiting_marked;
  logic                                        dequeue_waiting;
  logic         [    INDEX_W-1:0]              waiting_dequeue_index;
  logic         [DESCRIPTORS-1:0]              in_use;
  logic                                        popped_last;
  logic         [     ADDR_W-1:0]              popped_address;
  queue_count_t                                held                  [NUM_TQ];
  logic         [     NUM_TQ-1:0]              unshaped_chain;

  assign append_valid  = append_request;
  assign dequeue_valid = dequeue_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_waiting  <= '0;
      dequeue_waiting <= 1'b0;
      in_use          <= '0;
      popped_last     <= 1'b0;
      unshaped_chain  <= '0;
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        held[queue] <= '0;
      end
    end else begin
      append_waiting  <= append_valid & ~append_ready;
      dequeue_waiting <= dequeue_valid && !dequeue_ready;
      popped_last     <= popped_valid;
      if (popped_last) begin
        in_use[popped_address] <= 1'b0;
      end
      for (int kind = 0; kind < KINDS; kind++) begin
        if (append_fire[kind]) begin
          in_use[append_address[kind]] <= 1'b1;
          if (held[append_index[kind]] == '0) begin
            unshaped_chain[append_index[kind]] <= kind == UNSHAPED;
          end
        end
      end
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        held[queue] <= held[queue] +
            queue_count_t'(append_fire[SHAPED] && append_index[SHAPED] == INDEX_W'(queue)) +
            queue_count_t'(append_fire[UNSHAPED] && append_index[UNSHAPED] == INDEX_W'(queue)) -
            queue_count_t'(dequeue_fire && dequeue_index == INDEX_W'(queue));
      end
    end
  end

  always_ff @(posedge clk) begin
    waiting_index         <= append_index;
    waiting_address       <= append_address;
    waiting_marked        <= append_marked;
    waiting_dequeue_index <= dequeue_index;
    if (popped_valid) begin
      popped_address <= ADDR_W'(popped_rec.id);
    end
  end

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      if (append_waiting[kind]) begin
        assume (append_valid[kind]);
        assume (append_index[kind] == waiting_index[kind]);
        assume (append_address[kind] == waiting_address[kind]);
        assume (append_marked[kind] == waiting_marked[kind]);
      end
      if (append_valid[kind]) begin
        assume (!in_use[append_address[kind]]);
        assume (held[append_index[kind]] == '0 ||
                unshaped_chain[append_index[kind]] == (kind == UNSHAPED));
      end
    end
    if (append_valid == 2'b11) begin
      assume (append_index[SHAPED] != append_index[UNSHAPED]);
      assume (append_address[SHAPED] != append_address[UNSHAPED]);
    end
    if (dequeue_waiting) begin
      assume (dequeue_valid);
      assume (dequeue_index == waiting_dequeue_index);
    end
    if (dequeue_valid) begin
      assume (tq_nonempty[dequeue_index]);
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // One symbolic descriptor, free in the first cycle and constant after it,
  // is followed from its append to its pop with the number of frames ahead
  // of it in its queue.

  logic [ADDR_W-1:0] tracked_address_last;

  always_ff @(posedge clk) begin
    tracked_address_last <= tracked_address;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (tracked_address == tracked_address_last);
    end
  end

  queue_count_t               waiting        [NUM_TQ];
  logic                       tracked_queued;
  logic         [INDEX_W-1:0] tracked_index;
  logic                       tracked_marked;
  queue_count_t               tracked_ahead;
  queue_count_t               tracked_start;
  logic         [  KINDS-1:0] tracked_append;
  logic                       tracked_kind;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      tracked_append[kind] = append_fire[kind] && append_address[kind] == tracked_address;
    end
    tracked_kind = tracked_append[UNSHAPED];
  end

  // Frames not yet popped, counted from appends to pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        waiting[queue] <= '0;
      end
      tracked_queued <= 1'b0;
      tracked_ahead  <= '0;
      tracked_start  <= '0;
    end else begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        waiting[queue] <= waiting[queue] +
            queue_count_t'(append_fire[SHAPED] && append_index[SHAPED] == INDEX_W'(queue)) +
            queue_count_t'(append_fire[UNSHAPED] && append_index[UNSHAPED] == INDEX_W'(queue)) -
            queue_count_t'(popped_valid && popped_tq == tq_t'(queue));
      end

      if (tracked_append != '0) begin
        tracked_queued <= 1'b1;
        tracked_ahead  <= waiting[append_index[tracked_kind]] -
            queue_count_t'(popped_valid && popped_tq == tq_t'(append_index[tracked_kind]));
        tracked_start <= waiting[append_index[tracked_kind]];
      end else if (popped_valid && tracked_queued && popped_tq == tq_t'(tracked_index)) begin
        if (popped_rec.id == tracked_id) begin
          tracked_queued <= 1'b0;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_append != '0) begin
      tracked_index  <= append_index[tracked_kind];
      tracked_marked <= append_marked[tracked_kind];
    end
  end

  // Cycles since the last dequeue of each queue, up to the reload time
  localparam int RELOAD_CYCLES = 4;

  logic [NUM_TQ-1:0][2:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        if (dequeue_fire && dequeue_index == INDEX_W'(queue)) begin
          settled[queue] <= '0;
        end else if (settled[queue] != 3'(RELOAD_CYCLES)) begin
          settled[queue] <= settled[queue] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic tracked_popped;
  logic tracked_queue_popped;

  assign tracked_popped = popped_valid && popped_rec.id == tracked_id;
  assign tracked_queue_popped = popped_valid && tracked_queued && popped_tq == tq_t'(tracked_index);

  always_comb begin
    if (rst_n) begin
      // Popped only while queued, from its own queue, with its own record
      assert (!tracked_popped || (tracked_queued && popped_tq == tq_t'(tracked_index)));
      assert (!tracked_popped || popped_rec.marked == tracked_marked);

      // Popped exactly when every frame appended before it has gone
      assert (!tracked_queue_popped || ((popped_rec.id == tracked_id) == (tracked_ahead == '0)));

      // A visible head is a queued frame, and a queued frame becomes visible
      // within RELOAD_CYCLES of the last dequeue
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        assert (!tq_nonempty[queue] || held[queue] != '0);
        assert (!(held[queue] != '0 && settled[queue] == 3'(RELOAD_CYCLES)) || tq_nonempty[queue]);
      end
    end
  end

  // Reachability, so that the proof is not vacuous
  always_comb begin
    if (rst_n) begin
      cover (tracked_popped && tracked_queued && tracked_start == queue_count_t'(1));
      cover (dequeue_fire && held[dequeue_index] == queue_count_t'(1) &&
             append_fire[UNSHAPED] && append_index[UNSHAPED] == dequeue_index);
      cover (dequeue_fire && held[dequeue_index] == queue_count_t'(1) &&
             append_fire[SHAPED] && append_index[SHAPED] == dequeue_index);
    end
  end

endmodule
