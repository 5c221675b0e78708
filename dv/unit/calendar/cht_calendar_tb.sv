// =============================================================================
// cht_calendar_tb.sv : unit testbench of the eligibility calendar
// =============================================================================

module cht_calendar_tb;
  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int SLOTS = shaper_queues(CFG);
  localparam int LOOKAHEAD = CFG.lookahead_cycles;
  localparam int GROUPS = calendar_groups(CFG);
  localparam int IDS = 1 << DESC_W;
  localparam int DRAIN = 200000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  time_t                            now;
  time_t               [GROUPS-1:0] lookahead;
  logic                             update_valid;
  cht_cal_update_t                  update;
  logic                             pop_valid;
  logic                             pop_ready;
  cht_cal_pop_t                     pop;
  logic                             release_valid;
  logic                             release_ready;
  cht_release_t                     release_entry;
  logic                             check_req_valid;
  logic                             check_req_ready;
  cht_head_check_req_t              check_req;
  logic                             check_rsp_valid;
  cht_head_check_rsp_t              check_rsp;

  cht_calendar #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .lookahead      (lookahead),
      .update_valid   (update_valid),
      .update         (update),
      .pop_valid      (pop_valid),
      .pop_ready      (pop_ready),
      .pop            (pop),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_entry  (release_entry),
      .check_req_valid(check_req_valid),
      .check_req_ready(check_req_ready),
      .check_req      (check_req),
      .check_rsp_valid(check_rsp_valid),
      .check_rsp      (check_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  typedef struct {
    int     traffic_cycles;
    int     arrival_permille;
    int     queue_count;           // queues drawn from, spread over all slots
    int     offset_min;            // key relative to local time at arrival
    int     offset_max;
    int     first_key;             // lower bound of the first key of a queue, from local time
    int     quantum;               // keys rounded up to a multiple, 1 for none
    int     check_permille;        // frames marked for a head check
    int     pass_permille;         // check answers that pass
    int     hold_min;              // hold moves the check time by this much
    int     hold_max;
    int     granule;               // granule exponent of the meters, -1 for hold_min to hold_max
    int     meter_count;           // meters drawn from, so that slots share them
    int     deadline_min;          // deadline relative to the key
    int     deadline_max;
    bit     deadline_from_now;     // deadline relative to local time at arrival
    int     answer_max;            // check answer delay, 1 to this
    int     update_max;            // pop answer delay, 1 to this
    int     burst;                 // frames per arrival, one queue
    bit     check_first;           // only the first frame of an idle queue is checked
    bit     hold_first;            // the first check of a head holds, later ones pass
    int     pop_stall_permille;
    int     release_permille;      // cycles with release_ready
    int     release_block;         // release_ready low in every third block of this many cycles
    bit     fill_staging;          // the staging set must fill up
    int     check_ready_permille;
    int     check_block;           // check_req_ready low in every other block of this many cycles
    bit     pop_turns;             // pops of other heads keep every other cycle beside held heads
    bit     mates_bound;           // one queue, every pop against the queue-mate bound
    int     prescale;
    longint start_time;
    bit     fill_all;              // every slot valid at once
    int     min_uncontested;       // heads the latency check must see
    int     min_caught_up;         // checks dated at local time after a lagging key
    int     min_late_passes;       // passes followed by a drop at the deadline
    int     min_turned;            // offered pops turned into drops
    int     min_key_expiries;      // drops with the key still before the deadline
    int     min_wrapped;           // checks dated across the wrap of local time
  } knobs_t;

  knobs_t knobs;
  string  test_name;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The testbench plays the queue manager and the meter. Times are kept
  // unwrapped in 64 bits and cut to 32 bits at the ports.

  typedef struct {
    int        serial;
    int        sq;
    cht_head_t head;
    longint    key;
    longint    deadline;
    bit        checked;
    int        check_count;
    longint    first_check;      // time of the first check, -1 before it
    longint    last_check;
    longint    ready_cycle;      // slot state holds the latest update or answer
    longint    update_cycle;
    longint    pop_offer_cycle;
    longint    pop_cycle;
  } frame_t;

  typedef enum int {
    SLOT_EMPTY,
    SLOT_WAITING,
    SLOT_CHECKING,
    SLOT_POPPED
  } slot_state_e;

  typedef struct {
    frame_t frame;
    longint accept_cycle;
    bit     reached;
  } staged_t;

  typedef struct {
    int     sq;
    longint due_cycle;
  } answer_t;

  typedef struct {
    int     sq;
    longint due_cycle;
    bit     pass;
    longint next_key;
  } verdict_t;

  frame_t      backlog            [SLOTS] [$];
  frame_t      head               [SLOTS];
  slot_state_e slot_state         [SLOTS];
  bit          passed             [SLOTS];
  longint      last_key           [SLOTS];
  int          last_serial        [SLOTS];
  bit          insert_queued      [SLOTS];

  staged_t     staging            [    $];
  answer_t     answers            [    $];
  verdict_t    verdicts           [    $];
  int          inserts            [    $];
  int          free_ids           [    $];
  int          queue_map          [    $];

  longint      cycle;
  longint      now_wide;
  longint      last_now_wide;
  int unsigned checks;
  int          serial_count;
  int          generated;
  int          released;
  int          dropped;
  int          holds;
  int          passes;
  int          occupied;
  int          occupied_peak;
  int          staging_peak;

  bit          expect_valid;
  int          expect_index;
  bit          locked;
  int          locked_serial;
  bit          last_pop_taken;
  longint      pop_offer          [SLOTS];
  longint      check_offered      [SLOTS];
  bit          kept_offered       [SLOTS];
  longint      meter_granule      [int];

  // Held-head outcomes
  int          caught_up;
  int          late_passes;
  int          turned;
  int          key_expiries;
  int          wrapped;
  int          check_limit_heads;

  // Per-cycle activity, -1 when idle and -2 when two slots met
  int          pop_seen           [   ];
  int          check_seen         [   ];
  int          release_seen       [   ];
  bit          ready_seen         [   ];
  bit          full_seen          [   ];

  // Latency from the first cycle that reaches the key to the release
  int          histogram          [ 0:16];
  int          latency_max;
  int          on_time;
  int          uncontested;
  int          uncontested_max;
  int          offers_bypass;
  int          overtakes_held;
  int          offers_scanned;
  int          staged_early;
  int          staged_late;
  int          popped_ahead_least;
  int          pop_turn_heads;
  int          check_low_run;
  int          blocked_pops;
  int          mates_heads;
  int          mates_checked;
  int          mates_dropped;
  bit          pop_taken_seen     [   ];

  function automatic void fail(input string message);
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, message, cycle);
    $fatal(1, "cht_calendar_tb: %s", message);
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic longint time_at(input longint at_cycle);
    return knobs.start_time + at_cycle / knobs.prescale;
  endfunction

  // First cycle in which local time has reached the given time
  function automatic longint cycle_reaching(input longint when);
    if (when <= knobs.start_time) begin
      return 0;
    end
    return (when - knobs.start_time) * knobs.prescale;
  endfunction

  function automatic int draw(input int low, input int high);
    if (high <= low) begin
      return low;
    end
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int permille);
    return int'($urandom_range(999)) < permille;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function automatic void new_frame(input int sq);
    frame_t frame;
    longint key;
    int     slot_index;

    if (free_ids.size() == 0) begin
      return;
    end
    slot_index = int'($urandom_range(free_ids.size() - 1));

    key = now_wide + longint'(draw(knobs.offset_min, knobs.offset_max));
    if (knobs.quantum > 1) begin
      key = ((key + knobs.quantum - 1) / knobs.quantum) * knobs.quantum;
    end
    if (key < last_key[sq]) begin
      key = last_key[sq];
    end
    last_key[sq] = key;

    frame.serial = serial_count++;
    frame.sq = sq;
    frame.key = key;
    frame.checked            = knobs.check_first
                             ? (slot_state[sq] == SLOT_EMPTY && backlog[sq].size() == 0)
                             : chance(knobs.check_permille);
    frame.check_count = 0;
    frame.first_check = -1;
    frame.last_check = -1;
    frame.deadline = (knobs.deadline_from_now ? now_wide : key) +
        longint'(draw(knobs.deadline_min, knobs.deadline_max));
    frame.head.id = desc_id_t'(free_ids[slot_index]);
    frame.head.key = time_t'(key);
    frame.head.length = len_t'($urandom_range(64, 1522));
    frame.head.traffic_class = tc_t'($urandom);
    frame.head.marked = 1'($urandom);
    frame.head.tag_present = 1'($urandom);
    frame.head.check = frame.checked;
    frame.head.meter = meter_t'($urandom_range(knobs.meter_count - 1));
    frame.head.deadline = time_t'(frame.deadline);
    frame.update_cycle = -1;
    frame.pop_offer_cycle = -1;
    frame.pop_cycle = -1;
    free_ids.delete(slot_index);

    backlog[sq].push_back(frame);
    generated++;

    if (slot_state[sq] == SLOT_EMPTY && !insert_queued[sq]) begin
      insert_queued[sq] = 1'b1;
      inserts.push_back(sq);
    end
  endfunction

  function automatic void take_head(input int sq);
    head[sq]              = backlog[sq].pop_front();
    head[sq].update_cycle = cycle;
    head[sq].ready_cycle  = cycle + 2;
    slot_state[sq]        = SLOT_WAITING;
    passed[sq]            = 1'b0;
  endfunction

  function automatic cht_cal_update_t head_update(input int sq);
    cht_cal_update_t value;
    value.sq   = sq_t'(sq);
    value.set  = 1'b1;
    value.head = head[sq].head;
    return value;
  endfunction

  // Pop answers go first, inserts take the free cycles
  function automatic void drive_update();
    cht_cal_update_t value;
    int              pick;

    value = '0;
    pick  = -1;
    for (int index = 0; index < answers.size(); index++) begin
      if (answers[index].due_cycle <= cycle && (pick < 0 ||
          answers[index].due_cycle < answers[pick].due_cycle)) begin
        pick = index;
      end
    end

    if (pick >= 0) begin
      int sq;
      sq = answers[pick].sq;
      answers.delete(pick);
      if (backlog[sq].size() != 0) begin
        take_head(sq);
        value = head_update(sq);
      end else begin
        slot_state[sq] = SLOT_EMPTY;
        value.sq       = sq_t'(sq);
        value.set      = 1'b0;
        value.head     = cht_head_t'($urandom);
      end
      update_valid <= 1'b1;
      update       <= value;
    end else if (inserts.size() != 0) begin
      int sq;
      sq = inserts.pop_front();
      insert_queued[sq] = 1'b0;
      take_head(sq);
      update_valid <= 1'b1;
      update       <= head_update(sq);
    end else begin
      update_valid <= 1'b0;
      update       <= cht_cal_update_t'($urandom);
    end
  endfunction

  function automatic void drive_verdict();
    cht_head_check_rsp_t value;
    int                  pick;

    pick = -1;
    for (int index = 0; index < verdicts.size(); index++) begin
      if (verdicts[index].due_cycle <= cycle && (pick < 0 ||
          verdicts[index].due_cycle < verdicts[pick].due_cycle)) begin
        pick = index;
      end
    end

    if (pick < 0) begin
      check_rsp_valid <= 1'b0;
      check_rsp       <= cht_head_check_rsp_t'($urandom);
      return;
    end

    value.sq       = sq_t'(verdicts[pick].sq);
    value.pass     = verdicts[pick].pass;
    value.next_key = time_t'(verdicts[pick].next_key);

    if (verdicts[pick].pass) begin
      passed[verdicts[pick].sq] = 1'b1;
      passes++;
    end else begin
      head[verdicts[pick].sq].key      = verdicts[pick].next_key;
      head[verdicts[pick].sq].head.key = time_t'(verdicts[pick].next_key);
      holds++;
    end
    slot_state[verdicts[pick].sq] = SLOT_WAITING;
    head[verdicts[pick].sq].ready_cycle = cycle + 2;
    verdicts.delete(pick);

    check_rsp_valid <= 1'b1;
    check_rsp       <= value;
  endfunction

  // ===========================================================================
  // Port checks
  // ===========================================================================

  function automatic void check_head(input cht_head_t seen, input frame_t frame, input string port);
    check(seen == frame.head, $sformatf(
          "%s record of sq %0d is %p, expected %p", port, frame.sq, seen, frame.head));
  endfunction

  // Queue-mate bound: the pop of a head comes by
  // max(Y + 2, A(K) + 8) + 64 n + 8, one cycle before the update of its successor
  function automatic void check_mates(input frame_t frame, input bit drop);
    longint start;
    longint limit;
    start = cycle_reaching(frame.key) - LOOKAHEAD + 8;
    if (start < frame.update_cycle + 2) begin
      start = frame.update_cycle + 2;
    end
    limit = start + 64 * longint'(frame.check_count) + 8;
    if (drop) begin
      longint expiry;
      expiry = cycle_reaching(frame.deadline) + 64;
      if (expiry < start) begin
        expiry = start;
      end
      if (expiry + 8 < limit) begin
        limit = expiry + 8;
      end
    end
    check(cycle <= limit, $sformatf(
          "pop of sq %0d in cycle %0d after the queue-mate bound %0d (update %0d, key %0d, %0d checks)",
          frame.sq,
          cycle,
          limit,
          frame.update_cycle,
          frame.key,
          frame.check_count
          ));
    mates_heads++;
    mates_checked += int'(frame.check_count != 0);
    mates_dropped += int'(drop);
  endfunction

  function automatic void observe_pop();
    int     sq;
    frame_t frame;

    if (!pop_valid) begin
      return;
    end
    sq = int'(pop.sq);
    check(sq < SLOTS, "pop of a slot out of range");
    check(slot_state[sq] == SLOT_WAITING, $sformatf(
          "pop of sq %0d in state %s", sq, slot_state[sq].name()));
    frame = head[sq];
    check_head(pop.head, frame, "pop");
    check(frame.key <= time_at(cycle + LOOKAHEAD), $sformatf(
          "pop of sq %0d before its key entered the look-ahead", sq));
    if (pop_offer[sq] < 0) begin
      pop_offer[sq] = cycle;
    end

    // A checked head is dropped exactly when its key, or local time of the
    // cycle before, has reached its deadline, in every cycle of the offer
    if (frame.checked) begin
      bit expired;
      expired = last_now_wide >= frame.deadline || frame.key >= frame.deadline;
      check(pop.drop == expired, $sformatf(
            "pop of sq %0d with drop %0b, key %0d, local time %0d and %0d before, deadline %0d",
            sq,
            pop.drop,
            frame.key,
            now_wide,
            last_now_wide,
            frame.deadline
            ));
      if (!pop.drop) begin
        kept_offered[sq] = 1'b1;
      end else if (kept_offered[sq]) begin
        kept_offered[sq] = 1'b0;
        turned++;
      end
    end else begin
      check(!pop.drop, $sformatf("drop of unchecked head, sq %0d", sq));
    end
    if (!pop_ready) begin
      return;
    end
    kept_offered[sq] = 1'b0;

    // At most one check per granule left before the deadline
    if (frame.checked && knobs.granule >= 0 && frame.first_check >= 0) begin
      longint limit;
      limit = ((frame.deadline - 1) >> knobs.granule) - (frame.first_check >> knobs.granule) + 1;
      check(longint'(frame.check_count) <= limit, $sformatf(
            "sq %0d checked %0d times, more than the %0d granules before its deadline",
            sq,
            frame.check_count,
            limit
            ));
      check_limit_heads++;
    end

    frame.pop_offer_cycle = pop_offer[sq];
    frame.pop_cycle       = cycle;
    if (knobs.mates_bound) begin
      check_mates(frame, pop.drop);
    end
    check_offer(frame);
    pop_offer[sq]  = -1;
    slot_state[sq] = SLOT_POPPED;
    answers.push_back('{sq: sq, due_cycle: cycle + longint'(draw(1, knobs.update_max))});

    if (pop.drop) begin
      late_passes += int'(passed[sq]);
      key_expiries += int'(frame.key < frame.deadline);
      free_ids.push_back(int'(frame.head.id));
      dropped++;
    end else begin
      staged_t entry;
      check(!frame.checked || passed[sq], $sformatf("pop of sq %0d without a pass", sq));
      check(staging.size() < CFG.staging_entries, "pop into a full staging set");
      entry.frame        = frame;
      entry.accept_cycle = cycle;
      entry.reached      = 1'b0;
      staging.push_back(entry);
    end
  endfunction

  // Check time against the routing window: the later of the key and local
  // time in a cycle from two after the key was set to one before the offer
  function automatic void observe_check();
    int       sq;
    longint   key;
    longint   seen;
    longint   earliest;
    longint   latest;
    bit       allowed;
    verdict_t verdict;

    if (!check_req_valid) begin
      return;
    end
    sq = int'(check_req.sq);
    check(sq < SLOTS, "check of a slot out of range");
    if (slot_state[sq] == SLOT_WAITING && check_offered[sq] < 0) begin
      check_offered[sq] = cycle;
    end
    if (!check_req_ready) begin
      return;
    end

    check(slot_state[sq] == SLOT_WAITING, $sformatf(
          "check of sq %0d in state %s", sq, slot_state[sq].name()));
    check(head[sq].checked && !passed[sq], $sformatf("check of sq %0d not due one", sq));
    check(check_req.meter == head[sq].head.meter && check_req.length == head[sq].head.length,
          $sformatf("check request of sq %0d is %p", sq, check_req));
    check(head[sq].key <= time_at(cycle + LOOKAHEAD), $sformatf(
          "check of sq %0d before its key entered the look-ahead", sq));

    key      = head[sq].key;
    seen     = now_wide + longint'(signed'(check_req.key - time_t'(now_wide)));
    earliest = time_at(head[sq].ready_cycle);
    latest   = time_at(check_offered[sq] - 1);
    if (key >= latest) begin
      allowed = (seen == key);
    end else begin
      allowed = (seen == key && key >= earliest) || (seen > key && seen >= earliest
                && seen <= latest);
    end
    check(allowed, $sformatf(
          "check of sq %0d dated %0d, key %0d, local time %0d to %0d in its routing window",
          sq,
          seen,
          key,
          earliest,
          latest
          ));
    check(seen < head[sq].deadline, $sformatf(
          "check of sq %0d dated %0d at or after its deadline %0d", sq, seen, head[sq].deadline));
    if (head[sq].last_check >= 0) begin
      check(seen > head[sq].last_check, $sformatf(
            "check of sq %0d dated %0d, not after its last check %0d", sq, seen, head[sq].last_check
            ));
      if (knobs.granule >= 0) begin
        check((seen >> knobs.granule) > (head[sq].last_check >> knobs.granule), $sformatf(
              "check of sq %0d dated %0d in the granule of its last check %0d",
              sq,
              seen,
              head[sq].last_check
              ));
      end
    end
    caught_up += int'(seen > key);
    wrapped += int'(((seen ^ key) >> 32) != 0 || ((seen ^ head[sq].deadline) >> 32) != 0);
    if (head[sq].first_check < 0) begin
      head[sq].first_check = seen;
    end
    head[sq].last_check = seen;
    check_offered[sq] = -1;
    slot_state[sq] = SLOT_CHECKING;

    // Meter: a check dated at or before its meter's last granule counts there
    verdict.sq = sq;
    verdict.due_cycle = cycle + longint'(draw(1, knobs.answer_max));
    verdict.pass = knobs.hold_first ? (head[sq].check_count != 0) : chance(knobs.pass_permille);
    head[sq].check_count++;
    if (knobs.granule >= 0) begin
      longint granule;
      int     meter;
      meter   = int'(check_req.meter);
      granule = seen >> knobs.granule;
      if (meter_granule.exists(meter) && meter_granule[meter] > granule) begin
        granule = meter_granule[meter];
      end
      meter_granule[meter] = granule;
      verdict.next_key = (granule + 1) << knobs.granule;
    end else begin
      verdict.next_key = seen + longint'(draw(knobs.hold_min, knobs.hold_max));
    end
    verdicts.push_back(verdict);
  endfunction

  // Release port against the staging rule, every cycle
  function automatic void observe_release();
    check(release_valid == expect_valid, $sformatf(
          "release_valid %0b, expected %0b", release_valid, expect_valid));
    if (!expect_valid) begin
      return;
    end
    begin
      frame_t frame;
      frame = staging[expect_index].frame;
      check(int'(release_entry.sq) == frame.sq, $sformatf(
            "release of sq %0d, expected sq %0d", release_entry.sq, frame.sq));
      check_head(release_entry.head, frame, "release");
      check(now_wide >= frame.key, "release before its key");
      if (!release_ready) begin
        return;
      end
      check(frame.serial > last_serial[frame.sq], $sformatf("sq %0d released out of order", frame.sq
            ));
      last_serial[frame.sq] = frame.serial;
      record_latency(frame);
      free_ids.push_back(int'(frame.head.id));
      staging.delete(expect_index);
      released++;
    end
  endfunction

  // ===========================================================================
  // Latency
  // ===========================================================================

  // No other slot offered a pop or a check between the two cycles, and the
  // staging set had room
  function automatic bit quiet(input longint first, input longint last, input int sq);
    for (longint index = first; index <= last; index++) begin
      if (full_seen[index] || (pop_seen[index] != -1 && pop_seen[index] != sq) ||
          (check_seen[index] != -1 && check_seen[index] != sq)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Pop offered 3 to 5 cycles after the slot became due, through the bypass in
  // the cycle after the update, or by a scan within 8 cycles of the look-ahead
  // reaching the key. It is early when a group pick of its group is under way.
  function automatic void check_offer(input frame_t frame);
    longint ahead;
    longint offer;

    if (frame.checked || !quiet(frame.update_cycle, frame.pop_offer_cycle, frame.sq)) begin
      return;
    end
    ahead = cycle_reaching(frame.key) - LOOKAHEAD;
    offer = frame.pop_offer_cycle;
    if (ahead <= frame.update_cycle + 1) begin
      check(offer >= frame.update_cycle + 5 && offer <= frame.update_cycle + 7, $sformatf(
            "bypass pop of sq %0d offered %0d cycles after its update",
            frame.sq,
            offer - frame.update_cycle
            ));
      offers_bypass++;
    end else begin
      check(offer >= ahead + 4 && offer <= ahead + 13, $sformatf(
            "scanned pop of sq %0d offered %0d cycles after the look-ahead", frame.sq, offer - ahead
            ));
      offers_scanned++;
    end
  endfunction

  function automatic void record_latency(input frame_t frame);
    longint reach;
    longint latency;
    bit     alone;

    reach = cycle_reaching(frame.key);
    if (frame.update_cycle > reach - LOOKAHEAD) begin
      return;
    end
    latency = cycle - reach;
    on_time++;

    // From reach - 48 until the pop, a pop is presented whenever the staging
    // set has room, and from the later of pop and key until the release, a
    // release is presented in every cycle
    if (!frame.checked && knobs.check_permille == 0 && !knobs.check_first) begin
      longint first;
      first = reach - 48;
      if (first < frame.update_cycle + 2) begin
        first = frame.update_cycle + 2;
      end
      for (longint index = first; index < frame.pop_cycle; index++) begin
        check(pop_seen[index] != -1 || full_seen[index], $sformatf(
              "no pop presented in cycle %0d while sq %0d waited for its pop (update %0d, offer %0d, pop %0d, reach %0d)",
              index,
              frame.sq,
              frame.update_cycle,
              frame.pop_offer_cycle,
              frame.pop_cycle,
              reach
              ));
      end
    end else if (!frame.checked && knobs.pop_turns) begin
      // Held heads take even cycles only, so with held heads waiting a pop
      // is still presented in one of every two cycles
      longint first;
      first = reach - 48;
      if (first < frame.update_cycle + 3) begin
        first = frame.update_cycle + 3;
      end
      for (longint index = first; index < frame.pop_cycle; index++) begin
        check(pop_seen[index] != -1 || pop_seen[index-1] != -1 || full_seen[index], $sformatf(
              "no pop presented in cycles %0d and %0d while sq %0d waited for its pop (update %0d, pop %0d, reach %0d)",
              index - 1,
              index,
              frame.sq,
              frame.update_cycle,
              frame.pop_cycle,
              reach
              ));
      end
      pop_turn_heads++;
    end
    if (!frame.checked && (knobs.check_permille == 0 && !knobs.check_first || knobs.pop_turns)) begin
      if (frame.pop_cycle < reach) begin
        staged_early++;
      end else begin
        int popped_ahead;
        popped_ahead = 0;
        for (longint index = reach - 48; index < reach; index++) begin
          popped_ahead += int'(pop_taken_seen[index]);
        end
        staged_late++;
        if (popped_ahead < popped_ahead_least) begin
          popped_ahead_least = popped_ahead;
        end
      end
    end
    for (
        longint index = (frame.pop_cycle > reach ? frame.pop_cycle : reach) + 1;
        index <= cycle;
        index++
    ) begin
      check(release_seen[index] != -1, $sformatf(
            "no release presented in cycle %0d while sq %0d waited for its release", index, frame.sq
            ));
    end

    histogram[latency>16?16 : int'(latency)]++;
    if (int'(latency) > latency_max) begin
      latency_max = int'(latency);
    end

    alone = !frame.checked
         && frame.pop_cycle - frame.pop_offer_cycle <= 2
         && ready_seen[reach+1]
         && (release_seen[reach+1] == -1 || release_seen[reach+1] == frame.sq)
         && quiet(frame.update_cycle, cycle, frame.sq);
    if (alone) begin
      uncontested++;
      if (int'(latency) > uncontested_max) begin
        uncontested_max = int'(latency);
      end
      check(latency == 1, $sformatf(
            "uncontested sq %0d released %0d cycles after its key", frame.sq, latency));
    end
  endfunction

  function automatic void log_activity();
    pop_seen[cycle]       = pop_valid ? int'(pop.sq) : -1;
    pop_taken_seen[cycle] = pop_valid && pop_ready;
    check_seen[cycle]     = check_req_valid ? int'(check_req.sq) : -1;
    release_seen[cycle]   = release_valid ? int'(release_entry.sq) : -1;
    ready_seen[cycle]     = release_ready;
    full_seen[cycle]      = staging.size() >= CFG.staging_entries;

    // Pops taken while the check path has been stopped for a while
    check_low_run         = check_req_ready ? 0 : check_low_run + 1;
    if (pop_valid && pop_ready && !pop.head.check && check_low_run >= 64) begin
      blocked_pops++;
    end
  endfunction

  // ===========================================================================
  // Staging rule for the next cycle
  // ===========================================================================

  function automatic void predict_release();
    for (int index = 0; index < staging.size(); index++) begin
      if (now_wide >= staging[index].frame.key) begin
        staging[index].reached = 1'b1;
      end
    end

    expect_valid = 1'b0;
    expect_index = -1;
    if (locked) begin
      for (int index = 0; index < staging.size(); index++) begin
        if (staging[index].frame.serial == locked_serial) begin
          expect_valid = 1'b1;
          expect_index = index;
        end
      end
      check(expect_valid, "locked release entry vanished from the model");
      return;
    end

    for (int index = 0; index < staging.size() && !expect_valid; index++) begin
      bit blocked;
      blocked = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (staging[older].frame.sq == staging[index].frame.sq) begin
          blocked = 1'b1;
          if (staging[index].reached && !staging[older].reached) begin
            overtakes_held++;
          end
        end
      end
      if (staging[index].reached && !blocked) begin
        expect_valid = 1'b1;
        expect_index = index;
      end
    end
  endfunction

  // ===========================================================================
  // Test setup
  // ===========================================================================

  function automatic void set_knobs();
    knobs.traffic_cycles       = 20000;
    knobs.arrival_permille     = 200;
    knobs.queue_count          = SLOTS;
    knobs.offset_min           = -8;
    knobs.offset_max           = 300;
    knobs.first_key            = -64;
    knobs.quantum              = 1;
    knobs.check_permille       = 0;
    knobs.pass_permille        = 500;
    knobs.hold_min             = 1;
    knobs.hold_max             = 64;
    knobs.granule              = -1;
    knobs.meter_count          = 1 << METER_W;
    knobs.deadline_min         = 0;
    knobs.deadline_max         = 400;
    knobs.deadline_from_now    = 1'b0;
    knobs.answer_max           = 8;
    knobs.update_max           = 6;
    knobs.release_block        = 0;
    knobs.fill_staging         = 1'b0;
    knobs.burst                = 1;
    knobs.check_first          = 1'b0;
    knobs.hold_first           = 1'b0;
    knobs.pop_stall_permille   = 50;
    knobs.release_permille     = 950;
    knobs.check_ready_permille = 800;
    knobs.check_block          = 0;
    knobs.pop_turns            = 1'b0;
    knobs.mates_bound          = 1'b0;
    knobs.prescale             = 1;
    knobs.start_time           = longint'($urandom);
    knobs.fill_all             = 1'b0;
    knobs.min_uncontested      = 0;
    knobs.min_caught_up        = 0;
    knobs.min_late_passes      = 0;
    knobs.min_turned           = 0;
    knobs.min_key_expiries     = 0;
    knobs.min_wrapped          = 0;

    case (test_name)
      "random": begin
      end
      "wrap": begin
        knobs.start_time     = 64'h1_0000_0000 - 3000;
        knobs.offset_max     = 2000;
        knobs.traffic_cycles = 12000;
        knobs.check_permille = 200;
      end
      "coincident": begin
        knobs.quantum          = 48;
        knobs.offset_min       = 20;
        knobs.offset_max       = 200;
        knobs.arrival_permille = 250;
      end
      "full": begin
        knobs.fill_all         = 1'b1;
        knobs.arrival_permille = 100;
        knobs.offset_min       = 1200;
        knobs.offset_max       = 4000;
        knobs.traffic_cycles   = 6000;
      end
      "bypass": begin
        knobs.offset_min = -40;
        knobs.offset_max = LOOKAHEAD;
      end
      "backpressure": begin
        knobs.release_permille     = 300;
        knobs.pop_stall_permille   = 400;
        knobs.check_ready_permille = 300;
        knobs.check_permille       = 300;
        knobs.arrival_permille     = 150;
        knobs.offset_max           = 60;
      end
      "stall": begin
        knobs.release_block    = 400;
        knobs.arrival_permille = 250;
        knobs.offset_max       = 100;
        knobs.check_permille   = 200;
        knobs.fill_staging     = 1'b1;
      end
      "hold": begin
        knobs.check_permille   = 700;
        knobs.pass_permille    = 400;
        knobs.deadline_min     = -20;
        knobs.deadline_max     = 200;
        knobs.queue_count      = 64;
        knobs.arrival_permille = 100;
      end
      "latency": begin
        knobs.arrival_permille   = 8;
        knobs.traffic_cycles     = 40000;
        knobs.offset_min         = -4;
        knobs.offset_max         = 120;
        knobs.pop_stall_permille = 0;
        knobs.release_permille   = 1000;
        knobs.min_uncontested    = 50;
      end
      "order": begin
        knobs.check_first          = 1'b1;
        knobs.hold_first           = 1'b1;
        knobs.burst                = 3;
        knobs.quantum              = 16;
        knobs.offset_min           = 40;
        knobs.offset_max           = 200;
        knobs.hold_min             = 20;
        knobs.hold_max             = 30;
        knobs.deadline_min         = 1000;
        knobs.deadline_max         = 2000;
        knobs.answer_max           = 1;
        knobs.update_max           = 1;
        knobs.arrival_permille     = 30;
        knobs.pop_stall_permille   = 0;
        knobs.release_permille     = 1000;
        knobs.check_ready_permille = 1000;
      end
      "check_block": begin
        knobs.check_permille       = 500;
        knobs.pass_permille        = 100;
        knobs.hold_min             = 1;
        knobs.hold_max             = 16;
        knobs.deadline_min         = 2000;
        knobs.deadline_max         = 4000;
        knobs.offset_min           = 80;
        knobs.offset_max           = 300;
        knobs.arrival_permille     = 300;
        knobs.check_ready_permille = 1000;
        knobs.check_block          = 300;
        knobs.pop_stall_permille   = 0;
        knobs.release_permille     = 1000;
        knobs.pop_turns            = 1'b1;
      end
      "mates": begin
        knobs.queue_count          = 1;
        knobs.traffic_cycles       = 40000;
        knobs.arrival_permille     = 40;
        knobs.offset_min           = -200;
        knobs.offset_max           = 100;
        knobs.check_permille       = 500;
        knobs.pass_permille        = 300;
        knobs.hold_min             = 8;
        knobs.hold_max             = 64;
        knobs.deadline_min         = 0;
        knobs.deadline_max         = 600;
        knobs.update_max           = 1;
        knobs.pop_stall_permille   = 0;
        knobs.release_permille     = 1000;
        knobs.check_ready_permille = 1000;
        knobs.mates_bound          = 1'b1;
      end
      "granule_min": begin
        knobs.first_key         = -300;
        knobs.granule           = 0;
        knobs.meter_count       = 16;
        knobs.check_permille    = 600;
        knobs.pass_permille     = 150;
        knobs.offset_min        = -300;
        knobs.offset_max        = 100;
        knobs.deadline_from_now = 1'b1;
        knobs.deadline_min      = 50;
        knobs.deadline_max      = 400;
        knobs.answer_max        = 40;
        knobs.queue_count       = 64;
        knobs.min_caught_up     = 200;
        knobs.min_key_expiries  = 20;
      end
      "granule_trip": begin
        knobs.first_key         = -2000;
        knobs.granule           = 5;
        knobs.check_permille    = 600;
        knobs.pass_permille     = 150;
        knobs.offset_min        = -2000;
        knobs.offset_max        = 100;
        knobs.deadline_from_now = 1'b1;
        knobs.deadline_min      = 100;
        knobs.deadline_max      = 800;
        knobs.answer_max        = 56;
        knobs.queue_count       = 64;
        knobs.min_caught_up     = 200;
        knobs.min_key_expiries  = 20;
      end
      "late_pass": begin
        knobs.first_key          = -100;
        knobs.granule            = 4;
        knobs.check_permille     = 800;
        knobs.pass_permille      = 700;
        knobs.offset_min         = -100;
        knobs.offset_max         = 60;
        knobs.deadline_from_now  = 1'b1;
        knobs.deadline_min       = 20;
        knobs.deadline_max       = 120;
        knobs.answer_max         = 120;
        knobs.pop_stall_permille = 700;
        knobs.queue_count        = 64;
        knobs.min_late_passes    = 20;
        knobs.min_caught_up      = 200;
        knobs.min_turned         = 5;
      end
      "lag": begin
        knobs.first_key         = -400000;
        knobs.granule           = 3;
        knobs.check_permille    = 700;
        knobs.pass_permille     = 100;
        knobs.offset_min        = -400000;
        knobs.offset_max        = -100000;
        knobs.deadline_from_now = 1'b1;
        knobs.deadline_min      = 60;
        knobs.deadline_max      = 600;
        knobs.answer_max        = 30;
        knobs.queue_count       = 64;
        knobs.min_caught_up     = 200;
        knobs.min_key_expiries  = 20;
      end
      "hold_wrap": begin
        knobs.first_key         = -3000;
        knobs.start_time        = 64'h1_0000_0000 - 6000;
        knobs.traffic_cycles    = 12000;
        knobs.granule           = 2;
        knobs.check_permille    = 700;
        knobs.pass_permille     = 200;
        knobs.offset_min        = -3000;
        knobs.offset_max        = 100;
        knobs.deadline_from_now = 1'b1;
        knobs.deadline_min      = 40;
        knobs.deadline_max      = 500;
        knobs.answer_max        = 40;
        knobs.queue_count       = 64;
        knobs.min_caught_up     = 200;
        knobs.min_wrapped       = 20;
      end
      "prescale": begin
        knobs.prescale         = 3;
        knobs.arrival_permille = 100;
        knobs.offset_max       = 120;
        knobs.check_permille   = 200;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  // ===========================================================================
  // Main loop
  // ===========================================================================

  function automatic void drive_time();
    last_now_wide = now_wide;
    now_wide = time_at(cycle);
    now       <= time_t'(now_wide);
    lookahead <= {GROUPS{time_t'(time_at(cycle + LOOKAHEAD))}};
  endfunction

  function automatic void drive_readies();
    pop_ready <= !last_pop_taken && !chance(knobs.pop_stall_permille);
    release_ready <= chance(
        knobs.release_permille
    ) && (knobs.release_block == 0 || (cycle / knobs.release_block) % 3 != 2);
    check_req_ready <= chance(
        knobs.check_ready_permille
    ) && (knobs.check_block == 0 || (cycle / knobs.check_block) % 2 == 0);
  endfunction

  function automatic bit model_idle();
    if (staging.size() != 0 || answers.size() != 0 || verdicts.size() != 0 ||
        inserts.size() != 0) begin
      return 1'b0;
    end
    for (int sq = 0; sq < SLOTS; sq++) begin
      if (slot_state[sq] != SLOT_EMPTY || backlog[sq].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void count_occupied();
    occupied = 0;
    for (int sq = 0; sq < SLOTS; sq++) begin
      if (slot_state[sq] != SLOT_EMPTY) begin
        occupied++;
      end
    end
    if (occupied > occupied_peak) begin
      occupied_peak = occupied;
    end
    if (staging.size() > staging_peak) begin
      staging_peak = staging.size();
    end
  endfunction

  function automatic void report();
    string line;
    $display("calendar %s: %0d slots, %0d frames, %0d released, %0d dropped, %0d passes, %0d holds",
             test_name, SLOTS, generated, released, dropped, passes, holds);
    $display("calendar %s: peak occupied slots %0d, peak staged entries %0d", test_name,
             occupied_peak, staging_peak);
    line = "";
    for (int bin = 0; bin <= 16; bin++) begin
      line = {
        line,
        (bin == 16) ? $sformatf(
            " 16+:%0d", histogram[bin]
        ) : $sformatf(
            " %0d:%0d", bin, histogram[bin]
        )
      };
    end
    $display("calendar %s: release latency (cycles after key) of %0d on-time heads:%s", test_name,
             on_time, line);
    $display(
        "calendar %s: latency max %0d, within 6 cycles %0d of %0d", test_name, latency_max,
        on_time - histogram[7] - histogram[8] - histogram[9] - histogram[10] - histogram[11] - histogram[12] - histogram[13] - histogram[14] - histogram[15] - histogram[16],
        on_time);
    $display("calendar %s: uncontested heads %0d, latency max %0d", test_name, uncontested,
             uncontested_max);
    $display(
        "calendar %s: heads staged before their key %0d, after it %0d, fewest pops ahead of a late one %0d",
        test_name, staged_early, staged_late, staged_late == 0 ? 0 : popped_ahead_least);
    $display("calendar %s: uncontested pop offers timed, %0d bypass and %0d scanned", test_name,
             offers_bypass, offers_scanned);
    $display(
        "calendar %s: cycles in which a reached entry waited for an older one of its queue %0d",
        test_name, overtakes_held);
    $display("calendar %s: heads timed beside held heads %0d, pops with the check path stopped %0d",
             test_name, pop_turn_heads, blocked_pops);
    $display("calendar %s: queue-mate bound met by %0d heads, %0d of them checked, %0d dropped",
             test_name, mates_heads, mates_checked, mates_dropped);
    $display(
        "calendar %s: checks dated after their key %0d, across the wrap %0d, heads within the check limit %0d",
        test_name, caught_up, wrapped, check_limit_heads);
    $display(
        "calendar %s: drops after a pass %0d, offered pops turned to drops %0d, drops with the key before the deadline %0d",
        test_name, late_passes, turned, key_expiries);
  endfunction

  int unsigned seed;
  int          queue_stride;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    set_knobs();

    checks             = 0;
    serial_count       = 0;
    generated          = 0;
    released           = 0;
    dropped            = 0;
    holds              = 0;
    passes             = 0;
    occupied_peak      = 0;
    staging_peak       = 0;
    latency_max        = 0;
    on_time            = 0;
    uncontested        = 0;
    uncontested_max    = 0;
    pop_turn_heads     = 0;
    check_low_run      = 0;
    blocked_pops       = 0;
    mates_heads        = 0;
    mates_checked      = 0;
    mates_dropped      = 0;
    offers_bypass      = 0;
    overtakes_held     = 0;
    offers_scanned     = 0;
    staged_early       = 0;
    staged_late        = 0;
    popped_ahead_least = 1000;
    locked             = 1'b0;
    last_pop_taken     = 1'b0;
    expect_valid       = 1'b0;
    expect_index       = -1;
    for (int bin = 0; bin <= 16; bin++) begin
      histogram[bin] = 0;
    end
    for (int id = 0; id < IDS; id++) begin
      free_ids.push_back(id);
    end
    for (int sq = 0; sq < SLOTS; sq++) begin
      slot_state[sq]    = SLOT_EMPTY;
      passed[sq]        = 1'b0;
      last_key[sq]      = knobs.start_time + longint'(knobs.first_key);
      last_serial[sq]   = -1;
      insert_queued[sq] = 1'b0;
      pop_offer[sq]     = -1;
    end
    caught_up         = 0;
    late_passes       = 0;
    turned            = 0;
    key_expiries      = 0;
    wrapped           = 0;
    check_limit_heads = 0;
    for (int sq = 0; sq < SLOTS; sq++) begin
      check_offered[sq] = -1;
      kept_offered[sq]  = 1'b0;
    end
    queue_stride = SLOTS / knobs.queue_count;
    for (int index = 0; index < knobs.queue_count; index++) begin
      queue_map.push_back(index * queue_stride + int'($urandom_range(queue_stride - 1)));
    end

    pop_seen        = new[knobs.traffic_cycles + DRAIN + 8];
    check_seen      = new[knobs.traffic_cycles + DRAIN + 8];
    release_seen    = new[knobs.traffic_cycles + DRAIN + 8];
    ready_seen      = new[knobs.traffic_cycles + DRAIN + 8];
    full_seen       = new[knobs.traffic_cycles + DRAIN + 8];
    pop_taken_seen  = new[knobs.traffic_cycles + DRAIN + 8];

    // Reset from random state
    rst_n           = 1'b0;
    update_valid    = 1'b0;
    update          = cht_cal_update_t'($urandom);
    check_rsp_valid = 1'b0;
    check_rsp       = cht_head_check_rsp_t'($urandom);
    pop_ready       = 1'b0;
    release_ready   = 1'b0;
    check_req_ready = 1'b0;
    cycle           = 0;
    now_wide        = knobs.start_time;
    last_now_wide   = knobs.start_time;
    now             = time_t'(knobs.start_time);
    lookahead       = {GROUPS{time_t'(time_at(LOOKAHEAD))}};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (knobs.fill_all) begin
      for (int sq = 0; sq < SLOTS; sq++) begin
        new_frame(sq);
      end
    end

    forever begin
      drive_time();
      drive_readies();
      drive_update();
      drive_verdict();
      @(posedge clk);

      // Cycle just ended
      log_activity();
      observe_release();
      if (release_valid && !release_ready) begin
        locked        = 1'b1;
        locked_serial = staging[expect_index].frame.serial;
      end else begin
        locked = 1'b0;
      end
      observe_check();
      last_pop_taken = pop_valid && pop_ready;
      observe_pop();
      predict_release();
      count_occupied();

      // Next cycle's traffic
      cycle++;
      if (cycle < longint'(knobs.traffic_cycles) && chance(knobs.arrival_permille)) begin
        int sq;
        sq = queue_map[$urandom_range(queue_map.size()-1)];
        for (int frame = 0; frame < knobs.burst; frame++) begin
          new_frame(sq);
        end
      end

      if (cycle >= longint'(knobs.traffic_cycles) && model_idle()) begin
        break;
      end
      if (cycle >= longint'(knobs.traffic_cycles + DRAIN)) begin
        fail("watchdog: the calendar did not drain");
      end
    end

    // Final accounting
    check(released + dropped == generated, $sformatf(
          "%0d frames generated, %0d released, %0d dropped", generated, released, dropped));
    check(free_ids.size() == IDS, "descriptor ids lost");
    if (knobs.fill_all) begin
      check(occupied_peak == SLOTS, $sformatf(
            "only %0d of %0d slots were valid at once", occupied_peak, SLOTS));
    end
    if (knobs.fill_staging) begin
      check(staging_peak == CFG.staging_entries, $sformatf(
            "staging set filled to %0d entries only", staging_peak));
    end
    check(
        uncontested >= knobs.min_uncontested && offers_bypass >= knobs.min_uncontested / 5
          && offers_scanned >= knobs.min_uncontested,
        $sformatf(
        "only %0d uncontested heads, %0d bypass and %0d scanned offers measured",
        uncontested,
        offers_bypass,
        offers_scanned
        ));
    if (knobs.mates_bound) begin
      check(mates_checked >= 100 && mates_dropped >= 20, $sformatf(
            "queue-mate bound met by %0d checked and %0d dropped heads only",
            mates_checked,
            mates_dropped
            ));
    end
    if (knobs.pop_turns) begin
      check(pop_turn_heads >= 100 && blocked_pops >= 100, $sformatf(
            "only %0d heads timed beside held heads and %0d pops with the check path stopped",
            pop_turn_heads,
            blocked_pops
            ));
    end
    check(
        caught_up >= knobs.min_caught_up && late_passes >= knobs.min_late_passes
          && turned >= knobs.min_turned && key_expiries >= knobs.min_key_expiries
          && wrapped >= knobs.min_wrapped,
        $sformatf(
        "held heads seen: %0d caught up, %0d late passes, %0d turned, %0d key expiries, %0d wrapped",
        caught_up,
        late_passes,
        turned,
        key_expiries,
        wrapped
        ));
    repeat (4) @(posedge clk);
    check(!pop_valid && !release_valid && !check_req_valid, "outputs busy after drain");

    report();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
