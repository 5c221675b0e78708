// =============================================================================
// tb_txq.sv : unit testbench of the transmission queues
// =============================================================================

module tb_txq;
  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int NUM_TQ = tx_queues(CFG);
  localparam int IDS = CFG.descriptors;
  localparam int WATCHDOG = 200000;
  localparam int RELOAD = 4;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  logic                     shaped_valid;
  logic                     shaped_ready;
  tq_t                      shaped_tq;
  cht_tx_rec_t              shaped_rec;
  logic                     unshaped_valid;
  logic                     unshaped_ready;
  tq_t                      unshaped_tq;
  cht_tx_rec_t              unshaped_rec;
  logic        [NUM_TQ-1:0] tq_nonempty;
  cht_tx_rec_t [NUM_TQ-1:0] tq_head;
  logic                     dequeue_valid;
  logic                     dequeue_ready;
  tq_t                      dequeue_tq;
  logic                     popped_valid;
  tq_t                      popped_tq;
  cht_tx_rec_t              popped_rec;

  cht_qm_txq #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .shaped_valid  (shaped_valid),
      .shaped_ready  (shaped_ready),
      .shaped_tq     (shaped_tq),
      .shaped_rec    (shaped_rec),
      .unshaped_valid(unshaped_valid),
      .unshaped_ready(unshaped_ready),
      .unshaped_tq   (unshaped_tq),
      .unshaped_rec  (unshaped_rec),
      .tq_nonempty   (tq_nonempty),
      .tq_head       (tq_head),
      .dequeue_valid (dequeue_valid),
      .dequeue_ready (dequeue_ready),
      .dequeue_tq    (dequeue_tq),
      .popped_valid  (popped_valid),
      .popped_tq     (popped_tq),
      .popped_rec    (popped_rec)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Plain FIFOs per queue, plus the visibility rule of the head: a queue
  // that had a successor when dequeued in cycle T shows its head from T + 4.

  cht_tx_rec_t model                [NUM_TQ] [$];
  int          hidden_until         [NUM_TQ];
  logic        queue_unshaped       [NUM_TQ];
  int          free_ids             [     $];

  int unsigned checks;
  int          cycle;
  logic        expect_pop;
  tq_t         expect_pop_tq;
  cht_tx_rec_t expect_pop_rec;
  logic        last_dequeue_fire;
  int          appended;
  int          popped;

  // Coverage of the cases the test is meant to reach
  int          meets;
  int          forwards;
  int          shaped_full_cycles;
  int          unshaped_full_cycles;
  int          appends_to_loading;

  task automatic fail(input string message);
    $display("TEST FAILED cycle=%0d %s", cycle, message);
    $fatal(1, "tb_txq: %s", message);
  endtask

  function automatic logic visible_at(input int queue, input int at_cycle);
    return (model[queue].size() != 0) && (at_cycle >= hidden_until[queue]);
  endfunction

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_DIRECTED
  } mode_e;

  mode_e mode;
  int    shaped_percent;
  int    unshaped_percent;
  int    dequeue_percent;
  int    hot_percent;
  int    hot_queues [4];
  logic  prefer_pairs;

  // Directed sweep: fill one queue, dequeue it as fast as possible and
  // present one extra append at a chosen cycle
  int directed_queue;
  int directed_fill;
  logic directed_drain;
  int directed_extra_cycle;

  function automatic int pick_queue(input logic unshaped);
    int queue;
    if ($urandom_range(99) < hot_percent) begin
      for (int attempt = 0; attempt < 16; attempt++) begin
        queue = hot_queues[$urandom_range(3)];
        if (queue_unshaped[queue] == unshaped) return queue;
      end
    end
    forever begin
      queue = $urandom_range(NUM_TQ - 1);
      if (queue_unshaped[queue] == unshaped) return queue;
    end
  endfunction

  function automatic cht_tx_rec_t new_record();
    cht_tx_rec_t rec;
    int          slot;
    slot   = $urandom_range(free_ids.size() - 1);
    rec.id = desc_id_t'(free_ids[slot]);
    free_ids.delete(slot);
    rec.t1          = $urandom;
    rec.length      = len_t'($urandom_range(64, 1522));
    rec.marked      = 1'($urandom);
    rec.tag_present = 1'($urandom);
    return rec;
  endfunction

  // ===========================================================================
  // One clock edge: check, update the model, drive the next cycle
  // ===========================================================================

  task automatic step();
    logic shaped_fire;
    logic unshaped_fire;
    logic dequeue_fire;
    int   queue;

    cycle++;
    if (cycle > WATCHDOG) fail("cycle watchdog expired");

    // Outputs of the cycle that ends at this edge
    for (int index = 0; index < NUM_TQ; index++) begin
      if (tq_nonempty[index] !== visible_at(index, cycle)) begin
        fail($sformatf(
             "tq_nonempty[%0d]=%b, model expects %b (size %0d)",
             index,
             tq_nonempty[index],
             visible_at(
                 index, cycle
             ),
             model[index].size()
             ));
      end
      if (tq_nonempty[index] && tq_head[index] !== model[index][0]) begin
        fail($sformatf(
             "head of queue %0d is id %0d, model expects id %0d",
             index,
             tq_head[index].id,
             model[index][0].id
             ));
      end
      checks++;
    end

    if (dequeue_ready !== !last_dequeue_fire) fail("dequeue_ready out of rule");
    if (popped_valid !== expect_pop) fail("popped_valid out of rule");
    if (expect_pop) begin
      if (popped_tq !== expect_pop_tq || popped_rec !== expect_pop_rec) begin
        fail($sformatf(
             "popped queue %0d id %0d, model expects queue %0d id %0d",
             popped_tq,
             popped_rec.id,
             expect_pop_tq,
             expect_pop_rec.id
             ));
      end
      free_ids.push_back(int'(popped_rec.id));
      popped++;
    end
    checks += 2;

    // Coverage taps
    if (dut.append_meets != '0) meets++;
    if (dut.lookup_hit != '0) forwards++;
    if (shaped_valid && !shaped_ready) shaped_full_cycles++;
    if (unshaped_valid && !unshaped_ready) unshaped_full_cycles++;

    // Handshakes of this cycle, dequeue before appends
    shaped_fire = shaped_valid && shaped_ready;
    unshaped_fire = unshaped_valid && unshaped_ready;
    dequeue_fire = dequeue_valid && dequeue_ready;

    expect_pop = dequeue_fire;
    if (dequeue_fire) begin
      if (model[dequeue_tq].size() == 0) fail("dequeue of an empty queue");
      expect_pop_tq  = dequeue_tq;
      expect_pop_rec = model[dequeue_tq].pop_front();
    end
    if (shaped_fire) begin
      if (model[shaped_tq].size() != 0 && !visible_at(int'(shaped_tq), cycle)) begin
        appends_to_loading++;
      end
      model[shaped_tq].push_back(shaped_rec);
      appended++;
    end
    if (unshaped_fire) begin
      if (model[unshaped_tq].size() != 0 && !visible_at(int'(unshaped_tq), cycle)) begin
        appends_to_loading++;
      end
      model[unshaped_tq].push_back(unshaped_rec);
      appended++;
    end
    if (dequeue_fire) begin
      hidden_until[dequeue_tq] = (model[dequeue_tq].size() != 0) ? cycle + RELOAD : 0;
    end
    last_dequeue_fire = dequeue_fire;

    // Next cycle. A request that was not taken is held unchanged.
    if (mode == MODE_DIRECTED && cycle + 1 == directed_extra_cycle) begin
      if (shaped_valid && !shaped_fire || unshaped_valid && !unshaped_fire) begin
        fail("directed append collides with a held append");
      end
    end

    if (!(shaped_valid && !shaped_fire)) begin
      shaped_valid <= 1'b0;
      if (free_ids.size() > 2 && wants_append(1'b0)) begin
        queue = (mode == MODE_DIRECTED) ? directed_queue : pick_queue(1'b0);
        shaped_valid <= 1'b1;
        shaped_tq    <= tq_t'(queue);
        shaped_rec   <= new_record();
      end
    end

    if (!(unshaped_valid && !unshaped_fire)) begin
      unshaped_valid <= 1'b0;
      if (free_ids.size() > 2 && wants_append(1'b1)) begin
        queue = (mode == MODE_DIRECTED) ? directed_queue : pick_queue(1'b1);
        unshaped_valid <= 1'b1;
        unshaped_tq    <= tq_t'(queue);
        unshaped_rec   <= new_record();
      end
    end

    if (!(dequeue_valid && !dequeue_fire)) begin
      dequeue_valid <= 1'b0;
      queue = pick_dequeue(cycle + 1, dequeue_fire);
      if (queue >= 0) begin
        dequeue_valid <= 1'b1;
        dequeue_tq    <= tq_t'(queue);
      end
    end
  endtask

  function automatic logic wants_append(input logic unshaped);
    case (mode)
      MODE_RANDOM: begin
        return $urandom_range(99) < (unshaped ? unshaped_percent : shaped_percent);
      end
      MODE_DIRECTED: begin
        if (queue_unshaped[directed_queue] != unshaped) return 1'b0;
        if (cycle + 1 == directed_extra_cycle) return 1'b1;
        if (directed_fill > 0 && cycle + 1 < directed_extra_cycle - 1) begin
          directed_fill--;
          return 1'b1;
        end
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // A dequeue is only presented for a queue whose head will be visible in
  // the cycle it is driven. It may be held for one cycle when ready is low.
  function automatic int pick_dequeue(input int at_cycle, input logic just_fired);
    int candidates[$];
    case (mode)
      MODE_DIRECTED: begin
        if (directed_drain && !just_fired && visible_at(directed_queue, at_cycle)) begin
          return directed_queue;
        end
        return -1;
      end
      MODE_RANDOM, MODE_IDLE: begin
        if (mode == MODE_RANDOM && $urandom_range(99) >= dequeue_percent) return -1;
        // Queues of two frames are the ones whose link may still wait in
        // an append FIFO
        if (prefer_pairs) begin
          for (int index = 0; index < NUM_TQ; index++) begin
            if (visible_at(index, at_cycle) && model[index].size() == 2) begin
              candidates.push_back(index);
            end
          end
        end
        if (candidates.size() == 0) begin
          for (int index = 0; index < NUM_TQ; index++) begin
            if (visible_at(index, at_cycle)) candidates.push_back(index);
          end
        end
        if (candidates.size() == 0) return -1;
        return candidates[$urandom_range(candidates.size()-1)];
      end
      default: return -1;
    endcase
  endfunction

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      step();
    end
  endtask

  function automatic int frames_queued();
    int total = 0;
    for (int index = 0; index < NUM_TQ; index++) total += model[index].size();
    return total;
  endfunction

  // Stop new appends, dequeue everything, check every queue ends empty
  task automatic drain();
    int start;
    mode  = MODE_IDLE;
    start = cycle;
    while (frames_queued() != 0 || shaped_valid || unshaped_valid || expect_pop) begin
      run_cycles(1);
      if (cycle - start > 20 * IDS) fail("drain does not finish");
    end
    run_cycles(6);
    if (tq_nonempty != '0) fail("a queue shows a head after the drain");
    if (appended != popped) fail($sformatf("appended %0d, popped %0d", appended, popped));
    checks++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    checks               = 0;
    cycle                = 0;
    appended             = 0;
    popped               = 0;
    meets                = 0;
    forwards             = 0;
    shaped_full_cycles   = 0;
    unshaped_full_cycles = 0;
    appends_to_loading   = 0;
    expect_pop           = 1'b0;
    last_dequeue_fire    = 1'b0;
    mode                 = MODE_IDLE;
    prefer_pairs         = 1'b0;
    directed_extra_cycle = -1;
    directed_drain       = 1'b0;
    directed_fill        = 0;
    for (int id = 0; id < IDS; id++) free_ids.push_back(id);

    // Half of the classes of every port take released frames
    for (int index = 0; index < NUM_TQ; index++) begin
      queue_unshaped[index] = 1'($urandom);
      hidden_until[index]   = 0;
    end
    queue_unshaped[0] = 1'b0;
    queue_unshaped[1] = 1'b1;
    hot_queues        = '{0, 1, NUM_TQ - 2, NUM_TQ - 1};

    rst_n             = 1'b0;
    shaped_valid      = 1'b0;
    unshaped_valid    = 1'b0;
    dequeue_valid     = 1'b0;
    shaped_tq         = '0;
    unshaped_tq       = '0;
    dequeue_tq        = '0;
    shaped_rec        = '0;
    unshaped_rec      = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Directed sweep of one extra append against a queue drained at full rate
    mode  = MODE_DIRECTED;
    for (int kind = 0; kind < 2; kind++) begin
      directed_queue = kind;
      for (int fill = 1; fill <= 3; fill++) begin
        for (int offset = 0; offset <= RELOAD * fill + 4; offset++) begin
          directed_fill        = fill;
          directed_drain       = 1'b0;
          directed_extra_cycle = cycle + 3 * fill + 12 + offset;
          while (cycle + 1 < directed_extra_cycle - offset) run_cycles(1);
          if (model[directed_queue].size() != fill) fail("directed fill incomplete");
          directed_drain = 1'b1;
          while (cycle < directed_extra_cycle) run_cycles(1);
          if (model[directed_queue].size() == 0 && !expect_pop) begin
            fail("directed queue empty before the extra append");
          end
          while (model[directed_queue].size() != 0 || expect_pop) run_cycles(1);
          run_cycles(RELOAD + 2);
        end
      end
    end
    directed_extra_cycle = -1;
    drain();
    if (meets == 0) fail("directed sweep reached no append-dequeue meeting");

    // Random traffic on a few hot queues and spread over all
    mode = MODE_RANDOM;
    for (int round = 0; round < 6; round++) begin
      shaped_percent   = $urandom_range(20, 90);
      unshaped_percent = $urandom_range(20, 90);
      dequeue_percent  = $urandom_range(60, 100);
      hot_percent      = (round % 2 == 0) ? 85 : 20;
      run_cycles(3000);
    end
    drain();

    // Both FIFOs full: appends every cycle to long queues
    mode             = MODE_RANDOM;
    shaped_percent   = 100;
    unshaped_percent = 100;
    dequeue_percent  = 100;
    hot_percent      = 100;
    run_cycles(600);
    drain();

    // Backed-up FIFOs while short queues are dequeued first
    shaped_percent   = 100;
    unshaped_percent = 100;
    hot_percent      = 50;
    prefer_pairs     = 1'b1;
    mode             = MODE_RANDOM;
    run_cycles(1500);
    drain();

    if (forwards == 0) fail("no successor was forwarded from an append FIFO");
    if (shaped_full_cycles == 0) fail("shaped append FIFO never filled");
    if (unshaped_full_cycles == 0) fail("unshaped append FIFO never filled");
    if (appends_to_loading == 0) fail("no append reached a loading queue");

    $display(
        "coverage: meets=%0d forwards=%0d shaped_full=%0d unshaped_full=%0d loading_appends=%0d",
        meets, forwards, shaped_full_cycles, unshaped_full_cycles, appends_to_loading);
    $display("frames appended=%0d popped=%0d cycles=%0d", appended, popped, cycle);
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
