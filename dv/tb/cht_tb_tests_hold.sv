// =============================================================================
// cht_tb_tests_hold.sv : held heads beside line-rate releases
// =============================================================================

class cht_tb_tests_hold extends cht_tb_tests_meter;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Stream plan
  // ===========================================================================
  // Conforming shaped streams use latency classes 0 to 2 only. Every hold
  // stream has latency class 3, one egress and one ingress port, so it is
  // alone in its shaper queue and its releases are told apart by the queue.

  localparam int CONFORMING_STREAMS = 12;
  localparam int METERED_STREAMS = 4;
  localparam int UNSHAPED_FIRST = 16;
  localparam int UNSHAPED_COUNT = 4;
  localparam int HOLD_FIRST = 256;
  localparam int HOLD_CLASS = 3;

  // Granules of 256 ticks and one frame per 32 granules. Each hold stream is
  // offered one frame per 4,096 ticks on average, twice its profile, so its
  // queue keeps a held head and every head is released before its deadline.
  localparam int HOLD_SHIFT = 8;
  localparam int HOLD_GAP = 4096;
  localparam int HOLD_LIMIT = 1 << 18;

  localparam int CONFORMING_LEAD = 256;
  localparam int LAG_BOUND = 64;
  localparam int ENTRY_BOUND = 6;
  localparam int CHECK_WAIT_BOUND = 56;
  localparam int CHECK_READY_LOW_BOUND = 24;

  int unsigned hold_ingress;
  int unsigned hold_streams;
  bit          programs_with_streams;

  function int unsigned hold_stream(int unsigned egress, int unsigned ingress);
    return HOLD_FIRST + egress * hold_ingress + ingress;
  endfunction

  function void plan_streams();
    stream_cfg.delete();
    programs.delete();
    stream_meter.delete();
    hold_ingress          = 3 * P / 4;
    hold_streams          = P * hold_ingress;
    programs_with_streams = 1;

    for (int s = 0; s < CONFORMING_STREAMS; s++) begin
      stream_cfg[s] = stream_plain(1, s % 3);
      if (s < METERED_STREAMS) begin
        int unsigned meter = hold_streams + s;
        stream_cfg[s].meter_valid = 1;
        stream_cfg[s].meter       = meter;
        stream_meter[s]           = meter;
        programs[meter]           = program_srts(0, 6, 64'd1 << 30);
      end
    end
    for (int s = 0; s < UNSHAPED_COUNT; s++) stream_cfg[UNSHAPED_FIRST+s] = stream_plain(0, 0);

    for (int egress = 0; egress < P; egress++) begin
      for (int ingress = 0; ingress < hold_ingress; ingress++) begin
        int unsigned stream = hold_stream(egress, ingress);
        int unsigned meter = stream - HOLD_FIRST;
        stream_cfg[stream]             = stream_plain(1, HOLD_CLASS);
        stream_cfg[stream].meter_valid = 1;
        stream_cfg[stream].meter       = meter;
        stream_meter[stream]           = meter;
        programs[meter]                = program_leaky(1, HOLD_SHIFT, 5, 1);
        programs[meter].hold           = 1;
        programs[meter].hold_limit     = HOLD_LIMIT;
      end
    end
  endfunction

  // Meter programs go to the shadow bank with the streams. Parts that are
  // all zero are left out, because initialization clears both banks.
  virtual task commit_tables();
    super.commit_tables();
    if (!programs_with_streams) return;
    apb_write("TBL_SELECT", 0, 32'(TBL_METER_CFG));
    foreach (programs[meter]) begin
      for (int part = 0; part < 3; part++) begin
        logic [127:0] data = pack_program(programs[meter], part);
        if (part != 0 && data == '0) continue;
        apb_write("TBL_INDEX", 0, 4 * meter + part);
        for (int word = 0; word < 4; word++) apb_write("TBL_DATA", word, data[32*word+:32]);
        apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
      end
    end
  endtask

  // ===========================================================================
  // Probes
  // ===========================================================================

  bit              sustained;

  // Releases and entry into empty transmission queues
  longint unsigned conforming_releases;
  longint unsigned held_releases;
  int              release_late_worst;
  int              held_late_worst;
  int              watched_tq_count          [MAX_TQ];
  longint unsigned watched_tq_busy           [MAX_TQ];
  bit              entry_pending             [MAX_TQ];
  longint unsigned entry_key_cycle           [MAX_TQ];
  longint unsigned conforming_entries;
  longint unsigned conforming_entry_late;
  int              conforming_entry_worst;
  int unsigned     conforming_entry_histogram[    16];

  // Head checks
  longint unsigned check_open[int unsigned];
  longint unsigned checks_accepted;
  longint unsigned checks_answered;
  longint unsigned rechecks_seen;
  longint unsigned check_wait_late;
  int              check_wait_worst;
  int unsigned     ready_low_run;
  int unsigned     ready_low_worst;
  bit              held_now[int unsigned];
  int unsigned     held_peak;
  longint unsigned held_sum;
  longint unsigned held_cycles;

  function bit hold_queue(int unsigned sq);
    return sq % 4 == HOLD_CLASS;
  endfunction

  function void watch_release();
    cht_release_t    entry = vif.release_entry;
    int unsigned     sq = 32'(entry.sq);
    int unsigned     tq = release_tq(entry);
    int              late = int'(vif.local_time - entry.head.key);
    longint unsigned eligible = cycle - longint'(late);

    // A held frame keeps its eligibility as first key however long it waited
    // behind earlier heads, so its key age is reported and never judged
    if (hold_queue(sq)) begin
      held_releases++;
      if (late > held_late_worst) held_late_worst = late;
      held_now.delete(sq);
    end else begin
      conforming_releases++;
      if (sustained) begin
        if (late > release_late_worst) release_late_worst = late;
        if (watched_tq_count[tq] == 0 && watched_tq_busy[tq] < eligible && !entry_pending[tq]) begin
          entry_pending[tq]   = 1;
          entry_key_cycle[tq] = eligible;
        end
      end
    end
    watched_tq_count[tq]++;
  endfunction

  function void watch_entries();
    for (int tq = 0; tq < num_tq; tq++) begin
      if (watched_tq_count[tq] > 0) watched_tq_busy[tq] = cycle;
      if (entry_pending[tq] && vif.tq_nonempty[tq]) begin
        int latency = int'(cycle - 1 - entry_key_cycle[tq]);
        entry_pending[tq] = 0;
        conforming_entries++;
        if (latency > conforming_entry_worst) conforming_entry_worst = latency;
        conforming_entry_histogram[latency<15?latency : 15]++;
        if (latency > ENTRY_BOUND) conforming_entry_late++;
      end
    end
  endfunction

  // Every head check goes to the scoreboard with local time in the cycle
  // before the request was first presented and 2 cycles after the answer
  // that set its key, which bound its time when the key lags local time
  bit              check_presented;
  time_t           check_now_before;
  time_t           time_before_cycle;
  longint unsigned floor_cycle[int unsigned];
  time_t           floor_time [int unsigned];

  function void feed_checks();
    int unsigned reached[$];
    foreach (floor_cycle[sq]) if (floor_cycle[sq] == cycle) reached.push_back(sq);
    foreach (reached[i]) begin
      floor_time[reached[i]] = vif.local_time;
      floor_cycle.delete(reached[i]);
    end
    if (vif.check_req_valid && !check_presented) begin
      check_presented  = 1;
      check_now_before = time_before_cycle;
    end
    if (vif.check_req_valid && vif.check_req_ready) begin
      int unsigned sq = 32'(vif.check_req.sq);
      sb.head_check(sq, 32'(vif.check_req.meter), 32'(vif.check_req.length), vif.check_req.key,
                    check_now_before, floor_time.exists(sq) ? floor_time[sq] : 0,
                    floor_time.exists(sq), cycle);
      check_presented = 0;
    end
    if (vif.check_rsp_valid) begin
      int unsigned sq = 32'(vif.check_rsp.sq);
      sb.head_answer(sq, vif.check_rsp.pass, vif.check_rsp.mark, vif.check_rsp.next_key, cycle);
      floor_cycle[sq] = cycle + 2;
      floor_time.delete(sq);
    end
    time_before_cycle = vif.local_time;
  endfunction

  function void watch_checks();
    feed_checks();
    if (vif.check_req_valid && vif.check_req_ready) begin
      int unsigned sq = 32'(vif.check_req.sq);
      check(!check_open.exists(sq), $sformatf(
            "head check of shaper queue %0d accepted while its previous check is unanswered", sq));
      check_open[sq] = cycle;
      checks_accepted++;
    end
    if (vif.check_rsp_valid) begin
      int unsigned sq = 32'(vif.check_rsp.sq);
      int          waited;
      check(check_open.exists(sq), $sformatf(
            "head check answer for shaper queue %0d, which has no accepted check", sq));
      waited = int'(cycle - check_open[sq]);
      check_open.delete(sq);
      checks_answered++;
      if (waited > check_wait_worst) check_wait_worst = waited;
      if (waited > CHECK_WAIT_BOUND) check_wait_late++;
      if (vif.check_rsp.pass) begin
        held_now.delete(sq);
      end else begin
        rechecks_seen++;
        held_now[sq] = 1;
      end
    end
    if (vif.init_done === 1'b1 && !vif.check_req_ready) begin
      ready_low_run++;
      if (ready_low_run > ready_low_worst) ready_low_worst = ready_low_run;
    end else begin
      ready_low_run = 0;
    end
    if (sustained) begin
      if (held_now.size() > held_peak) held_peak = held_now.size();
      held_sum += held_now.size();
      held_cycles++;
    end
  endfunction

  function void on_clock();
    // An expired head leaves no release, so its queue is taken from the
    // descriptor before the ledger forgets it
    if (vif.rst_n === 1'b1 && vif.discard_valid && vif.discard_ready &&
        vif.discard.reason == DROP_HEAD_EXPIRY && live.exists(
            vif.discard.handle
        )) begin
      cht_desc_t desc = live[vif.discard.handle].desc;
      sb.note_time(cycle + 1, vif.local_time);
      held_now.delete(shaper_queue(desc.egress_port, desc.ingress_port, HOLD_CLASS));
    end
    super.on_clock();
    if (vif.rst_n !== 1'b1) return;
    if (expiry_watch) watch_expiry_release();
    if (vif.release_valid && vif.release_ready) watch_release();
    if (vif.dequeue_valid && vif.dequeue_ready) begin
      int unsigned tq = 32'(vif.dequeue.port) * 8 + 32'(vif.dequeue.traffic_class);
      if (watched_tq_count[tq] > 0) watched_tq_count[tq]--;
    end
    watch_entries();
    watch_checks();
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  longint unsigned offered_shaped;

  // One round offers one 64-byte frame to every egress port, in random order.
  // A share of the frames belongs to the hold streams of that egress port.
  function void queue_round(int unsigned round, real interval, longint unsigned start,
                            int unsigned hold_permille);
    int unsigned order[$];
    for (int p = 0; p < P; p++) order.push_back(p);
    order.shuffle();
    foreach (order[k]) begin
      int unsigned egress = order[k];
      frame_spec_t spec;
      cht_tb_frame frame;
      if ($urandom_range(999) < hold_permille) begin
        int unsigned ingress = $urandom_range(hold_ingress - 1);
        spec               = spec_default(ingress, egress);
        spec.stream_valid  = 1;
        spec.stream        = hold_stream(egress, ingress);
        spec.expect_reason = -1;
      end else begin
        int unsigned pick = $urandom_range(9);
        spec = spec_default($urandom_range(P - 1), egress);
        spec.expect_reason = 0;
        if (pick < 8) begin
          spec.stream_valid = 1;
          spec.stream       = $urandom_range(CONFORMING_STREAMS - 1);
          spec.proc_lead    = CONFORMING_LEAD;
          offered_shaped++;
        end else if (pick == 8) begin
          spec.stream_valid = 1;
          spec.stream       = UNSHAPED_FIRST + $urandom_range(UNSHAPED_COUNT - 1);
          spec.pcp          = $urandom_range(7);
        end else begin
          spec.pcp = $urandom_range(7);
        end
      end
      spec.length_max  = MIN_FRAME;
      spec.tag         = 0;
      frame            = make_frame(spec);
      frame.not_before = start + longint'(real'(round * P + k) * interval);
      queue_frame(frame);
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  task test_hold_release_rate();
    string           name = {"top_hold_release_rate_", build};
    int unsigned     rounds = P == 16 ? 1000 : 250;
    int unsigned     burst = P == 16 ? 2000 : 1000;
    int unsigned     hold_permille;
    real             interval;
    longint unsigned start;
    longint unsigned finish;
    longint unsigned window;
    longint unsigned enqueues;
    longint unsigned lag_worst;
    longint unsigned releases_at_start;
    longint unsigned releases_in_window;
    longint unsigned rechecks_in_window;
    real             enqueue_cycles;
    real             release_cycles;
    longint unsigned rechecks_block;
    longint unsigned rechecks_model;

    plan_streams();
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    hold_permille = int'(1000.0 * real'(hold_streams) * interval / real'(HOLD_GAP));
    $display(
        "hold release rate: %0d hold streams in their own shaper queues, %0d per mille of %0d frames",
        hold_streams, hold_permille, rounds * P);

    // Sustained phase at the line rate of all ports
    start = cycle + 200;
    for (int r = 0; r < rounds; r++) queue_round(r, interval, start, hold_permille);
    enqueues  = accepted_count;
    lag_worst = 0;
    sustained = 1;
    while (send_queue.size() != 0) begin
      @(posedge vif.clk);
      if (cycle == start + CONFORMING_LEAD) begin
        releases_at_start  = conforming_releases;
        rechecks_in_window = rechecks_seen;
      end
      if (presenting != null && cycle > presenting.not_before &&
          cycle - presenting.not_before > lag_worst)
        lag_worst = cycle - presenting.not_before;
    end
    finish   = cycle;
    window   = finish - start;
    enqueues = accepted_count - enqueues;
    wait_cycles(CONFORMING_LEAD);
    releases_in_window = conforming_releases - releases_at_start;
    rechecks_in_window = rechecks_seen - rechecks_in_window;
    wait_cycles(LAG_BOUND);
    sustained = 0;

    $display(
        "MEASURED held heads beside 64-byte line rate, %0d ports: %0d descriptors in %0d cycles (%.3f per cycle, offered %.3f), largest lag %0d cycles, conforming releases %.3f per cycle (offered %.3f), worst %0d cycles after the key, %0d hold re-checks (%.3f per cycle), %0d held heads at most and %.1f on average [make test, %s]",
        P, enqueues, window, real'(enqueues) / real'(window), 1.0 / interval, lag_worst,
        real'(releases_in_window) / real'(window), real'(offered_shaped) / real'(window),
        release_late_worst, rechecks_in_window, real'(rechecks_in_window) / real'(window),
        held_peak, held_cycles == 0 ? 0.0 : real'(held_sum) / real'(held_cycles), name);
    $display(
        "MEASURED entry of conforming frames into an empty transmission queue beside held heads: %0d samples, worst %0d cycles, %0d above %0d [make test, %s]",
        conforming_entries, conforming_entry_worst, conforming_entry_late, ENTRY_BOUND, name);
    for (int l = 0; l < 16; l++)
      if (conforming_entry_histogram[l] != 0)
        $display("  %2d%s cycles: %0d", l, l == 15 ? "+" : " ", conforming_entry_histogram[l]);

    // Burst phase: back-to-back conforming descriptors with one key
    begin
      int unsigned     key_lead = 3 * burst + 2000;
      longint unsigned first_release;
      longint unsigned releases;
      for (int i = 0; i < burst; i++) begin
        frame_spec_t spec = spec_default($urandom_range(P - 1), i % P);
        cht_tb_frame frame;
        spec.stream_valid  = 1;
        spec.stream        = $urandom_range(CONFORMING_STREAMS - 1);
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.proc_lead    = key_lead - 2 * i;
        queue_frame(frame);
      end
      enqueues = accepted_count;
      start    = cycle;
      while (!(accepted_count - enqueues >= burst)) @(posedge vif.clk);
      enqueue_cycles = real'(cycle - start) / real'(burst);
      releases = conforming_releases;
      while (!(conforming_releases != releases)) @(posedge vif.clk);
      first_release = cycle;
      while (!(conforming_releases - releases >= burst)) @(posedge vif.clk);
      release_cycles = real'(cycle - first_release) / real'(burst - 1);
    end
    $display(
        "MEASURED burst of %0d descriptors beside %0d held heads: %.3f cycles per enqueue, %.3f cycles per release (target 2.0 each) [make test, %s]",
        burst, held_now.size(), enqueue_cycles, release_cycles, name);

    finish_test(600_000);

    // Hold re-checks of every hold queue, as counted by the block and the model
    rechecks_block = 0;
    rechecks_model = 0;
    for (int egress = 0; egress < P; egress++) begin
      for (int ingress = 0; ingress < hold_ingress; ingress++) begin
        int unsigned sq = shaper_queue(egress, ingress, HOLD_CLASS);
        int unsigned data                                           [4];
        int          known;
        table_read(TBL_STAT_SQ, sq, data);
        rechecks_block += data[3];
        rechecks_model += cht_dpi_stats_expect(sb.model, TBL_STAT_SQ, sq, 3, known);
      end
    end
    $display(
        "MEASURED head checks: %0d accepted, %0d answered, %0d hold re-checks (block %0d, model %0d), worst wait %0d cycles (limit %0d), check_req_ready low for %0d cycles at most (limit %0d), %0d held releases (release key up to %0d cycles old), %0d head expiries [make test, %s]",
        checks_accepted, checks_answered, rechecks_seen, rechecks_block, rechecks_model,
        check_wait_worst, CHECK_WAIT_BOUND, ready_low_worst, CHECK_READY_LOW_BOUND, held_releases,
        held_late_worst, reason_count[DROP_HEAD_EXPIRY], name);

    // Throughput
    check(lag_worst < LAG_BOUND, $sformatf(
          "descriptor intake fell %0d cycles behind the line rate", lag_worst));
    // A conforming release that leaves more than 64 cycles after its key
    // means the releases did not keep up with the offered rate
    check(release_late_worst < LAG_BOUND, $sformatf(
          "a conforming release left %0d cycles after its key at line rate", release_late_worst));
    check(enqueue_cycles <= 2.0, $sformatf("%.3f cycles per enqueue in the burst", enqueue_cycles));
    check(release_cycles <= 2.0, $sformatf("%.3f cycles per release in the burst", release_cycles));

    // Head checks
    check(held_peak >= hold_streams / 2, $sformatf(
          "only %0d of %0d hold queues held a head at once", held_peak, hold_streams));
    check(held_releases >= hold_streams, $sformatf(
          "only %0d held heads were released", held_releases));
    check(check_open.size() == 0, $sformatf(
          "%0d head checks still unanswered after the drain", check_open.size()));
    check(check_wait_late == 0, $sformatf(
          "%0d head checks answered more than %0d cycles after acceptance, worst %0d",
          check_wait_late,
          CHECK_WAIT_BOUND,
          check_wait_worst
          ));
    check(ready_low_worst <= CHECK_READY_LOW_BOUND, $sformatf(
          "check_req_ready low for %0d consecutive cycles", ready_low_worst));
    check(rechecks_seen == rechecks_block, $sformatf(
          "%0d hold answers seen, TBL_STAT_SQ counts %0d", rechecks_seen, rechecks_block));
    // The model counts the hold answers on the probe, each one checked
    // against its meter replay, so this compares the statistics path only
    check(rechecks_seen == rechecks_model, $sformatf(
          "%0d hold answers seen, the model counts %0d", rechecks_seen, rechecks_model));

    // Entry into empty transmission queues
    check(conforming_entries >= 100, $sformatf("only %0d entry samples", conforming_entries));
    check(conforming_entry_late == 0, $sformatf(
          "%0d conforming entries later than %0d cycles, worst %0d",
          conforming_entry_late,
          ENTRY_BOUND,
          conforming_entry_worst
          ));
  endtask

  // ===========================================================================
  // Held-head expiry at short granules
  // ===========================================================================
  // Two frame-mode hold meters run beside 64-byte traffic at the line rate of
  // every port. Meter 20 has the smallest granule the registers accept, one
  // tick, and passes one frame per 32 ticks. Meter 21 has granules of 32
  // ticks, near the round trip of a head check, and passes two frames per
  // four granules. Each hold stream is alone in its shaper queue and is
  // offered more than its meter and the check round trip let through, so
  // heads wait, keys lag local time and some heads reach their deadline. The scoreboard replays
  // every head check at the time seen on the probe. The test checks every
  // held release against the deadline in its head record and every head
  // expiry against its deadline, and reads both rings at the end against the
  // model.

  localparam int unsigned EXPIRY_METERS = 2;
  localparam int unsigned EXPIRY_METER[EXPIRY_METERS] = '{20, 21};
  localparam int unsigned EXPIRY_SHIFT[EXPIRY_METERS] = '{0, 5};
  localparam int unsigned EXPIRY_WINDOW[EXPIRY_METERS] = '{5, 2};
  localparam int unsigned EXPIRY_DEPTH[EXPIRY_METERS] = '{1, 2};
  localparam int unsigned EXPIRY_LIMIT[EXPIRY_METERS] = '{300, 800};
  localparam int unsigned EXPIRY_GAP[EXPIRY_METERS] = '{40, 48};
  localparam int unsigned EXPIRY_INGRESS[EXPIRY_METERS] = '{1, 2};
  localparam int unsigned EXPIRY_EGRESS[EXPIRY_METERS] = '{2, 3};

  // Scoreboard counts of head checks, in the order of the model's
  // cht_held_count
  localparam int unsigned HELD_CHECKS = 0;
  localparam int unsigned HELD_LAGGING = 1;
  localparam int unsigned HELD_RELEASED = 2;
  localparam int unsigned HELD_EXPIRED = 3;

  bit              expiry_watch;
  longint unsigned release_idle_last;
  int unsigned     expiry_released   [EXPIRY_METERS];
  int unsigned     expiry_after      [EXPIRY_METERS];
  int unsigned     expiry_key_late;
  int unsigned     expiry_release_late;

  function int expiry_index(int unsigned sq);
    for (int m = 0; m < EXPIRY_METERS; m++)
    if (sq == shaper_queue(EXPIRY_EGRESS[m], EXPIRY_INGRESS[m], HOLD_CLASS)) return m;
    return -1;
  endfunction

  // A pop with drop = 0 is accepted no later than the first cycle in which
  // local time reaches the deadline, and from the cycle after it a release is
  // presented in every cycle until the head leaves. With one tick per cycle,
  // a release that local time shows d ticks past the deadline therefore
  // needs release_valid in each of the d - 1 cycles before it.
  function void watch_expiry_release();
    if (vif.release_valid !== 1'b1) release_idle_last = cycle;
    if (vif.release_valid && vif.release_ready) begin
      int    m = expiry_index(32'(vif.release_entry.sq));
      time_t key = vif.release_entry.head.key;
      time_t deadline = vif.release_entry.head.deadline;
      int    late = int'(vif.local_time - deadline);
      if (m < 0) return;
      expiry_released[m]++;
      if (!time_before(key, deadline)) begin
        expiry_key_late++;
        fail($sformatf("held head of meter %0d released with key %0d, deadline %0d",
                       EXPIRY_METER[m], key, deadline));
      end
      if (late > 0) begin
        expiry_after[m]++;
        if (release_idle_last > cycle - longint'(late)) begin
          expiry_release_late++;
          fail($sformatf(
               "held head of meter %0d released at local time %0d, %0d ticks after its deadline %0d, with no release presented in cycle %0d",
               EXPIRY_METER[m],
               vif.local_time,
               late,
               deadline,
               release_idle_last
               ));
        end
      end
    end
  endfunction

  // Every slot and the running sum of a ring against the model, each read
  // at its own granule
  task compare_ring_model(int unsigned meter);
    logic [127:0] data;
    for (int index = 0; index <= 16; index++) begin
      int unsigned e;
      read_entry(TBL_METER_RING, 32 * meter + index, data);
      if (index == 16) begin
        longint unsigned wanted;
        e      = data[107:76];
        wanted = cht_dpi_meter_slot(sb.model, meter, e, vif.local_time, 32);
        check(data[43:0] == wanted[43:0], $sformatf(
              "meter %0d running sum %0d, model %0d", meter, data[43:0], wanted));
        continue;
      end
      e = data[119:88];
      for (int half = 0; half < 2; half++) begin
        longint unsigned wanted = cht_dpi_meter_slot(sb.model, meter, e, vif.local_time,
                                                     2 * index + half);
        check(data[44*half+:44] == wanted[43:0], $sformatf(
              "meter %0d slot %0d reads %0d at e %0d, model %0d",
              meter,
              2 * index + half,
              data[44*half+:44],
              e,
              wanted
              ));
      end
    end
    ring_checks++;
  endtask

  task test_meter_hold_expiry();
    string           name = {"top_meter_hold_expiry_", build};
    longint unsigned span = P == 16 ? 12_000 : 24_000;
    real             interval;
    longint unsigned start;
    cht_tb_frame     frames          [$];
    int unsigned     expired         [EXPIRY_METERS];
    int unsigned     offered         [EXPIRY_METERS];
    int unsigned     background = 0;

    default_streams();
    for (int m = 0; m < EXPIRY_METERS; m++) begin
      int unsigned stream = HOLD_FIRST + m;
      int unsigned meter = EXPIRY_METER[m];
      stream_cfg[stream]             = stream_plain(1, HOLD_CLASS);
      stream_cfg[stream].meter_valid = 1;
      stream_cfg[stream].meter       = meter;
      stream_meter[stream]           = meter;
      programs[meter]            = program_leaky(1, EXPIRY_SHIFT[m], EXPIRY_WINDOW[m],
                                                 EXPIRY_DEPTH[m]);
      programs[meter].hold       = 1;
      programs[meter].hold_limit = EXPIRY_LIMIT[m];
      expired[m]                 = 0;
      offered[m]                 = 0;
      expiry_released[m]         = 0;
      expiry_after[m]            = 0;
    end
    programs_with_streams = 1;
    bring_up();
    apb_expect("PRESCALE", 0, 1);
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);

    // Background of 64-byte frames at the line rate of every port, on
    // unshaped streams, best effort and shaped streams of latency classes 0
    // to 2, and the two hold streams at their own gaps. Shaped frames come
    // from two ingress ports only, which keeps the statistics entries to
    // compare at the end few.
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    start    = cycle + 200;
    for (real at = 0; at < real'(span); at += interval) begin
      frame_spec_t spec = spec_default($urandom_range(P - 1), $urandom_range(P - 1));
      cht_tb_frame frame;
      int unsigned pick = $urandom_range(9);
      if (pick < 5) begin
        int unsigned shaped[6] = '{0, 1, 2, 4, 5, 6};
        spec.ingress      = 3 * $urandom_range(1);
        spec.stream_valid = 1;
        spec.stream       = shaped[$urandom_range(5)];
      end else if (pick < 8) begin
        spec.stream_valid = 1;
        spec.stream       = SHAPED_STREAMS + $urandom_range(UNSHAPED_STREAMS - 1);
      end
      spec.length_max  = MIN_FRAME;
      spec.tag         = 0;
      frame            = make_frame(spec);
      frame.not_before = start + longint'(at);
      frames.push_back(frame);
      background++;
    end
    for (int m = 0; m < EXPIRY_METERS; m++) begin
      longint unsigned at = start;
      while (at < start + span) begin
        frame_spec_t spec = spec_default(EXPIRY_INGRESS[m], EXPIRY_EGRESS[m]);
        cht_tb_frame frame;
        spec.stream_valid = 1;
        spec.stream       = HOLD_FIRST + m;
        spec.length_max   = MIN_FRAME;
        spec.tag          = 0;
        frame             = make_frame(spec);
        frame.not_before  = at;
        frames.push_back(frame);
        offered[m]++;
        at += $urandom_range(EXPIRY_GAP[m] / 2, 3 * EXPIRY_GAP[m] / 2);
      end
    end
    frames.sort with (item.not_before);
    foreach (frames[n]) queue_frame(frames[n]);

    expiry_watch = 1;
    drain(600_000);
    expiry_watch = 0;
    foreach (frames[n]) begin
      int m = int'(frames[n].desc.stream) - HOLD_FIRST;
      if (!frames[n].desc.stream_valid || m < 0 || m >= EXPIRY_METERS) continue;
      if (frames[n].state == FRAME_DISCARDED && frames[n].reason == DROP_HEAD_EXPIRY) expired[m]++;
      check(frames[n].state == FRAME_DELIVERED || (frames[n].state == FRAME_DISCARDED &&
            frames[n].reason == DROP_HEAD_EXPIRY), $sformatf(
            "held handle 0x%04h of meter %0d ends in state %s, reason %0d",
            frames[n].handle,
            EXPIRY_METER[m],
            frames[n].state.name(),
            frames[n].reason
            ));
    end

    // Rings of both meters against the model once their queues are empty
    for (int m = 0; m < EXPIRY_METERS; m++) compare_ring_model(EXPIRY_METER[m]);

    for (int m = 0; m < EXPIRY_METERS; m++)
      $display(
          "MEASURED hold meter %0d with granules of %0d ticks: %0d frames offered, %0d released (%0d of them accepted on the release port after the deadline), %0d expired [make test, %s]",
          EXPIRY_METER[m], 1 << EXPIRY_SHIFT[m], offered[m], expiry_released[m], expiry_after[m],
          expired[m], name);
    $display(
        "MEASURED head checks of held heads: %0d checks, %0d dated at local time behind their key, %0d held releases and %0d expiries replayed, %0d releases with a key at or after the deadline, %0d released later than the release rule allows, %0d background frames [make test, %s]",
        sb.held_count(HELD_CHECKS), sb.held_count(HELD_LAGGING), sb.held_count(HELD_RELEASED),
        sb.held_count(HELD_EXPIRED), expiry_key_late, expiry_release_late, background, name);
    for (int m = 0; m < EXPIRY_METERS; m++) begin
      check(expiry_released[m] > 20, $sformatf(
            "meter %0d released only %0d held heads", EXPIRY_METER[m], expiry_released[m]));
      check(expired[m] > 0, $sformatf("no held head of meter %0d expired", EXPIRY_METER[m]));
    end
    check(sb.held_count(HELD_LAGGING) > 0, "no head check was dated at local time");
    check(expiries_checked == reason_count[DROP_HEAD_EXPIRY], "head expiries missed by the check");
    finish_test(400_000);
  endtask

  task run_test();
    case (test_name)
      "hold_release_rate": test_hold_release_rate();
      "meter_hold_expiry": test_meter_hold_expiry();
      default:             super.run_test();
    endcase
  endtask

endclass
