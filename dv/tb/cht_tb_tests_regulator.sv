// =============================================================================
// cht_tb_tests_regulator.sv : regulator, damper and isolation tests
// =============================================================================

class cht_tb_tests_regulator extends cht_tb_tests;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Regulator and damper tables
  // ===========================================================================

  localparam int unsigned RATE_ONE = 32'h1_0000;  // one tick per byte, Q8.16
  localparam int unsigned EXPIRY_AGE = 32'h4000_0000;
  localparam int unsigned DAMPER_LINK_BASE = 64;

  typedef struct {
    int unsigned rate;
    int unsigned burst;
    int unsigned residence;
  } regulator_cfg_t;

  regulator_cfg_t regulator_cfg[int unsigned];
  int unsigned    damper_cfg[int unsigned];  // delta at 4p + l, link delay at 64 + p

  // Every frame the test built, for the figures after the drain
  cht_tb_frame    made                                                               [$];

  virtual task commit_tables();
    police_isolation_meter();
    if (regulator_cfg.size() != 0) begin
      apb_write("TBL_SELECT", 0, 32'(TBL_REGULATOR));
      foreach (regulator_cfg[index]) begin
        apb_write("TBL_INDEX", 0, index);
        apb_write("TBL_DATA", 0, regulator_cfg[index].rate);
        apb_write("TBL_DATA", 1, regulator_cfg[index].burst);
        apb_write("TBL_DATA", 2, regulator_cfg[index].residence);
        apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
      end
    end
    if (damper_cfg.size() != 0) begin
      apb_write("TBL_SELECT", 0, 32'(TBL_DAMPER));
      foreach (damper_cfg[index]) begin
        apb_write("TBL_INDEX", 0, index);
        apb_write("TBL_DATA", 0, damper_cfg[index]);
        apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
      end
    end
  endtask

  function void set_delta(int unsigned port, int unsigned latency_class, int unsigned delta);
    damper_cfg[4*port+latency_class] = delta;
  endfunction

  function void set_link_delay(int unsigned port, int unsigned delay);
    damper_cfg[DAMPER_LINK_BASE+port] = delay;
  endfunction

  function void regulate_stream(int unsigned stream, int unsigned regulator, int unsigned rate,
                                int unsigned burst, int unsigned residence, bit damp);
    stream_cfg[stream].regulator_valid = 1;
    stream_cfg[stream].regulator       = regulator;
    stream_cfg[stream].damp            = damp;
    regulator_cfg[regulator]           = '{rate, burst, residence};
  endfunction

  function int unsigned shaper_queue(int unsigned egress, int unsigned ingress,
                                     int unsigned latency_class);
    return (egress * P + ingress) * 4 + latency_class;
  endfunction

  // Reads BET of regulator k (group 0) or GE of shaper queue k (group 1)
  // through TBL_REG_STATE and compares it with the model
  task reg_state(bit group, int unsigned index, output int unsigned value);
    bit          known;
    int unsigned wanted;
    apb_write("TBL_SELECT", 0, 32'(TBL_REG_STATE));
    apb_write("TBL_INDEX", 0, index);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    apb_read("TBL_DATA", group ? 1 : 0, value);
    wanted = sb.regulator_state(group, index, known);
    if (known)
      check(value == wanted, $sformatf(
            "TBL_REG_STATE %s %0d reads %0d, model %0d",
            group ? "GE of queue" : "BET of regulator",
            index,
            value,
            wanted
            ));
  endtask

  function cht_tb_frame shaped_frame(int unsigned stream, int unsigned ingress, int unsigned egress,
                                     int unsigned length, bit tag = 0);
    frame_spec_t spec = spec_default(ingress, egress);
    cht_tb_frame frame;
    spec.stream_valid = 1;
    spec.stream       = stream;
    spec.tag          = tag;
    spec.length_min   = MIN_FRAME;
    spec.length_max   = 1514;
    frame             = make_frame(spec);
    resize_frame(frame, length);
    made.push_back(frame);
    return frame;
  endfunction

  // Frames held past their arrival by a regulator, a damper or their group
  function int unsigned held_count();
    int unsigned count = 0;
    foreach (made[i])
    if (made[i].state == FRAME_DELIVERED && made[i].eligibility != made[i].desc.proc_time) count++;
    return count;
  endfunction

  // ===========================================================================
  // Random regulated and damped traffic
  // ===========================================================================

  // Shaped streams 0 to 15 get regulators of random rate, burst and residence,
  // and every third of them is damped. Rates run from a quarter to four
  // ticks per byte, so a busy stream waits for its bucket.
  function void random_regulation(int unsigned delta_max);
    for (int s = 0; s < SHAPED_STREAMS; s++) begin
      int unsigned rates[5] = '{32'h4000, 32'h8000, RATE_ONE, 32'h2_0000, 32'h4_0000};
      regulate_stream(s, (s * 37) % cfg.streams, rates[$urandom_range(4)], $urandom_range(
                      20000, 1600), $urandom_range(400_000, 4000), s % 3 == 0);
    end
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) set_delta(p, l, $urandom_range(delta_max, 100));
      set_link_delay(p, $urandom_range(100));
    end
  endfunction

  function void queue_regulated(int unsigned count, int unsigned mean_gap);
    for (int i = 0; i < count; i++) begin
      route_e      route = $urandom_range(3) == 0 ? random_route() : ROUTE_SHAPED;
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), $urandom_range(P - 1));
      cht_tb_frame frame;
      spec.gap = $urandom_range(2 * mean_gap);
      if (route == ROUTE_SHAPED) spec.proc_lead = $urandom_range(200);
      frame = make_frame(spec);
      made.push_back(frame);
      queue_frame(frame);
    end
  endfunction

  task report_regulation();
    $display(
        "regulation: %0d frames held past arrival, %0d residence and %0d nonconforming discards",
        held_count(), reason_count[DROP_RESIDENCE], reason_count[DROP_NONCONFORM]);
    check(held_count() != 0, "no frame was held by a regulator, damper or group time");
  endtask

  task test_regulator_random();
    default_streams();
    random_regulation(3000);
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    mac.stall_percent = 2;
    queue_regulated(P == 16 ? 4000 : 2500, gap_for_load(400, 60));
    finish_test(3_000_000);
    report_regulation();
  endtask

  // Local time wraps while regulated and damped frames wait
  task test_regulator_wrap();
    default_streams();
    random_regulation(6000);
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    load_time(32'hFFFF_FFFF - 5000);
    queue_regulated(P == 16 ? 2000 : 1200, gap_for_load(400, 60));
    finish_test(3_000_000);
    check(vif.local_time < 32'h8000_0000, "local time did not wrap during the test");
    report_regulation();
  endtask

  // ===========================================================================
  // Residence and nonconforming discards
  // ===========================================================================
  // Stream 0 has 32 ticks per byte, 1,000 bytes of burst and 8,000 ticks of
  // residence. Two 500-byte frames empty its bucket, so a third one sent
  // after the read-back would wait about 14,000 ticks and is discarded. Stream
  // 1 shares its shaper queue, is damped to 400 ticks and has 200 bytes of
  // burst, so its second 300-byte frame arrives far ahead of its bucket.

  task check_state_kept(int unsigned regulator, int unsigned queue, int unsigned bet,
                        int unsigned ge, string when);
    int unsigned bet_after;
    int unsigned ge_after;
    reg_state(0, regulator, bet_after);
    reg_state(1, queue, ge_after);
    check(bet_after == bet && ge_after == ge, $sformatf(
          "%s changed the state: BET %0d to %0d, GE %0d to %0d", when, bet, bet_after, ge, ge_after
          ));
  endtask

  task test_regulator_discards();
    int unsigned ingress = 1;
    int unsigned egress = 2;
    int unsigned queue = shaper_queue(egress, ingress, 0);
    int unsigned bet;
    int unsigned ge;
    int unsigned reasons_before;

    default_streams();
    regulate_stream(0, 5, 32 * RATE_ONE, 1000, 8000, 0);
    regulate_stream(1, 6, 32 * RATE_ONE, 200, 100_000, 1);
    stream_cfg[1].latency_class = 0;
    set_delta(egress, 0, 400);
    set_link_delay(ingress, 0);
    priority_check.expect_nothing(
        "every frame is of a shaped stream of latency class 0, which leaves from class 7");
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    for (int round = 0; round < 3; round++) begin
      // Burst of stream 0 ending in a residence discard
      for (int i = 0; i < 2; i++) queue_frame(shaped_frame(0, ingress, egress, 500));
      drain(200_000);
      reg_state(0, 5, bet);
      reg_state(1, queue, ge);
      reasons_before = reason_count[DROP_RESIDENCE];
      begin
        cht_tb_frame frame = shaped_frame(0, ingress, egress, 500);
        frame.expect_reason = DROP_RESIDENCE;
        queue_frame(frame);
      end
      drain(200_000);
      check(reason_count[DROP_RESIDENCE] == reasons_before + 1, "no residence discard");
      check_state_kept(5, queue, bet, ge, "a residence discard");

      // A short frame still fits behind it
      queue_frame(shaped_frame(0, ingress, egress, 100));
      drain(200_000);

      // Damped stream 1 ahead of its bucket
      queue_frame(shaped_frame(1, ingress, egress, 300));
      drain(200_000);
      reg_state(0, 6, bet);
      reg_state(1, queue, ge);
      reasons_before = reason_count[DROP_NONCONFORM];
      begin
        cht_tb_frame frame = shaped_frame(1, ingress, egress, 300);
        frame.expect_reason = DROP_NONCONFORM;
        queue_frame(frame);
      end
      drain(200_000);
      check(reason_count[DROP_NONCONFORM] == reasons_before + 1, "no nonconforming discard");
      check_state_kept(6, queue, bet, ge, "a nonconforming discard");

      // Both buckets refill before the next round
      wait_cycles(40_000);
    end
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Idle gap beyond 2^31 ticks
  // ===========================================================================
  // Two bursts of one stream with a time load near 2^32 between them. A
  // stored time that did not expire would read as tens of thousands of ticks
  // ahead, beyond the residence time of 20,000 ticks, and every frame of the
  // second burst would be discarded.

  task test_regulator_idle();
    int unsigned ingress = 1;
    int unsigned egress = 2;
    int unsigned queue = shaper_queue(egress, ingress, 0);
    int unsigned load_value = 32'hFFFF_F000;
    int unsigned value;
    int unsigned now_after;

    default_streams();
    regulate_stream(0, 9, RATE_ONE, 3000, 20_000, 0);
    stream_cfg[0].latency_class = 0;
    priority_check.expect_nothing(
        "every frame is of one shaped stream of latency class 0, which leaves from class 7");
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    for (int i = 0; i < 10; i++) queue_frame(shaped_frame(0, ingress, egress, 1000));
    drain(400_000);
    reg_state(0, 9, value);
    reg_state(1, queue, value);

    load_time(load_value);
    apb_write("TBL_SELECT", 0, 32'(TBL_REG_STATE));
    apb_write("TBL_INDEX", 0, 9);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    apb_read("TBL_DATA", 0, value);
    apb_read("NOW", 0, now_after);
    check(value - (load_value - EXPIRY_AGE) <= now_after - load_value, $sformatf(
          "BET reads 0x%08h after a time load to 0x%08h, expected now - 2^30 of the fill",
          value,
          load_value
          ));

    for (int i = 0; i < 10; i++) queue_frame(shaped_frame(0, ingress, egress, 1000));
    finish_test(400_000);
    check(discarded_count == 0, $sformatf(
          "%0d frames of the second burst discarded", discarded_count));
    check(vif.local_time < 32'h8000_0000, "local time did not wrap during the second burst");
  endtask

  // ===========================================================================
  // Damper tags
  // ===========================================================================
  // With no link delay and t3 = t5 the upstream age is the tag itself, so
  // tags of 0, delta - 1, delta, 2^31 + 1 and all ones give t5 + delta,
  // t5 + 1 and three late frames. Frames with a tag of 0 follow each one, so
  // a far-future group time would freeze the queue.

  task test_damper_tags();
    int unsigned ingress = 2;
    int unsigned egress = 3;
    int unsigned delta = 1000;
    int unsigned tags[5] = '{0, delta - 1, delta, 32'h8000_0001, 32'hFFFF_FFFF};
    int unsigned queue = shaper_queue(egress, ingress, 3);
    int unsigned value;

    default_streams();
    stream_cfg[3].damp = 1;
    set_delta(egress, 3, delta);
    set_link_delay(ingress, 0);
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    for (int round = 0; round < 4; round++) begin
      foreach (tags[k]) begin
        for (int follow = 0; follow < 2; follow++) begin
          frame_spec_t spec = spec_default(ingress, egress);
          cht_tb_frame frame;
          spec.stream_valid    = 1;
          spec.stream          = 3;
          spec.tag             = 1;
          spec.length_max      = 600;
          spec.gap             = round < 2 ? 2 : 1500;
          frame                = make_frame(spec);
          frame.rx_age         = 0;
          frame.desc.tag_delay = follow ? 0 : tags[k];
          made.push_back(frame);
          queue_frame(frame);
        end
      end
    end
    finish_test(400_000);
    reg_state(1, queue, value);
    $display("damper: %0d late tags in shaper queue %0d (model), %0d frames held", sb.late_count(
             queue), queue, held_count());
    check(sb.late_count(queue) == 12, $sformatf(
          "model counts %0d late tags, 12 sent", sb.late_count(queue)));
  endtask

  // ===========================================================================
  // Line rate with regulators and dampers
  // ===========================================================================
  // Every shaped stream has a regulator at twice its offered share of the
  // line and a bucket that holds the whole burst phase, and is damped to
  // 200 ticks, so conforming frames wait but none is discarded.

  task test_throughput_regulated();
    default_streams();
    for (int s = 0; s < SHAPED_STREAMS; s++)
      regulate_stream(s, 100 + s, 32'h8000, 16384, 1_000_000, 1);
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) set_delta(p, l, 200);
      set_link_delay(p, 0);
    end
    throughput_name = "top_throughput_regulated";
    test_throughput();
  endtask

  // ===========================================================================
  // Isolation
  // ===========================================================================
  // Egress port 0 carries four shaped streams of 250-byte frames with a
  // contract of one frame per 3,840 ticks and a burst of two frames. Stream 0
  // (ingress 1, latency class 0) offers ten times its contract and shares its
  // shaper queue with conforming stream 1. Streams 2 and 3 come from ports 2
  // and 3. Ingress port 1 also floods port 0 with best-effort frames at 95 %
  // of its line rate. Every conforming frame must be read, and its shaper delay
  // E - t1 of the previous hop must not exceed delta.

  localparam int unsigned ISOLATION_PERIOD = 3840;
  localparam int unsigned ISOLATION_LENGTH = 250;
  localparam int unsigned ISOLATION_METER = 7;

  typedef struct {
    longint unsigned when;
    cht_tb_frame     frame;
  } timed_frame_t;

  timed_frame_t schedule          [$];
  bit           isolation_metered;

  function void schedule_frame(longint unsigned when, cht_tb_frame frame);
    frame.not_before = when;
    schedule.push_back('{when, frame});
  endfunction

  function void queue_schedule();
    schedule.sort with (item.when);
    foreach (schedule[i]) queue_frame(schedule[i].frame);
    schedule.delete();
  endfunction

  // Wire time of a frame on a port of the build, in ticks at PRESCALE 1
  function real wire_ticks(int unsigned length);
    return real'(length + WIRE_OVERHEAD) * 8.0 * 480.0 / real'(cfg.line_rate_mbps);
  endfunction

  // Per-hop bound of Equation 7 of the traffic damping paper for a class
  // whose higher classes hold the bursts and rates given, plus the
  // transmission of one port byte limit, in ticks at PRESCALE 1
  function int unsigned equation7_delta(real higher_bursts, real equal_bursts, real higher_rate,
                                        int unsigned largest_lower);
    real line = real'(cfg.line_rate_mbps) / (8.0 * 480.0);  // bytes per tick
    real shortest = real'(MIN_FRAME + WIRE_OVERHEAD);
    real bound = (higher_bursts + equal_bursts - shortest + real'(largest_lower + WIRE_OVERHEAD)) /
        (line - higher_rate) + shortest / line;
    return int'($ceil(bound + real'(cht_tb_const("PORT_BYTE_LIMIT_RESET")) / line));
  endfunction

  task test_isolation();
    bit metered = $test$plusargs("isolation_meter");
    int unsigned egress = 0;
    int unsigned ingress[4] = '{1, 1, 2, 3};
    int unsigned classes[4] = '{0, 0, 0, 1};
    int unsigned rate = 32'(longint'(ISOLATION_PERIOD) * 65536 / ISOLATION_LENGTH);
    real burst_wire = 2.0 * real'(ISOLATION_LENGTH + WIRE_OVERHEAD);
    real contract = real'(ISOLATION_LENGTH + WIRE_OVERHEAD) / ISOLATION_PERIOD;
    int unsigned delta[2];
    int unsigned periods = 40;
    longint unsigned start;
    longint unsigned flood_time;
    int worst[4];
    int unsigned conforming_read;
    int unsigned misbehaving_read;
    string label = "";
    string suffix = "";

    // Class 0 (traffic class 7) holds streams 0 to 2, class 1 stream 3 below it
    delta[0] = equation7_delta(0.0, 3.0 * burst_wire, 0.0, cht_tb_const("MAX_FRAME_RESET"));
    delta[1] = equation7_delta(3.0 * burst_wire, burst_wire, 3.0 * contract,
                               cht_tb_const("MAX_FRAME_RESET"));

    default_streams();
    for (int s = 0; s < 4; s++) begin
      stream_cfg[s].latency_class = classes[s];
      regulate_stream(s, s, rate, 2 * ISOLATION_LENGTH, 1 << 29, 1);
    end
    for (int l = 0; l < 2; l++) set_delta(egress, l, delta[l]);
    for (int p = 1; p < 4; p++) set_link_delay(p, 50);
    if (metered) begin
      stream_cfg[0].meter_valid = 1;
      stream_cfg[0].meter       = ISOLATION_METER;
    end
    isolation_metered = metered;
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    // Shaped streams. Stream 0 and stream 1 share one shaper queue and one
    // upstream transmission queue, so their upstream age is the same fixed
    // 200 ticks and t1 of the previous hop rises with t5 along the queue.
    start = cycle + 500;
    for (int s = 0; s < 4; s++) begin
      longint unsigned when = start + $urandom_range(ISOLATION_PERIOD);
      int unsigned count = s == 0 ? 10 * periods : periods;
      for (int i = 0; i < count; i++) begin
        cht_tb_frame frame = shaped_frame(s, ingress[s], egress, ISOLATION_LENGTH, 1);
        frame.rx_age = s < 2 ? 50 : $urandom_range(150, 20);
        frame.desc.tag_delay = s < 2 ? 100 : $urandom_range(250);
        frame.expect_reason = s == 0 ? -1 : 0;
        schedule_frame(when, frame);
        when += s == 0 ? ISOLATION_PERIOD / 10 : ISOLATION_PERIOD + $urandom_range(160);
      end
    end

    // Best-effort flood from ingress port 1 at 95 % of the line rate of port 0,
    // so the port is overloaded by the shaped streams and its backlog still
    // drains soon after the test
    flood_time = start;
    while (flood_time < start + longint'(periods + 1) * ISOLATION_PERIOD) begin
      frame_spec_t spec = spec_default(1, egress);
      cht_tb_frame frame;
      spec.length_max = 1514;
      spec.tag        = 0;
      frame           = make_frame(spec);
      made.push_back(frame);
      schedule_frame(flood_time, frame);
      flood_time += longint'(wire_ticks(frame.data.size()) / 0.95);
    end
    queue_schedule();
    finish_test(2_000_000);

    // Shaper delay of every conforming frame against delta
    if (metered) begin
      label  = " with meter";
      suffix = "_metered";
    end
    foreach (worst[s]) worst[s] = -1;
    foreach (made[i]) begin
      cht_tb_frame frame = made[i];
      int unsigned stream = frame.desc.stream;
      int unsigned upstream_t1;
      int          delay;
      if (!frame.desc.stream_valid || stream > 3) continue;
      if (frame.state != FRAME_DELIVERED) continue;
      if (stream == 0) begin
        misbehaving_read++;
        continue;
      end
      upstream_t1 = frame.desc.rx_time - frame.desc.tag_delay - 50;
      delay = int'(frame.eligibility - upstream_t1);
      if (delay > worst[stream]) worst[stream] = delay;
      conforming_read++;
      check(delay <= int'(delta[classes[stream]]), $sformatf(
            "stream %0d handle 0x%04h: shaper delay %0d ticks, delta %0d",
            stream,
            frame.handle,
            delay,
            delta[classes[stream]]
            ));
    end
    check(conforming_read == 3 * periods, $sformatf(
          "%0d conforming frames read, %0d sent", conforming_read, 3 * periods));
    $display(
        "MEASURED isolation%s: stream 0 at ten times its contract, %0d of %0d frames read, %0d meter, %0d nonconforming and %0d residence discards; best-effort flood %0d buffer discards [make test, top_isolation%s_%s]",
        label, misbehaving_read, 10 * periods, reason_count[DROP_METER],
        reason_count[DROP_NONCONFORM], reason_count[DROP_RESIDENCE], reason_count[DROP_BUFFER],
        suffix, build);
    for (int s = 1; s < 4; s++)
      $display(
          "MEASURED isolation%s: conforming stream %0d, %0d frames, 0 drops, worst shaper delay %0d ticks against delta %0d [make test, top_isolation%s_%s]",
          label,
          s,
          periods,
          worst[s],
          delta[classes[s]],
          suffix,
          build
      );
  endtask

  // Meter 7 in drop mode: one window of 32 granules of 256 ticks that
  // admits 500 bytes, about two frames in 8,192 ticks, below the contract
  task police_isolation_meter();
    longint unsigned threshold = 2 * ISOLATION_LENGTH;
    if (!isolation_metered) return;
    apb_write("TBL_SELECT", 0, 32'(TBL_METER_CFG));
    apb_write("TBL_INDEX", 0, 4 * ISOLATION_METER);
    apb_write("TBL_DATA", 0, 8 << 2);
    apb_write("TBL_DATA", 1, 0);
    apb_write("TBL_DATA", 2, 2 << 2);
    apb_write("TBL_DATA", 3, 0);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
    apb_write("TBL_INDEX", 0, 4 * ISOLATION_METER + 1);
    apb_write("TBL_DATA", 0, 32'(threshold));
    apb_write("TBL_DATA", 1, 32'(threshold >> 32) | 32 << 18 | 1 << 24);
    apb_write("TBL_DATA", 2, 0);
    apb_write("TBL_DATA", 3, 0);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
  endtask

  // ===========================================================================
  // Isolation within the nonconforming allowance
  // ===========================================================================
  // Streams 0 and 1 share a shaper queue and an upstream transmission queue,
  // with delta 1,000 and 100-byte frames at one tick per byte and a burst of
  // one frame. Frame 2 of stream 0 left the upstream queue 100 - s ticks after
  // frame 1, s ticks ahead of its contract, so its SET is s ticks past its
  // t7 and it passes. Stream 1 entered the upstream queue in the same tick
  // and follows it here, so it takes the group time t7 + s. The test sends
  // s = 1 and s = 2 and checks the shaper delay of stream 1 against delta.

  task test_isolation_allowance();
    int unsigned ingress = 1;
    int unsigned egress = 2;
    int unsigned delta = 1000;
    int          worst = 0;

    default_streams();
    regulate_stream(0, 20, RATE_ONE, 100, 100_000, 1);
    regulate_stream(1, 21, RATE_ONE, 100, 100_000, 1);
    stream_cfg[1].latency_class = 0;
    set_delta(egress, 0, delta);
    set_link_delay(ingress, 0);
    priority_check.expect_nothing(
        "every frame is of a shaped stream of latency class 0, which leaves from class 7");
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    for (int slack = 1; slack <= 2; slack++) begin
      int unsigned upstream = vif.local_time + 100;
      int unsigned upstream_t1[3];
      int unsigned streams[3] = '{0, 0, 1};
      cht_tb_frame frames[3];
      upstream_t1[0] = upstream;
      upstream_t1[1] = upstream + 100 - slack;
      upstream_t1[2] = upstream + 100 - slack;
      foreach (frames[i]) begin
        frames[i]                 = shaped_frame(streams[i], ingress, egress, 100, 1);
        frames[i].fixed_times     = 1;
        frames[i].fixed_rx_time   = upstream_t1[i];
        frames[i].fixed_proc_time = upstream_t1[i] + 10 + 2 * i;
        frames[i].desc.tag_delay  = 0;
        frames[i].expect_reason   = 0;
        queue_frame(frames[i]);
      end
      drain(100_000);
      begin
        int delay = int'(frames[2].eligibility - upstream_t1[2]);
        $display(
            "allowance %0d: stream 0 eligible %0d ticks after its t7, stream 1 shaper delay %0d ticks, delta %0d",
            slack, int'(frames[1].eligibility - upstream_t1[1]) - int'(delta), delay, delta);
        if (delay > worst) worst = delay;
      end
      wait_cycles(2000);
    end
    finish_test(100_000);
    $display(
        "MEASURED conforming queue-mate behind a stream within the 2-tick allowance: worst shaper delay %0d ticks against delta %0d [make test, top_isolation_allowance_%s]",
        worst, delta, build);
    check(worst <= int'(delta), $sformatf(
          "conforming stream waited %0d ticks, delta %0d", worst, delta));
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "regulator_random":     test_regulator_random();
      "regulator_wrap":       test_regulator_wrap();
      "regulator_discards":   test_regulator_discards();
      "regulator_idle":       test_regulator_idle();
      "damper_tags":          test_damper_tags();
      "throughput_regulated": test_throughput_regulated();
      "isolation":            test_isolation();
      "isolation_allowance":  test_isolation_allowance();
      default:                super.run_test();
    endcase
  endtask

endclass
