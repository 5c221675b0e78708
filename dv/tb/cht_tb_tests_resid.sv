// =============================================================================
// cht_tb_tests_resid.sv : shared regulated queues and hold deadlines
// =============================================================================

class cht_tb_tests_resid extends cht_tb_tests_hold;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Undamped regulated stream in a shared shaper queue
  // ===========================================================================
  // Streams 0, 1 and 2 share one shaper queue (ingress 1, egress 2, latency
  // class 0), each with a regulator of one 250-byte frame per 3,840 ticks and
  // a burst of two frames. Stream 0 is not damped, has a maximum residence
  // time of 16,000 ticks and offers ten times its contract. Streams 1 and 2
  // keep their contract, are damped and come from one upstream transmission
  // queue with a fixed upstream age of 200 ticks. With +shared_meter,
  // stream 0 is policed by the drop-mode meter of the isolation tests.

  localparam int unsigned SHARED_RESIDENCE = 16_000;
  localparam int unsigned SHARED_MATE_RESIDENCE = 1 << 29;
  localparam int unsigned SHARED_DELTA = 2_000;
  localparam int unsigned SHARED_TAG = 100;
  localparam int unsigned SHARED_LINK = 50;
  localparam int unsigned SHARED_RX_AGE = 50;
  localparam int unsigned SHARED_AGE = SHARED_TAG + SHARED_LINK + SHARED_RX_AGE;

  function int later(int a, int b);
    return a > b ? a : b;
  endfunction

  task test_regulator_shared();
    bit metered = $test$plusargs("shared_meter");
    int unsigned ingress = 1;
    int unsigned egress = 2;
    int unsigned rate = 32'(longint'(ISOLATION_PERIOD) * 65536 / ISOLATION_LENGTH);
    int unsigned periods = 40;
    int unsigned own_delay = SHARED_DELTA - SHARED_AGE;
    string name;
    string label = "";
    longint unsigned start;
    cht_tb_frame queued[$];
    time_t origin;
    bit bound_valid = 0;
    int bound = 0;
    int unsigned mates_read = 0;
    int unsigned mates_beyond_delta = 0;
    int unsigned mate_discards[NUM_DROP_REASONS];
    int unsigned misbehaving_read = 0;
    int worst_shaper = 0;
    int worst_wait = 0;
    int least_slack = 0;
    int unsigned mates_held = 0;

    name = {metered ? "top_regulator_shared_metered_" : "top_regulator_shared_", build};
    priority_check.expect_nothing(
        "every frame is of a shaped stream of latency class 0, which leaves from class 7");
    if (metered) label = " behind a drop-mode meter";
    foreach (mate_discards[r]) mate_discards[r] = 0;

    default_streams();
    for (int s = 0; s < 3; s++) begin
      stream_cfg[s].latency_class = 0;
      regulate_stream(s, s, rate, 2 * ISOLATION_LENGTH,
                      s == 0 ? SHARED_RESIDENCE : SHARED_MATE_RESIDENCE, s != 0);
    end
    set_delta(egress, 0, SHARED_DELTA);
    set_link_delay(ingress, SHARED_LINK);
    if (metered) begin
      stream_cfg[0].meter_valid = 1;
      stream_cfg[0].meter       = ISOLATION_METER;
    end
    isolation_metered = metered;
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);
    apb_expect("PRESCALE", 0, 1);

    // Stream 0 every 384 ticks, the queue-mates about once a period each
    start = cycle + 500;
    for (int s = 0; s < 3; s++) begin
      longint unsigned when = start + $urandom_range(ISOLATION_PERIOD);
      int unsigned     count = s == 0 ? 10 * periods : periods;
      for (int i = 0; i < count; i++) begin
        cht_tb_frame frame = shaped_frame(s, ingress, egress, ISOLATION_LENGTH, 1);
        frame.rx_age         = SHARED_RX_AGE;
        frame.desc.tag_delay = SHARED_TAG;
        frame.expect_reason  = s != 0 && metered ? 0 : -1;
        schedule_frame(when, frame);
        queued.push_back(frame);
        when += s == 0 ? ISOLATION_PERIOD / 10 : ISOLATION_PERIOD + $urandom_range(160);
      end
    end
    queue_schedule();
    finish_test(2_000_000);

    // Every eligibility time E of the queue is the latest of its arrival,
    // its own regulator or damper time and the previous E. A frame of stream
    // 0 that passes has E - t5 <= M, and a queue-mate has its damper time t7,
    // so every queue-mate has E at most the latest t5 + M or t7 of the frames
    // that passed up to it.
    queued.sort with (item.accept_cycle);
    origin = queued[0].desc.proc_time;
    foreach (queued[i]) begin
      cht_tb_frame frame = queued[i];
      bit          mate = frame.desc.stream != 0;
      bit          passed = frame.state == FRAME_DELIVERED;
      int          t5 = int'(frame.desc.proc_time - origin);
      int          t7 = t5 + int'(own_delay);
      int          eligible = int'(frame.eligibility - origin);
      int          term = mate ? t7 : t5 + int'(SHARED_RESIDENCE);
      check(frame.state == FRAME_DELIVERED || frame.state == FRAME_DISCARDED, $sformatf(
            "handle 0x%04h of stream %0d ends in state %s",
            frame.handle,
            frame.desc.stream,
            frame.state.name()
            ));
      check(i == 0 || int'(frame.desc.proc_time - queued[i-1].desc.proc_time) >= 0, $sformatf(
            "handle 0x%04h arrived at %0d, before the frame ahead of it",
            frame.handle,
            frame.desc.proc_time
            ));
      if (!mate) begin
        if (passed) misbehaving_read++;
      end else if (!passed) begin
        mate_discards[int'(frame.reason)]++;
      end
      if (!passed) continue;
      bound       = bound_valid ? later(bound, term) : term;
      bound_valid = 1;
      if (!mate) continue;

      mates_read++;
      begin
        int shaper_delay = eligible - (t5 - int'(SHARED_AGE));
        int waited = eligible - t5;
        worst_shaper = later(worst_shaper, shaper_delay);
        worst_wait   = later(worst_wait, waited);
        if (eligible > t7) begin
          least_slack = mates_held == 0 || bound - eligible < least_slack ? bound - eligible :
              least_slack;
          mates_held++;
        end
        if (shaper_delay > int'(SHARED_DELTA)) mates_beyond_delta++;
        check(eligible >= t7, $sformatf(
              "queue-mate handle 0x%04h eligible at t5 + %0d, before its damper time t5 + %0d",
              frame.handle,
              waited,
              own_delay
              ));
        check(eligible <= bound, $sformatf(
              "queue-mate handle 0x%04h eligible %0d ticks after the latest t5 + M or t7 ahead of it",
              frame.handle,
              eligible - bound
              ));
        check(waited <= later(int'(own_delay), int'(SHARED_RESIDENCE)), $sformatf(
              "queue-mate handle 0x%04h waits %0d ticks after arrival, more than M = %0d",
              frame.handle,
              waited,
              SHARED_RESIDENCE
              ));
        if (metered)
          check(shaper_delay <= int'(SHARED_DELTA), $sformatf(
                "queue-mate handle 0x%04h: shaper delay %0d ticks, delta %0d",
                frame.handle,
                shaper_delay,
                SHARED_DELTA
                ));
      end
    end

    $display(
        "MEASURED undamped stream at ten times its contract%s: %0d of %0d frames read, %0d meter and %0d residence discards [make test, %s]",
        label, misbehaving_read, 10 * periods, reason_count[DROP_METER],
        reason_count[DROP_RESIDENCE], name);
    $display(
        "MEASURED damped queue-mates: %0d of %0d frames read, %0d nonconforming and %0d residence discards, %0d beyond delta, worst shaper delay %0d ticks against delta %0d, worst wait after arrival %0d ticks against M = %0d, %0d held past their damper time, least slack to the derived bound among them %0d ticks [make test, %s]",
        mates_read, 2 * periods, mate_discards[DROP_NONCONFORM], mate_discards[DROP_RESIDENCE],
        mates_beyond_delta, worst_shaper, SHARED_DELTA, worst_wait, SHARED_RESIDENCE, mates_held,
        least_slack, name);

    if (metered) begin
      check(mates_read == 2 * periods, $sformatf(
            "%0d queue-mate frames read, %0d sent", mates_read, 2 * periods));
      check(reason_count[DROP_METER] != 0, "the meter dropped nothing");
    end else begin
      check(reason_count[DROP_RESIDENCE] != 0, "no residence discard of stream 0");
      check(mates_beyond_delta != 0, "no queue-mate waited beyond delta behind stream 0");
      check(mates_read != 0, "no queue-mate frame was read");
    end
  endtask

  // ===========================================================================
  // Held head with a key just past its deadline
  // ===========================================================================
  // Stream 3 is alone in its shaper queue with a frame-mode hold meter that
  // admits one frame per four granules of 256 ticks and a hold limit of 600
  // ticks. Each round sends F1 at granule start + 16, which passes, and F2,
  // which is held until the window frees four granules later. F2's t5 places
  // one of its granule starts at its deadline plus an offset. A key at or
  // after the deadline is never checked, and the head expires once that key
  // is due. A key one tick before the deadline is checked and passes. The
  // late variant places the key 50 to 63 ticks past the deadline, once on a
  // passing and once on a held granule, where every head must expire without
  // a check. Every key of these heads lies ahead of local time, so each check
  // is dated at its key.

  localparam int unsigned DEADLINE_METER = 9;
  localparam int unsigned DEADLINE_STREAM = 3;
  localparam int unsigned DEADLINE_SHIFT = 8;
  localparam int unsigned DEADLINE_WINDOW_SHIFT = 2;
  localparam int unsigned DEADLINE_LIMIT = 600;
  localparam int unsigned DEADLINE_ROUND = 8192;
  localparam int unsigned DEADLINE_FIRST = 16;
  localparam int unsigned DEADLINE_LEAD = 1500;

  localparam int unsigned ROUTE_LATEST = 14;

  typedef struct {
    int offset;
    bit last_hold;
  } deadline_case_t;

  typedef struct {
    time_t key;
    time_t now;
    bit    pass;
    time_t next_key;
    bit    answered;
  } head_check_t;

  bit          deadline_watch;
  head_check_t seen_checks    [$];
  head_check_t wanted_checks  [$];

  function void watch_deadline_checks();
    if (vif.check_req_valid && vif.check_req_ready && 32'(vif.check_req.sq) == traced_sq)
      seen_checks.push_back('{vif.check_req.key, vif.local_time, 0, 0, 0});
    if (vif.check_rsp_valid && 32'(vif.check_rsp.sq) == traced_sq) begin
      int n = -1;
      foreach (seen_checks[i])
      if (!seen_checks[i].answered) begin
        n = i;
        break;
      end
      check(n >= 0, $sformatf("head check answer for shaper queue %0d without a request", traced_sq
            ));
      seen_checks[n].answered = 1;
      seen_checks[n].pass     = vif.check_rsp.pass;
      seen_checks[n].next_key = vif.check_rsp.next_key;
    end
  endfunction

  function void on_clock();
    if (deadline_watch && vif.rst_n === 1'b1) watch_deadline_checks();
    super.on_clock();
  endfunction

  // Checks and fates of the queue as section 9.4 gives them, from the
  // model's meter replayed in queue order
  function void predict_deadline_fates(longint reference);
    chandle          sandbox = meter_sandbox(DEADLINE_METER);
    longint unsigned count                                   [4];
    longint          granule;
    int unsigned     next_key;
    wanted_checks.delete();
    foreach (traced[n]) begin
      time_t key = traced[n].eligibility;
      time_t deadline = traced[n].t5 + DEADLINE_LIMIT;
      traced[n].predicted   = 1;
      traced[n].expect_read = 0;
      traced[n].holds       = 0;
      forever begin
        longint      wide = reference + longint'($signed(32'(key - 32'(reference))));
        int unsigned verdict;
        if (time_reached(key, deadline)) break;
        verdict = cht_dpi_meter_check(
            sandbox,
            wide,
            traced[n].length,
            count[0],
            count[1],
            count[2],
            count[3],
            granule,
            next_key
        );
        wanted_checks.push_back('{key, 0, verdict != 2, verdict != 2 ? 0 : next_key, 1});
        if (verdict != 2) begin
          // The pop of a pass this close to the deadline can come after
          // local time has reached it, and then the head expires. The
          // scoreboard judges which of the two happened.
          traced[n].expect_read = 1;
          if (!time_before(key + LOOKAHEAD_TICKS, deadline)) traced[n].predicted = 0;
          break;
        end
        traced[n].holds++;
        key = next_key;
      end
      traced[n].expect_key = key;
    end
    cht_dpi_meter_destroy(sandbox);
  endfunction

  task test_meter_hold_deadline(bit late);
    deadline_case_t cases[$];
    int unsigned ingress = 1;
    int unsigned egress = 2;
    int unsigned granule = 1 << DEADLINE_SHIFT;
    int unsigned free_key = granule << DEADLINE_WINDOW_SHIFT;
    time_t first;
    longint reference;
    int unsigned late_checks = 0;
    int unsigned late_passes = 0;
    int unsigned expired = 0;
    int unsigned open_checked = 0;
    int unsigned near_read = 0;
    int unsigned near_expired = 0;
    string name = {late ? "top_meter_hold_deadline_late_" : "top_meter_hold_deadline_", build};

    if (late) begin
      for (
          int offset = int'(LOOKAHEAD_TICKS - ROUTE_LATEST);
          offset < int'(LOOKAHEAD_TICKS);
          offset++
      ) begin
        cases.push_back('{offset, 0});
        cases.push_back('{offset, 1});
      end
    end else begin
      cases = '{
          '{-1, 0},
          '{0, 0},
          '{1, 0},
          '{16, 0},
          '{40, 0},
          '{64, 0},
          '{100, 0},
          '{0, 1},
          '{16, 1},
          '{40, 1}
      };
    end

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    apb_expect("PRESCALE", 0, 1);
    stream_meter[DEADLINE_STREAM] = DEADLINE_METER;
    programs[DEADLINE_METER] = program_leaky(1, DEADLINE_SHIFT, DEADLINE_WINDOW_SHIFT, 1);
    programs[DEADLINE_METER].hold = 1;
    programs[DEADLINE_METER].hold_limit = DEADLINE_LIMIT;
    commit_meters();
    trace_queue(egress, ingress, stream_latency_class(DEADLINE_STREAM));
    deadline_watch = 1;

    // F2 has its last held granule or its passing granule at deadline + offset
    first = (vif.local_time + 4 * DEADLINE_LEAD) & ~(granule - 1);
    foreach (cases[r]) begin
      time_t base = first + r * DEADLINE_ROUND;
      time_t t5[2];
      t5[0] = base + DEADLINE_FIRST;
      t5[1] = base + (cases[r].last_hold ? free_key - granule : free_key) - cases[r].offset -
          DEADLINE_LIMIT;
      for (int n = 0; n < 2; n++) begin
        cht_tb_frame frame = shaped_frame(DEADLINE_STREAM, ingress, egress, 64 + 16 * n);
        frame.fixed_times     = 1;
        frame.fixed_proc_time = t5[n];
        frame.fixed_rx_time   = t5[n] - 40;
        frame.expect_reason   = n == 0 ? 0 : -1;
        schedule_frame(longint'(cycle) + longint'($signed(base - DEADLINE_LEAD - vif.local_time
                       )) + 4 * n, frame);
      end
    end
    queue_schedule();
    drain(400_000 + longint'(cases.size()) * DEADLINE_ROUND);
    check_trace_order();
    check(traced.size() == 2 * cases.size(), $sformatf(
          "%0d of %0d frames entered the queue", traced.size(), 2 * cases.size()));

    reference = longint'(vif.local_time) + (64'd1 << 32);
    predict_deadline_fates(reference);
    check_hold_fates();
    foreach (traced[n])
      check(!(traced[n].read && traced[n].expired), $sformatf(
            "handle 0x%04h was both read and reported expired", traced[n].handle));

    // Every head check of the queue, key and answer
    check(seen_checks.size() == wanted_checks.size(), $sformatf(
          "%0d head checks of shaper queue %0d, the model replay expects %0d",
          seen_checks.size(),
          traced_sq,
          wanted_checks.size()
          ));
    foreach (wanted_checks[i]) begin
      if (i >= seen_checks.size()) break;
      check(
          seen_checks[i].answered && seen_checks[i].key == wanted_checks[i].key &&
                seen_checks[i].pass == wanted_checks[i].pass &&
                (seen_checks[i].pass || seen_checks[i].next_key == wanted_checks[i].next_key),
          $sformatf(
          "head check %0d: key %0d pass %0d next key %0d, model key %0d pass %0d next key %0d",
          i,
          seen_checks[i].key,
          seen_checks[i].pass,
          seen_checks[i].next_key,
          wanted_checks[i].key,
          wanted_checks[i].pass,
          wanted_checks[i].next_key
          ));
    end

    foreach (traced[n]) begin
      time_t deadline = traced[n].t5 + DEADLINE_LIMIT;
      string seen = "lost at";
      string wanted = "expires at";
      if (traced[n].read) seen = "read with";
      else if (traced[n].expired) seen = "expired after";
      if (traced[n].expect_read) wanted = "passes at";
      if (traced[n].expired) expired++;
      $display(
          "round %0d F%0d handle 0x%04h eligible %0d deadline %0d: %s key %0d, model %s key %0d after %0d holds",
          n / 2, n % 2 + 1, traced[n].handle, traced[n].eligibility, deadline, seen,
          traced[n].read ? traced[n].left.key : traced[n].expect_key, wanted, traced[n].expect_key,
          traced[n].holds);
    end
    foreach (seen_checks[i]) begin
      foreach (traced[n]) begin
        time_t deadline = traced[n].t5 + DEADLINE_LIMIT;
        if (n % 2 == 0) continue;
        if (int'(seen_checks[i].key - deadline) >= 0 &&
            int'(seen_checks[i].key - deadline) < int'(LOOKAHEAD_TICKS)) begin
          string answer = "hold";
          late_checks++;
          if (seen_checks[i].pass) begin
            late_passes++;
            answer = "pass";
          end
          $display(
              "check at key %0d, %0d ticks past the deadline of handle 0x%04h, accepted at local time %0d, %s",
              seen_checks[i].key, int'(seen_checks[i].key - deadline), traced[n].handle,
              seen_checks[i].now, answer);
        end
      end
    end
    $display(
        "MEASURED held heads with a key up to one look-ahead past the deadline: %0d checks at such keys, %0d of them passed and released after the deadline, %0d heads expired [make test, %s]",
        late_checks, late_passes, expired, name);

    // F2 expires once a key at or after its deadline is due, without a
    // check there
    foreach (traced[n]) begin
      int offset = cases[n/2].offset;
      if (n % 2 == 0) continue;
      if (offset >= 0) begin
        check(traced[n].expired && !traced[n].read, $sformatf(
              "handle 0x%04h with a key %0d ticks past its deadline was not discarded for head expiry",
              traced[n].handle,
              offset
              ));
        if (traced[n].expired) open_checked++;
      end else if (!traced[n].predicted) begin
        if (traced[n].read) near_read++;
        if (traced[n].expired) near_expired++;
      end
    end
    check(late_checks == 0, $sformatf("%0d head checks at keys at or after a deadline", late_checks));
    $display(
        "MEASURED passes within a look-ahead of the deadline: %0d read, %0d expired because the pop came after local time reached the deadline [make test, %s]",
        near_read, near_expired, name);
    $display(
        "MEASURED held heads whose key reaches the deadline: %0d of %0d expired without a check at that key [make test, %s]",
        open_checked, late ? cases.size() : cases.size() - 1, name);
    check(expiries_checked == reason_count[DROP_HEAD_EXPIRY], "head expiries missed by the check");
    finish_test(400_000);
  endtask

  `include "cht_tb_tests_mode.svh"

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "regulator_shared":         test_regulator_shared();
      "meter_hold_deadline":      test_meter_hold_deadline(0);
      "meter_hold_deadline_late": test_meter_hold_deadline(1);
      "edit_mode_change":         test_edit_mode_change();
      default:                    super.run_test();
    endcase
  endtask

endclass
