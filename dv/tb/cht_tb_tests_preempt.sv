// =============================================================================
// cht_tb_tests_preempt.sv : frame preemption tests at the top level
// =============================================================================

class cht_tb_tests_preempt extends cht_tb_tests_step;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================
  // Each test names the preemptable classes and the gate list of its ports.
  // commit_tables writes them into the shadow bank, at bring-up and before
  // every swap of these tests. Ports keep PCP n to class n with no shaped
  // class unless a test says otherwise.

  localparam int PCP_IDENTITY = 24'hFA_C688;
  localparam int PRE_LEAD_NS = 400;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int BRING_UP_LARGE_NS = 250_000;
  localparam int BRING_UP_SMALL_NS = 60_000;

  typedef int int_pair_t[2];

  typedef struct {
    int unsigned     entries;
    int unsigned     mask     [16];
    bit              hold     [16];
    longint unsigned interval [16];
    longint unsigned cycle_ns;
    longint unsigned base;
    bit              enable;
  } pre_list_t;

  pre_list_t   pre_list    [MAX_PORTS];
  bit          pre_list_set[MAX_PORTS];
  int unsigned pre_mask    [MAX_PORTS];
  bit          pre_mask_set[MAX_PORTS];

  function pre_list_t make_list(int unsigned masks[$], bit holds[$],
                                longint unsigned intervals[$]);
    pre_list_t list;
    list.entries  = masks.size();
    list.cycle_ns = 0;
    list.base     = 0;
    list.enable   = 1;
    foreach (masks[i]) begin
      list.mask[i]     = masks[i];
      list.hold[i]     = holds[i];
      list.interval[i] = intervals[i];
      list.cycle_ns += intervals[i];
    end
    return list;
  endfunction

  // Offset of an entry's start within the cycle, and its length
  function longint unsigned entry_start(pre_list_t list, int unsigned entry);
    longint unsigned offset = 0;
    for (int e = 0; e < entry; e++) offset += list.interval[e];
    return offset;
  endfunction

  function longint unsigned entry_length(pre_list_t list, int unsigned entry);
    if (entry == list.entries - 1) return list.cycle_ns - entry_start(list, entry);
    return list.interval[entry];
  endfunction

  function int unsigned entry_at(pre_list_t list, longint unsigned offset);
    longint unsigned entry_end = 0;
    for (int e = 0; e < list.entries; e++) begin
      entry_end += list.interval[e];
      if (e == list.entries - 1 || offset < entry_end) return e;
    end
    return 0;
  endfunction

  // A list made active by the bring-up swap starts after the bring-up. Its
  // base is taken only once synchronized time runs, because it reads 0
  // before the first clock edge and a base from it would lie 2^44 ns in the
  // past, far beyond the 2^30 ns a list may start behind.
  task bring_up_base(output longint unsigned base);
    while (vif.sync_time_valid !== 1'b1) @(posedge vif.clk);
    base = vif.sync_time + (P == 16 ? BRING_UP_LARGE_NS : BRING_UP_SMALL_NS);
  endtask

  task check_list_ahead(longint unsigned base);
    check(vif.sync_time < base, $sformatf(
          "a gate list was made active %0d ns after its start time", vif.sync_time - base));
  endtask

  function void use_port(int unsigned port, int unsigned preemptable);
    pre_mask[port]     = preemptable;
    pre_mask_set[port] = 1;
  endfunction

  function void use_list(int unsigned port, pre_list_t list);
    pre_list[port]     = list;
    pre_list_set[port] = 1;
  endfunction

  // Strict classes with their preemptable bit, written whole
  task write_shaper_strict(int unsigned port, int unsigned preemptable);
    for (int c = 0; c < NUM_TC; c++) begin
      int unsigned data[4];
      data = '{32'((preemptable >> c) & 1) << 2, 0, 0, 0};
      table_write(TBL_SHAPER, port * NUM_TC + c, data);
    end
  endtask

  task write_list(int unsigned port, pre_list_t list);
    for (int e = 0; e < list.entries; e++) begin
      int unsigned data[4];
      data = '{(list.mask[e] & 8'hFF) | (32'(list.hold[e]) << 8), 32'(list.interval[e]), 0, 0};
      table_write(TBL_GATE, port * GATE_STRIDE + e, data);
    end
    gate_schedule_write(port, list.base, 32'(list.cycle_ns), list.entries - 1, list.enable);
    if (hold_keep_going)
      $display("port %0d schedule written (enable %0d) by %0d ns", port, list.enable,
               vif.sync_time);
    gate_timing_write(port, 8'hFF, PRE_LEAD_NS);
  endtask

  virtual task commit_tables();
    super.commit_tables();
    for (int p = 0; p < P; p++) begin
      if (pre_mask_set[p]) write_shaper_strict(p, pre_mask[p]);
      if (pre_list_set[p]) write_list(p, pre_list[p]);
    end
  endtask

  task port_plain(int unsigned port);
    apb_write("PORT_PCP_TC_MAP", port, PCP_IDENTITY);
    apb_write("PORT_TC_SHAPED", port, 0);
    set_edit_mode(port, EDIT_TRANSPARENT);
  endtask

  // Everything a swap makes active, written into the shadow bank
  task prepare_shadow();
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_cfg[index]) write_stream(index, stream_cfg[index]);
    commit_preemptable();
    commit_tables();
  endtask

  // Swap at once. first and last bound the synchronized time at which the
  // flip can take place, which the register file places within the write.
  task swap_command(output longint unsigned first, output longint unsigned last);
    first = vif.sync_time;
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
    last        = vif.sync_time + 4 * CLK_PS / 1000 + 1;
    shadow_bank = 1 - shadow_bank;
  endtask

  task swap_now(output longint unsigned first, output longint unsigned last);
    swap_command(first, last);
    swap_settle();
  endtask

  task swap_settle();
    int unsigned     status;
    longint unsigned start = cycle;
    forever begin
      apb_read("STATUS", 0, status);
      if (!swap_pending_now(status)) break;
      if (cycle - start > SWAP_WAIT_CYCLES)
        fail($sformatf("swap_pending still set %0d cycles after the swap", cycle - start));
      wait_cycles(64);
    end
  endtask

  task wait_sync(longint unsigned time_ns);
    while (vif.sync_time < time_ns) @(posedge vif.clk);
  endtask

  // Wire time of a number of bytes in core cycles, rounded up
  function int unsigned wire_cycles(int unsigned bytes);
    return (bytes * cht_tb_mac::BYTE_COST + cfg.line_rate_mbps - 1) / cfg.line_rate_mbps;
  endfunction

  function longint unsigned wire_ns(int unsigned bytes);
    return (longint'(bytes) * 8_000 + cfg.line_rate_mbps - 1) / cfg.line_rate_mbps;
  endfunction

  // The longest time the merge sublayer of the MAC model lets an express
  // frame wait for a preemptable frame: a fragment of at least 60 bytes,
  // sent in whole beats, one more beat in flight, and the mCRC and gap, or
  // the end of a frame with fewer than 64 bytes left and its gap
  function int unsigned mac_preemption_bytes();
    int unsigned fragment = (cht_tb_mac::FRAGMENT_LEAST + 7) / 8 * 8 + 8 + cht_tb_mac::MCRC +
        cht_tb_mac::GAP;
    int unsigned tail = cht_tb_mac::REMAINDER_LEAST + 7 + cht_tb_mac::GAP;
    return fragment > tail ? fragment : tail;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function cht_tb_frame plain_frame(int unsigned port, int unsigned pcp, int unsigned length);
    frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, $urandom_range(P - 1), port);
    cht_tb_frame frame;
    spec.pcp           = pcp;
    spec.tag           = 0;
    spec.length_min    = MIN_FRAME;
    spec.length_max    = 1514;
    spec.expect_reason = 0;
    frame              = make_frame(spec);
    resize_frame(frame, length);
    return frame;
  endfunction

  // Inserted by its start cycle, because the driver takes frames in order
  function void queue_at(cht_tb_frame frame, longint unsigned start);
    int index = send_queue.size();
    frame.not_before = start;
    frame.gap        = 0;
    while (index > 0 && send_queue[index-1].not_before > start) index--;
    send_queue.insert(index, frame);
  endfunction

  // A flood of one class, kept four frames ahead of the driver
  bit flood_on;

  task flood(int unsigned port, int unsigned pcp, int unsigned length_min,
             int unsigned length_max, int unsigned interval);
    longint unsigned next = cycle;
    while (flood_on) begin
      if (next < cycle + 4 * interval) begin
        queue_at(plain_frame(port, pcp, $urandom_range(length_max, length_min)), next);
        next += interval;
      end else wait_cycles(interval);
    end
  endtask

  function bit all_delivered(cht_tb_frame frames[$]);
    foreach (frames[i]) if (frames[i].state != FRAME_DELIVERED) return 0;
    return 1;
  endfunction

  task wait_delivered(cht_tb_frame frames[$], longint unsigned limit);
    longint unsigned start = cycle;
    while (!all_delivered(frames)) begin
      wait_cycles(64);
      if (cycle - start > limit)
        fail($sformatf("frames still in flight %0d cycles after their last was queued", limit));
    end
  endtask

  // ===========================================================================
  // Samples of every cycle
  // ===========================================================================
  // The harness calls on_clock through a handle of this class, so this
  // version runs in place of the environment's. It samples the cycle after
  // the environment has, with the same cycle number.

  typedef struct {
    longint unsigned show;
    longint unsigned accept;
    int unsigned     port;
    int unsigned     traffic_class;
    int unsigned     channel;
    bit              held;
  } dequeue_note_t;

  bit              pre_watch;
  dequeue_note_t   pre_dequeues [$];
  bit              request_open;
  longint unsigned request_show;

  function void on_clock();
    super.on_clock();
    if (vif.rst_n !== 1'b1) begin
      request_open = 0;
      return;
    end
    if (pre_watch) watch_dequeues();
    if (hold_watch) watch_hold();
    if (line_watch) watch_windows();
  endfunction

  function void watch_dequeues();
    if (!vif.dequeue_valid) begin
      request_open = 0;
      return;
    end
    if (!request_open) begin
      request_open = 1;
      request_show = cycle;
    end
    if (vif.dequeue_ready) begin
      dequeue_note_t note;
      note.show          = request_show;
      note.accept        = cycle;
      note.port          = vif.dequeue.port;
      note.traffic_class = vif.dequeue.traffic_class;
      note.channel       = vif.dequeue.channel;
      note.held          = vif.hold_request[vif.dequeue.port] === 1'b1;
      pre_dequeues.push_back(note);
      request_open = 0;
    end
  endfunction

  // Dequeues of one port and class in order, which is the order of its
  // frames, because a transmission queue is served first in, first out
  function void class_dequeues(int unsigned port, int unsigned traffic_class,
                               ref dequeue_note_t notes[$]);
    notes.delete();
    foreach (pre_dequeues[i])
    if (pre_dequeues[i].port == port && pre_dequeues[i].traffic_class == traffic_class)
      notes.push_back(pre_dequeues[i]);
  endfunction

  // Frames of one class in the order of their acceptance
  function void class_frames(cht_tb_frame frames[$], int unsigned traffic_class,
                             ref cht_tb_frame picked[$]);
    picked.delete();
    foreach (frames[i]) begin
      int at;
      if (frames[i].desc.pcp != traffic_class) continue;
      at = picked.size();
      while (at > 0 && picked[at-1].accept_cycle > frames[i].accept_cycle) at--;
      picked.insert(at, frames[i]);
    end
  endfunction

  // Frames of a class leave whole, once each, in the order they came
  function void check_class_order(cht_tb_frame frames[$], string what);
    for (int i = 0; i < frames.size(); i++) begin
      check(frames[i].state == FRAME_DELIVERED && frames[i].on_wire != null, $sformatf(
            "%s frame %0d (handle 0x%04h) was not delivered", what, i, frames[i].handle));
      if (i == 0) continue;
      check(frames[i].on_wire.first.cycle > frames[i-1].on_wire.last.cycle, $sformatf(
            "%s frame %0d (handle 0x%04h) starts in cycle %0d, before frame %0d ends in cycle %0d",
            what, i, frames[i].handle, frames[i].on_wire.first.cycle, i - 1,
            frames[i-1].on_wire.last.cycle));
    end
  endfunction

  // ===========================================================================
  // Hold levels against the programmed lists
  // ===========================================================================
  // Each run is a list in force on synchronized time from start to stop,
  // whose cycles count from origin. When sync_time first reaches an entry's
  // start in cycle j, hold_request shows its level from cycle j + 7 (section
  // 13.5), so the level of cycle c is that of the list at sync_time of cycle
  // c - 7. A list catching up on a start time in the past is left free.

  localparam int HOLD_LATENCY = 7;

  typedef struct {
    pre_list_t       list;
    longint unsigned origin;
    longint unsigned start;
    longint unsigned stop;
  } hold_run_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  bit              hold_watch;
  int unsigned     hold_port;
  hold_run_t       hold_runs       [$];
  span_t           hold_free_ns    [$];
  span_t           hold_free_cycles[$];
  longint unsigned hold_sync       [16];
  bit              hold_valid      [16];
  bit              hold_seen;
  bit              hold_keep_going;
  longint unsigned hold_mismatches;
  bit              hold_level_q;
  longint unsigned hold_change     [2];
  bit              hold_change_set [2];
  longint unsigned hold_judged;
  longint unsigned hold_edges;
  longint unsigned hold_edges_timed;
  int              hold_fastest;
  int              hold_slowest;

  function int run_level(hold_run_t run, longint unsigned time_ns);
    return run.list.hold[entry_at(run.list, (time_ns - run.origin) % run.list.cycle_ns)];
  endfunction

  function int level_at(longint unsigned time_ns);
    foreach (hold_free_ns[i])
    if (time_ns >= hold_free_ns[i].first && time_ns < hold_free_ns[i].last) return -1;
    for (int i = hold_runs.size() - 1; i >= 0; i--)
    if (time_ns >= hold_runs[i].start && time_ns < hold_runs[i].stop)
      return run_level(hold_runs[i], time_ns);
    return 0;
  endfunction

  function bit cycle_free(longint unsigned at);
    foreach (hold_free_cycles[i])
    if (at >= hold_free_cycles[i].first && at <= hold_free_cycles[i].last) return 1;
    return 0;
  endfunction

  // Cycles that a list started in the past takes to catch up, one entry
  // per fetch at most 2 x CFG.ports + 6 cycles apart, plus two entries
  function longint unsigned catchup_cycles(hold_run_t run, longint unsigned now_ns);
    longint unsigned passed = (now_ns - run.origin) / run.list.cycle_ns + 2;
    return passed * run.list.entries * (2 * P + 6) + 40;
  endfunction

  function void watch_hold();
    int              slot = int'(cycle % 16);
    bit              level = vif.hold_request[hold_port] === 1'b1;
    longint unsigned now_ns = vif.sync_time;
    int              level_before;
    int              level_after;

    // Levels of the list on synchronized time change here
    if (hold_valid[(cycle-1)%16] && vif.sync_time_valid) begin
      level_before = level_at(hold_sync[(cycle-1)%16]);
      level_after  = level_at(now_ns);
      if (level_before >= 0 && level_after >= 0 && level_before != level_after) begin
        hold_change[level_after]     = cycle;
        hold_change_set[level_after] = 1;
      end
    end

    // A return of the valid bit restarts every list at its base time
    if (!hold_valid[(cycle-1)%16] && vif.sync_time_valid && hold_runs.size() != 0) begin
      span_t span;
      span.first = cycle;
      span.last  = cycle + catchup_cycles(hold_runs[$], now_ns);
      hold_free_cycles.push_back(span);
    end

    hold_sync[slot]  = now_ns;
    hold_valid[slot] = vif.sync_time_valid;

    // Each observed change against the latest change of the list to its level
    if (hold_seen && level != hold_level_q) begin
      hold_edges++;
      if (hold_keep_going)
        $display("hold edge to %0d in cycle %0d at %0d ns", level, cycle, now_ns);
      if (hold_change_set[level] && cycle - hold_change[level] <= 32 && !cycle_free(cycle)) begin
        int latency = int'(cycle - hold_change[level]);
        hold_edges_timed++;
        if (latency < hold_fastest) hold_fastest = latency;
        if (latency > hold_slowest) hold_slowest = latency;
      end
    end
    hold_level_q = level;
    hold_seen    = 1;

    // A low valid bit reaches the request within a cycle of a level, so the
    // cycles around it are judged only where all of them are low
    if (cycle < 32 || cycle_free(cycle)) return;
    begin
      int slot_seen = int'((cycle - HOLD_LATENCY) % 16);
      int invalid = 0;
      int wanted;
      for (int back = HOLD_LATENCY - 1; back <= HOLD_LATENCY + 2; back++)
      if (!hold_valid[(cycle-back)%16]) invalid++;
      if (invalid == 4) wanted = 0;
      else if (invalid != 0) return;
      else wanted = level_at(hold_sync[slot_seen]);
      if (wanted < 0) return;
      hold_judged++;
      if (int'(level) != wanted) begin
        string text = $sformatf(
            "hold_request[%0d] is %0d in cycle %0d, the list gives %0d at %0d ns in cycle %0d",
            hold_port, level, cycle, wanted, hold_sync[slot_seen], cycle - HOLD_LATENCY);
        if (!hold_keep_going) fail(text);
        if (hold_mismatches++ < 40) $display("hold mismatch: %s", text);
      end
    end
  endfunction

  function void hold_watch_start(int unsigned port);
    hold_port        = port;
    hold_watch       = 1;
    hold_keep_going  = $test$plusargs("hold_keep_going");
    hold_fastest     = 1 << 30;
    hold_edges       = 0;
    hold_edges_timed = 0;
    hold_judged      = 0;
    hold_slowest     = -1;
    hold_seen        = 0;
    for (int i = 0; i < 16; i++) hold_valid[i] = 0;
  endfunction

  function void add_run(pre_list_t list, longint unsigned origin, longint unsigned start);
    hold_run_t run;
    run.list   = list;
    run.origin = origin;
    run.start  = start;
    run.stop   = NEVER;
    hold_runs.push_back(run);
  endfunction

  // Waits for a point inside an entry of the running list, swaps to the
  // prepared bank, and ends the run where the swap takes effect: at the end
  // of the cycle, or of the next one when the swap falls in the last entry
  // (section 10.7). A swap too close to the start of the last entry to tell
  // fails the test, because it says nothing. The next list, when it runs,
  // takes over at that point.
  task swap_in_entry(int unsigned entry, pre_list_t next, output longint unsigned boundary);
    hold_run_t       run = hold_runs[$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned cycle_start;
    longint unsigned last_start;
    longint unsigned low = entry_start(run.list, entry) + entry_length(run.list, entry) / 4;
    longint unsigned high = entry_start(run.list, entry) + entry_length(run.list, entry) / 2;
    forever begin
      longint unsigned offset = (vif.sync_time - run.origin) % run.list.cycle_ns;
      if (offset >= low && offset < high) break;
      @(posedge vif.clk);
    end
    swap_command(first, last);
    cycle_start = run.origin + (first - run.origin) / run.list.cycle_ns * run.list.cycle_ns;
    last_start  = cycle_start + entry_start(run.list, run.list.entries - 1);
    if (last + 50 < last_start) boundary = cycle_start + run.list.cycle_ns;
    else if (first > last_start + 50) boundary = cycle_start + 2 * run.list.cycle_ns;
    else
      fail($sformatf(
           "swap from %0d to %0d ns too close to the last entry at %0d ns", first, last, last_start));
    hold_runs[$].stop = boundary;
    if (next.enable) add_run(next, boundary, boundary);
    swap_settle();
    $display("swap from %0d to %0d ns in entry %0d, the list changes at %0d ns", first, last,
             entry, boundary);
  endtask

  // HOLD_STATUS read where the level is steady for a while on both sides
  longint unsigned hold_status_reads;

  task check_hold_status();
    for (int tries = 0; tries < 400; tries++) begin
      longint unsigned now_ns = vif.sync_time;
      int              level = level_at(now_ns);
      if (level >= 0 && level_at(now_ns - 200) == level && level_at(now_ns + 600) == level &&
          !cycle_free(cycle)) begin
        int unsigned data;
        apb_read("HOLD_STATUS", 0, data);
        check(data == (32'(level) << hold_port), $sformatf(
              "HOLD_STATUS reads 0x%08h at %0d ns, the list gives level %0d on port %0d", data,
              now_ns, level, hold_port));
        hold_status_reads++;
        return;
      end
      wait_cycles(40);
    end
    fail("no steady hold level to read HOLD_STATUS in");
  endtask

  // ===========================================================================
  // Express latency beside preemptable line-rate traffic
  // ===========================================================================
  // Port 1 takes express frames of 64 bytes from shaped stream 0 (latency
  // class 0, so class 7), each alone, with its key 300 ticks after arrival.
  // Class 0 is preemptable. The delay from the eligibility time that the
  // model gives to the MAC's acceptance of the first beat (t2) is measured
  // three times: with the express frames alone, beside a flood of 1,518-byte
  // frames of class 0 slightly above the line rate, and after a swap that
  // makes class 0 express again with the flood still running. A tick is one
  // core cycle at the reset PRESCALE.
  //
  // The worst delay beside the flood may exceed the worst alone by the MAC
  // model's preemption latency and by the dequeue spacing of section 10.2
  // (3 cycles after an accepted dequeue of the port, plus 2 for a request
  // of the other channel that is already shown).

  localparam int LATENCY_PORT = 1;
  localparam int LATENCY_SPACING = 5;

  task latency_burst(int unsigned count, ref cht_tb_frame frames[$]);
    longint unsigned start = cycle + 200;
    for (int i = 0; i < count; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), LATENCY_PORT);
      cht_tb_frame frame;
      spec.stream        = 0;
      spec.length_max    = MIN_FRAME;
      spec.tag           = 0;
      spec.expect_reason = 0;
      spec.proc_lead     = 300;
      frame              = make_frame(spec);
      start += $urandom_range(1_000, 600);
      queue_at(frame, start);
      frames.push_back(frame);
    end
  endtask

  function int worst_delay(cht_tb_frame frames[$], string phase, output int unsigned mac_wait);
    int worst = -1;
    mac_wait = 0;
    foreach (frames[i]) begin
      int delay = int'(frames[i].t2 - frames[i].eligibility);
      check(frames[i].state == FRAME_DELIVERED && frames[i].channel == 0, $sformatf(
            "%s: express handle 0x%04h in state %s on channel %0d", phase, frames[i].handle,
            frames[i].state.name(), frames[i].channel));
      check(delay > 0, $sformatf("%s: handle 0x%04h sent %0d ticks from its eligibility", phase,
                                 frames[i].handle, delay));
      if (delay > worst) worst = delay;
      if (frames[i].on_wire.first.cycle - frames[i].on_wire.offered_cycle > mac_wait)
        mac_wait = int'(frames[i].on_wire.first.cycle - frames[i].on_wire.offered_cycle);
    end
    return worst;
  endfunction

  task test_preempt_express_latency();
    cht_tb_frame     alone     [$];
    cht_tb_frame     preempted [$];
    cht_tb_frame     whole     [$];
    int              worst     [3];
    int unsigned     mac_wait  [3];
    longint unsigned pauses;
    longint unsigned first;
    longint unsigned last;
    int unsigned     preemption = wire_cycles(mac_preemption_bytes());
    int              bound;

    use_port(LATENCY_PORT, 8'h01);
    bring_up();
    set_edit_mode(LATENCY_PORT, EDIT_TRANSPARENT);
    pbuf.latency_min  = 16;
    pbuf.latency_max  = 16;
    mac.stall_percent = 0;

    latency_burst(30, alone);
    wait_delivered(alone, 200_000);
    worst[0] = worst_delay(alone, "alone", mac_wait[0]);

    // Flood at 97 % of the wire time of a 1,538-byte wire frame per frame
    flood_on = 1;
    fork
      flood(LATENCY_PORT, 0, 1518, 1518, wire_cycles(1538) * 97 / 100);
    join_none
    wait_cycles(3_000);
    pauses = mac.pauses[LATENCY_PORT];
    latency_burst(50, preempted);
    wait_delivered(preempted, 400_000);
    pauses = mac.pauses[LATENCY_PORT] - pauses;
    worst[1] = worst_delay(preempted, "beside preemptable frames", mac_wait[1]);

    use_port(LATENCY_PORT, 8'h00);
    prepare_shadow();
    swap_now(first, last);
    wait_cycles(3_000);
    latency_burst(30, whole);
    wait_delivered(whole, 400_000);
    worst[2] = worst_delay(whole, "every class express", mac_wait[2]);
    flood_on = 0;

    bound = worst[0] + int'(preemption) + LATENCY_SPACING;
    $display(
        "MEASURED express latency, eligibility to first beat at the MAC, port %0d: alone %0d cycles, beside 1,518-byte preemptable frames at line rate %0d cycles (bound %0d = %0d + MAC preemption %0d + dequeue spacing %0d), every class express %0d cycles [make test, top_preempt_express_latency_%s]",
        LATENCY_PORT, worst[0], worst[1], bound, worst[0], preemption, LATENCY_SPACING, worst[2],
        build);
    $display(
        "MEASURED longest wait of an express frame offered to the MAC: alone %0d, beside preemptable frames %0d, every class express %0d cycles, %0d preemptions [make test, top_preempt_express_latency_%s]",
        mac_wait[0], mac_wait[1], mac_wait[2], pauses, build);
    check(worst[1] <= bound, $sformatf(
          "worst express delay %0d cycles beside preemptable frames, bound %0d", worst[1], bound));
    check(pauses >= preempted.size() / 4, $sformatf(
          "only %0d preemptions for %0d express frames", pauses, preempted.size()));
    check(worst[2] > bound, $sformatf(
          "with every class express the worst delay is %0d cycles, within the preemption bound %0d, so the run shows no whole-frame wait",
          worst[2], bound));
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Hold timing across swaps, a list start in the past and idle
  // ===========================================================================
  // Port 2 sends preemptable class 0 and express classes 6 and 7. Each list
  // has a window of class 7 alone, and the hold levels change around it.
  //   A  from wait, entry 0 held and protected, the last entry held ahead
  //      of it
  //   B  no hold, swapped in while A holds; A's last entry holds up to B
  //   C  entry 0 held and protected, swapped in from B at B's cycle end
  //   off, swapped in while C holds, so the port returns to idle
  //   C again, with its start time 2.4 cycles in the past
  //   a step of synchronized time with the valid bit low for 200 cycles
  //   off again
  // hold_request is judged in every cycle against the lists, and HOLD_STATUS
  // where the level is steady. Light traffic runs on both channels, with
  // class 0 frames short enough for the shortest window of class 0.

  localparam int HOLD_PORT = 2;

  task hold_traffic(longint unsigned span_cycles);
    longint unsigned start = cycle;
    for (longint unsigned at = start + 100; at < start + span_cycles;
         at += $urandom_range(P == 16 ? 1_500 : 4_000, P == 16 ? 500 : 1_500)) begin
      case ($urandom_range(2))
        0: queue_at(plain_frame(HOLD_PORT, 0, $urandom_range(P == 16 ? 1_500 : 500, 200)), at);
        1: queue_at(plain_frame(HOLD_PORT, 6, $urandom_range(300, MIN_FRAME)), at);
        default: queue_at(plain_frame(HOLD_PORT, 7, $urandom_range(300, MIN_FRAME)), at);
      endcase
    end
  endtask

  task test_preempt_hold_timing();
    pre_list_t       list_a;
    pre_list_t       list_b;
    pre_list_t       list_c;
    pre_list_t       list_off;
    longint unsigned first;
    longint unsigned last;
    longint unsigned boundary;

    list_a = make_list('{8'h80, 8'hFF, 8'hFF}, '{1, 0, 1}, '{2_000, 3_000, 1_000});
    list_b = make_list('{8'hFF, 8'h80}, '{0, 0}, '{2_500, 2_500});
    list_c = make_list('{8'h80, 8'hFF, 8'hFF}, '{1, 0, 0}, '{1_500, 2_500, 1_000});
    list_off = list_b;
    list_off.enable = 0;

    use_port(HOLD_PORT, 8'h01);
    bring_up();
    port_plain(HOLD_PORT);
    pbuf.latency_min = 2;
    pbuf.latency_max = 16;
    hold_watch_start(HOLD_PORT);

    // A from wait, with its start after the bank is written
    list_a.base = vif.sync_time + 60_000;
    use_list(HOLD_PORT, list_a);
    prepare_shadow();
    swap_now(first, last);
    check(last + 1_000 < list_a.base, $sformatf(
          "list A was made active at %0d ns, after its start time %0d ns", last, list_a.base));
    $display("list A starts at %0d ns", list_a.base);
    add_run(list_a, list_a.base, list_a.base);
    hold_traffic(P == 16 ? 200_000 : 300_000);
    wait_sync(list_a.base + 300);
    check_hold_status();
    wait_sync(list_a.base + 2_300);
    check_hold_status();

    // B while A holds in its entry 0
    use_list(HOLD_PORT, list_b);
    prepare_shadow();
    swap_in_entry(0, list_b, boundary);
    wait_sync(boundary + 2 * list_b.cycle_ns + 200);
    check_hold_status();

    // C from B's cycle end
    use_list(HOLD_PORT, list_c);
    prepare_shadow();
    swap_in_entry(0, list_c, boundary);
    wait_sync(boundary + 200);
    check_hold_status();

    // Back to idle at the end of a cycle of C whose entry 0 holds
    use_list(HOLD_PORT, list_off);
    prepare_shadow();
    swap_in_entry(0, list_off, boundary);
    wait_sync(boundary + 1_000);
    check_hold_status();

    // C with a start time in the past, caught up after the swap
    list_c.base = vif.sync_time - 12 * list_c.cycle_ns / 5;
    use_list(HOLD_PORT, list_c);
    prepare_shadow();
    begin
      span_t span;
      span.first = vif.sync_time;
      span.last  = NEVER;
      hold_free_ns.push_back(span);
      add_run(list_c, list_c.base, span.first);
      swap_command(first, last);
      hold_free_ns[$].last = last + catchup_cycles(hold_runs[$], last) * CLK_PS / 1000 + 200;
    end
    $display("swap from %0d to %0d ns to a list started at %0d ns", first, last, list_c.base);
    swap_settle();
    wait_sync(last + 2 * list_c.cycle_ns);
    check_hold_status();

    // A step of synchronized time while C holds in its entry 0
    forever begin
      longint unsigned offset = (vif.sync_time - list_c.base) % list_c.cycle_ns;
      if (offset > 300 && offset < 700) break;
      @(posedge vif.clk);
    end
    vif.sync_step_ns      = 1_700;
    vif.sync_step_invalid = 200;
    vif.sync_step_requests++;
    wait_cycles(300);
    wait_sync(vif.sync_time + 2 * list_c.cycle_ns);
    check_hold_status();

    // Idle again
    use_list(HOLD_PORT, list_off);
    prepare_shadow();
    swap_in_entry(1, list_off, boundary);
    wait_sync(boundary + 2_000);
    check_hold_status();
    hold_watch = 0;

    $display(
        "MEASURED hold_request on port %0d: %0d cycles judged, %0d edges, %0d timed from the list's change at %0d to %0d cycles (specified %0d), HOLD_STATUS read %0d times [make test, top_preempt_hold_timing_%s]",
        HOLD_PORT, hold_judged, hold_edges, hold_edges_timed, hold_fastest, hold_slowest,
        HOLD_LATENCY, hold_status_reads, build);
    check(hold_mismatches == 0, $sformatf("%0d cycles of hold_request differ from the lists",
                                          hold_mismatches));
    check(hold_edges_timed >= 12, $sformatf("only %0d hold edges timed", hold_edges_timed));
    check(hold_fastest == HOLD_LATENCY && hold_slowest == HOLD_LATENCY, $sformatf(
          "hold_request changed %0d to %0d cycles after its list, specified %0d", hold_fastest,
          hold_slowest, HOLD_LATENCY));
    finish_test(1_000_000);
  endtask

  // ===========================================================================
  // Held channel, then release
  // ===========================================================================
  // Port 1 runs the list of the review case: entry 0 holds the preemptable
  // MAC while classes 0, 1 and 7 are open, entry 1 releases it for classes
  // 0 and 1 alone, and entry 2 is the window of express class 7. Class 0
  // carries 1,518-byte frames and class 1 frames of 64 to 1,000 bytes, both
  // preemptable and backlogged, so frames are dequeued during every hold and
  // wait at the MAC. Class 7 carries 64-byte express frames. Every
  // preemptable frame must lie inside entry 1 on the wire, which holds only
  // when the bytes held at the release stay in the projection, and the
  // express frames must never wait for a preemptable one.

  localparam int RELEASE_PORT = 1;

  typedef struct {
    cht_tb_frame     frame;
    bit              held;
    longint unsigned window;
  } release_note_t;

  task test_preempt_hold_release();
    int unsigned     scale = P == 16 ? 1 : 4;
    pre_list_t       list;
    cht_tb_frame     frames      [$];
    cht_tb_frame     picked      [$];
    release_note_t   preemptable [$];
    dequeue_note_t   notes       [$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned beat_ns = wire_ns(8);
    int unsigned     held_windows = 0;
    int unsigned     express_in_hold = 0;
    longint unsigned held_count = 0;
    longint unsigned span;

    list = make_list('{8'h83, 8'h03, 8'h80}, '{1, 0, 0},
                     '{3_000 * scale, 2_000 * scale, 2_000 * scale});
    use_port(RELEASE_PORT, 8'h03);
    bring_up();
    port_plain(RELEASE_PORT);
    pbuf.latency_min = 2;
    pbuf.latency_max = 16;
    pre_watch        = 1;

    list.base = vif.sync_time + 60_000;
    use_list(RELEASE_PORT, list);
    prepare_shadow();
    swap_now(first, last);
    check(last + 1_000 < list.base, "the list was made active after its start time");
    wait_sync(list.base);

    // Ten list cycles of offered traffic
    span = 10 * list.cycle_ns * 1000 / CLK_PS;
    for (int i = 0; i < 10; i++) begin
      cht_tb_frame frame = plain_frame(RELEASE_PORT, 0, 1518);
      queue_at(frame, cycle + span * i / 10);
      frames.push_back(frame);
    end
    for (int i = 0; i < 30; i++) begin
      cht_tb_frame frame = plain_frame(RELEASE_PORT, 1, $urandom_range(1_000, MIN_FRAME));
      queue_at(frame, cycle + span * i / 30);
      frames.push_back(frame);
    end
    for (int i = 0; i < 60; i++) begin
      cht_tb_frame frame = plain_frame(RELEASE_PORT, 7, MIN_FRAME);
      queue_at(frame, cycle + span * i / 60 + $urandom_range(100));
      frames.push_back(frame);
    end
    wait_delivered(frames, 2_000_000);

    // Nothing lost, duplicated or reordered within a class
    for (int c = 0; c < NUM_TC; c++) begin
      class_frames(frames, c, picked);
      if (picked.size() == 0) continue;
      check_class_order(picked, $sformatf("class %0d", c));
      foreach (picked[i])
      check(picked[i].channel == (c == 7 ? 0 : 1), $sformatf(
            "class %0d handle 0x%04h left on channel %0d", c, picked[i].handle,
            picked[i].channel));
    end

    // Preemptable frames inside entry 1, and those dequeued during a hold
    for (int c = 0; c < 2; c++) begin
      class_frames(frames, c, picked);
      class_dequeues(RELEASE_PORT, c, notes);
      check(notes.size() == picked.size(), $sformatf(
            "class %0d: %0d dequeues for %0d frames", c, notes.size(), picked.size()));
      foreach (picked[i]) begin
        cht_tb_wire_record record = picked[i].on_wire;
        longint unsigned   cycle_start = list.base +
            (record.first.sync - list.base) / list.cycle_ns * list.cycle_ns;
        longint unsigned   open = cycle_start + list.interval[0];
        longint unsigned   close = open + list.interval[1];
        release_note_t     note;
        int                at = preemptable.size();
        check(record.first.sync >= open && record.last.sync <= close + beat_ns, $sformatf(
              "class %0d handle 0x%04h on the wire from %0d to %0d ns, entry 1 from %0d to %0d ns",
              c, picked[i].handle, record.first.sync, record.last.sync, open, close));
        if (notes[i].held) held_count++;
        note.frame  = picked[i];
        note.held   = notes[i].held;
        note.window = (record.first.sync - list.base) / list.cycle_ns;
        while (at > 0 && preemptable[at-1].frame.on_wire.first.cycle > record.first.cycle) at--;
        preemptable.insert(at, note);
      end
    end

    // Windows whose first frame was dequeued during the hold and which sent
    // a further frame after it
    for (int i = 1; i < preemptable.size(); i++)
    if (preemptable[i].window == preemptable[i-1].window &&
          (i == 1 || preemptable[i-2].window != preemptable[i-1].window) && preemptable[i-1].held)
      held_windows++;

    // Express frames never wait for a preemptable one
    class_frames(frames, 7, picked);
    foreach (picked[i]) begin
      cht_tb_wire_record record = picked[i].on_wire;
      longint unsigned   offset = (record.first.sync - list.base) % list.cycle_ns;
      if (offset < list.interval[0]) express_in_hold++;
      foreach (preemptable[k]) begin
        cht_tb_wire_record other = preemptable[k].frame.on_wire;
        check(other.last.cycle < record.offered_cycle || other.first.cycle > record.first.cycle,
              $sformatf(
              "express handle 0x%04h waited from cycle %0d to %0d beside preemptable handle 0x%04h",
              picked[i].handle, record.offered_cycle, record.first.cycle,
              preemptable[k].frame.handle));
      end
    end

    $display(
        "MEASURED held channel on port %0d: %0d preemptable frames dequeued during a hold, %0d release windows sent a further frame after a held one, every preemptable frame inside its window, %0d express frames sent during holds and none waited for a preemptable frame [make test, top_preempt_hold_release_%s]",
        RELEASE_PORT, held_count, held_windows, express_in_hold, build);
    check(held_count >= 5, $sformatf("only %0d frames dequeued during a hold", held_count));
    check(held_windows >= 3, $sformatf(
          "only %0d release windows sent a frame after a held one", held_windows));
    check(express_in_hold >= 5, $sformatf("only %0d express frames during holds", express_in_hold));
    finish_test(1_000_000);
  endtask

  // ===========================================================================
  // A class moved between channels under a 64-byte flood
  // ===========================================================================
  // Port 3 floods 64-byte frames of preemptable class 0 at the line rate.
  // Class 5 carries frames of 200 to 1,500 bytes in bursts, and six swaps
  // move it between the channels while its frames are in flight. Its frames
  // must never pass each other on the wire. After a move to the express
  // channel, whose count and queue are empty, its first selection must come
  // no later than the first that section 10.2 allows from the cycle after
  // the frame_sent pulse of its last frame on the old channel, and not
  // before that cycle (section 13.4). The pulse is taken in the cycle in
  // which the MAC accepts the last beat. A move to the preemptable channel
  // waits also for that channel's byte limit, so it is measured and held to
  // the limit's wire time on top.

  localparam int MOVE_PORT = 3;
  localparam int MOVE_CLASS = 5;
  localparam int MOVE_SELECTABLE = 1;
  localparam int MOVE_BYTE_LIMIT = 3_000;

  function longint unsigned earliest_selection(longint unsigned from, int unsigned port);
    longint unsigned at = from;
    bit              moved;
    do begin
      moved = 0;
      foreach (pre_dequeues[i]) begin
        if (pre_dequeues[i].show <= at && at <= pre_dequeues[i].accept) begin
          at    = pre_dequeues[i].accept + 1;
          moved = 1;
        end
        if (pre_dequeues[i].port == port && pre_dequeues[i].accept < at &&
            pre_dequeues[i].accept + 3 >= at) begin
          at    = pre_dequeues[i].accept + 4;
          moved = 1;
        end
      end
    end while (moved);
    return at;
  endfunction

  task test_preempt_channel_move();
    cht_tb_frame     moved  [$];
    cht_tb_frame     picked [$];
    dequeue_note_t   notes  [$];
    longint unsigned first;
    longint unsigned last;
    int unsigned     judged [2];
    int              slowest[2];
    int unsigned     loose = MOVE_SELECTABLE + wire_cycles(MOVE_BYTE_LIMIT + 1_538) + 16;

    use_port(MOVE_PORT, 8'h01 | (1 << MOVE_CLASS));
    bring_up();
    port_plain(MOVE_PORT);
    apb_write("PORT_BYTE_LIMIT", MOVE_PORT, MOVE_BYTE_LIMIT);
    pbuf.latency_min = 2;
    pbuf.latency_max = 16;
    pre_watch        = 1;

    flood_on         = 1;
    fork
      flood(MOVE_PORT, 0, MIN_FRAME, MIN_FRAME, wire_cycles(MIN_FRAME + WIRE_OVERHEAD));
    join_none
    wait_cycles(2_000);

    for (int round = 0; round < 6; round++) begin
      int unsigned count_before;
      pre_mask[MOVE_PORT] ^= 1 << MOVE_CLASS;
      prepare_shadow();
      for (int i = 0; i < 6; i++) begin
        cht_tb_frame frame = plain_frame(MOVE_PORT, MOVE_CLASS, $urandom_range(1_500, 200));
        queue_at(frame, cycle + 20 * i);
        moved.push_back(frame);
      end
      count_before = 0;
      foreach (pre_dequeues[i]) if (pre_dequeues[i].traffic_class == MOVE_CLASS) count_before++;
      forever begin
        int unsigned now_count = 0;
        foreach (pre_dequeues[i]) if (pre_dequeues[i].traffic_class == MOVE_CLASS) now_count++;
        if (now_count >= count_before + 2) break;
        wait_cycles(8);
      end
      swap_now(first, last);
      wait_cycles($urandom_range(6_000, 3_000));
    end
    wait_delivered(moved, 400_000);
    flood_on = 0;

    // One order on the wire across both channels
    class_frames(moved, MOVE_CLASS, picked);
    check_class_order(picked, $sformatf("class %0d", MOVE_CLASS));
    class_dequeues(MOVE_PORT, MOVE_CLASS, notes);
    check(notes.size() == picked.size(), $sformatf(
          "class %0d: %0d dequeues for %0d frames", MOVE_CLASS, notes.size(), picked.size()));

    slowest = '{-1, -1};
    for (int i = 1; i < picked.size(); i++) begin
      longint unsigned sent;
      longint unsigned selected;
      longint unsigned allowed;
      int unsigned     to_channel = picked[i].channel;
      if (picked[i].channel == picked[i-1].channel) continue;
      check(notes[i].channel == to_channel, "dequeue and read request differ in channel");
      sent     = picked[i-1].on_wire.last.cycle;
      selected = notes[i].show - 1;
      check(selected >= sent + MOVE_SELECTABLE, $sformatf(
            "class %0d selected on channel %0d in cycle %0d, its frame on the old channel ended in cycle %0d",
            MOVE_CLASS, to_channel, selected, sent));
      // Judged only when the frame waited in its queue by then
      if (picked[i].accept_cycle + 200 > sent) continue;
      judged[to_channel]++;
      if (int'(selected - sent) > slowest[to_channel]) slowest[to_channel] = int'(selected - sent);
      if (to_channel == 0) begin
        allowed = earliest_selection(sent + MOVE_SELECTABLE, MOVE_PORT);
        check(selected <= allowed, $sformatf(
              "class %0d selected on the express channel in cycle %0d, its last preemptable frame ended in cycle %0d and the port could select from cycle %0d",
              MOVE_CLASS, selected, sent, allowed));
      end else begin
        check(selected <= sent + loose, $sformatf(
              "class %0d selected on the preemptable channel %0d cycles after its last express frame ended, limit %0d",
              MOVE_CLASS, selected - sent, loose));
      end
    end
    $display(
        "MEASURED class %0d moved between channels beside a 64-byte flood on port %0d: %0d frames in order, %0d moves to express judged (slowest %0d cycles from frame_sent to selection), %0d moves to preemptable judged (slowest %0d cycles, limit %0d) [make test, top_preempt_channel_move_%s]",
        MOVE_CLASS, MOVE_PORT, picked.size(), judged[0], slowest[0], judged[1], slowest[1], loose,
        build);
    check(judged[0] >= 2 && judged[1] >= 2, $sformatf(
          "only %0d and %0d moves judged", judged[0], judged[1]));
    finish_test(1_000_000);
  endtask

  // ===========================================================================
  // Express frames checked while a preemptable frame is on the wire
  // ===========================================================================
  // Port 2 sends 1,518-byte frames of preemptable class 0 and 1,000-byte
  // frames of express class 6 in entries 0 and 1, and class 7 alone in entry
  // 2, its protected window. Entries 1 and 2 hold the preemptable MAC,
  // entry 1 for longer than a whole frame. The first half runs with a link partner that
  // preempts and PORT_HOLDOVER at the MAC model's preemption latency, the
  // second with one that does not and the reset holdover. Every class 6
  // frame must end before entry 2, and no preemptable byte may fall in it.

  localparam int HOLDOVER_PORT = 2;

  task holdover_phase(pre_list_t list, int unsigned cycles, ref cht_tb_frame frames[$]);
    longint unsigned span = cycles * list.cycle_ns * 1000 / CLK_PS;
    int unsigned     bulk = P == 16 ? 6 : 5;
    for (int i = 0; i < bulk * cycles; i++) begin
      cht_tb_frame frame = plain_frame(HOLDOVER_PORT, 0, 1518);
      queue_at(frame, cycle + span * i / (bulk * cycles));
      frames.push_back(frame);
    end
    for (int i = 0; i < 4 * cycles; i++) begin
      cht_tb_frame frame = plain_frame(HOLDOVER_PORT, 6, 1000);
      queue_at(frame, cycle + span * i / (4 * cycles) + $urandom_range(400));
      frames.push_back(frame);
    end
    for (int i = 0; i < 2 * cycles; i++) begin
      cht_tb_frame frame = plain_frame(HOLDOVER_PORT, 7, MIN_FRAME);
      queue_at(frame, cycle + span * i / (2 * cycles));
      frames.push_back(frame);
    end
    wait_delivered(frames, 2_000_000);
  endtask

  // Checks one phase and returns the class 6 frames that waited at the MAC
  // while a preemptable frame was on the wire
  function int unsigned holdover_verdict(pre_list_t list, cht_tb_frame frames[$], string phase);
    cht_tb_frame     express [$];
    cht_tb_frame     bulk    [$];
    longint unsigned beat_ns = wire_ns(8);
    int unsigned     waited = 0;
    class_frames(frames, 6, express);
    class_frames(frames, 0, bulk);
    check_class_order(express, {phase, ", class 6"});
    check_class_order(bulk, {phase, ", class 0"});
    foreach (express[i]) begin
      cht_tb_wire_record record = express[i].on_wire;
      longint unsigned   offset = (record.first.sync - list.base) % list.cycle_ns;
      longint unsigned   close = record.first.sync - offset + entry_start(list, 2);
      check(offset < entry_start(list, 2) && record.last.sync <= close + beat_ns, $sformatf(
            "%s: class 6 handle 0x%04h on the wire from %0d to %0d ns, its window closes at %0d ns",
            phase, express[i].handle, record.first.sync, record.last.sync, close));
      foreach (bulk[k])
      if (bulk[k].on_wire.first.cycle < record.offered_cycle &&
            bulk[k].on_wire.last.cycle > record.offered_cycle) begin
        waited++;
        break;
      end
    end
    foreach (bulk[i]) begin
      cht_tb_wire_record record = bulk[i].on_wire;
      longint unsigned   piece_first = record.first.sync;
      for (int k = 0; k <= record.pauses.size(); k++) begin
        longint unsigned piece_last = k < record.pauses.size() ? record.pauses[k].start.sync :
                                                                 record.last.sync;
        longint unsigned offset = (piece_first - list.base) % list.cycle_ns;
        longint unsigned window = piece_first - offset + entry_start(list, 2);
        check(offset < entry_start(list, 2) && piece_last <= window + beat_ns, $sformatf(
              "%s: class 0 handle 0x%04h has bytes from %0d to %0d ns, class 7's window opens at %0d ns",
              phase, bulk[i].handle, piece_first, piece_last, window));
        if (k < record.pauses.size()) piece_first = record.pauses[k].resume.sync;
      end
    end
    return waited;
  endfunction

  task test_preempt_holdover();
    int unsigned     scale = P == 16 ? 1 : 4;
    pre_list_t       list;
    cht_tb_frame     preempting[$];
    cht_tb_frame     whole     [$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned pauses;
    int unsigned     waited    [2];
    int unsigned     holdover = int'(wire_ns(mac_preemption_bytes()));

    list = make_list('{8'h41, 8'h41, 8'h80}, '{0, 1, 1},
                     '{6_000 * scale, 1_500 * scale, 2_500 * scale});
    use_port(HOLDOVER_PORT, 8'h01);
    bring_up();
    port_plain(HOLDOVER_PORT);
    pbuf.latency_min = 2;
    pbuf.latency_max = 16;
    list.base        = vif.sync_time + 60_000;
    use_list(HOLDOVER_PORT, list);
    prepare_shadow();
    swap_now(first, last);
    check(last + 1_000 < list.base, "the list was made active after its start time");

    set_partner(HOLDOVER_PORT, 1);
    set_holdover(HOLDOVER_PORT, holdover);
    wait_sync(list.base);
    pauses = mac.pauses[HOLDOVER_PORT] - mac.hold_pauses[HOLDOVER_PORT];
    holdover_phase(list, 8, preempting);
    pauses = mac.pauses[HOLDOVER_PORT] - mac.hold_pauses[HOLDOVER_PORT] - pauses;
    waited[0] = holdover_verdict(list, preempting, "partner preempts");

    drain(400_000);
    set_partner(HOLDOVER_PORT, 0);
    set_holdover(HOLDOVER_PORT, holdover_reset());
    begin
      longint unsigned paused_before = mac.pauses[HOLDOVER_PORT];
      holdover_phase(list, 8, whole);
      check(mac.pauses[HOLDOVER_PORT] == paused_before,
            "a preemptable frame was paused with a partner that does not preempt");
    end
    waited[1] = holdover_verdict(list, whole, "partner without preemption");

    $display(
        "MEASURED express frames checked beside a preemptable frame on port %0d: partner preempts (holdover %0d ns), %0d class 6 frames, %0d preemptions; partner without preemption (holdover %0d ns), %0d class 6 frames, %0d of them waited at the MAC for a whole preemptable frame; every class 6 frame ended in its window [make test, top_preempt_holdover_%s]",
        HOLDOVER_PORT, holdover, 4 * 8, pauses, holdover_reset(), 4 * 8, waited[1], build);
    check(pauses >= 3, $sformatf("only %0d preemptions with a preempting partner", pauses));
    check(waited[1] >= 3, $sformatf(
          "only %0d class 6 frames waited for a preemptable frame without partner preemption",
          waited[1]));
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Line-rate targets with preemptable classes and aligned express windows
  // ===========================================================================
  // Classes 0 to 3 of every port are preemptable and take the best-effort
  // frames, classes 4 to 7 are express and take the shaped ones (reset
  // maps). Port 0 carries best-effort frames alone. Ports 1 to P - 1 run one
  // list with one start time, an express window with the hold bit set and a
  // window of the preemptable classes, so their express backlogs meet at
  // every window start. The last part of the preemptable window closes
  // every gate and holds the preemptable MAC for the holdover and 100 ns
  // more, so that the express window opens on a hold that has lasted the
  // holdover. PORT_HOLDOVER of these ports is the MAC model's preemption
  // time, which is longer than the wire time of the test's 64-byte frames.
  // Descriptors are offered at the 64-byte line rate of all ports, as in
  // top_throughput with +entry, and port 0's backlog must stay bounded,
  // because express requests of other ports win no slot that the round
  // robin gives port 0.

  localparam int LINE_WINDOW_NS = 1_000;
  localparam int LINE_ADVANCE_MARGIN_NS = 100;

  // Per held window, the ports whose express backlog ran dry in some cycle
  // of it, as the priority check's copy of the transmission queues shows
  bit                    line_watch;
  pre_list_t             line_list;
  logic [MAX_PORTS-1:0]  line_dry [$];

  function void watch_windows();
    longint unsigned offset;
    int unsigned     index;
    if (vif.sync_time < line_list.base) return;
    offset = vif.sync_time - line_list.base;
    if (offset % line_list.cycle_ns >= LINE_WINDOW_NS) return;
    index = int'(offset / line_list.cycle_ns);
    while (line_dry.size() <= index) line_dry.push_back('0);
    for (int p = 1; p < P; p++) begin
      bit waiting = 0;
      for (int c = 0; c < NUM_TC; c++) begin
        int unsigned q = p * NUM_TC + c;
        if ((pre_mask[p] >> c) & 1) continue;
        if (priority_check.queue[q].size() != 0 && priority_check.queue[q][0].cycle < cycle)
          waiting = 1;
      end
      if (!waiting) line_dry[index][p] = 1;
    end
  endfunction

  // Express frames that a held window carries while the port keeps an
  // express backlog, at least (interface specification). The hold has lasted
  // the holdover when the window opens, so the express start time is
  // max(Ge, s + lead) (13.4). The gates take the window's mask in the check
  // of cycle j + 6, j being the cycle in which synchronized time reaches the
  // window (13.5), whose s is that of j + 2. The round robin, at one dequeue
  // per two cycles, comes to the port within 2P cycles (13.4), so the first
  // start time lies at most lead + (2P + 3) cycles after the opening. Later
  // turns also come within 2P cycles, so each frame starts where Ge places
  // it, directly after the one before or 2P cycles later when the frame is
  // shorter. A frame is admitted while its W bytes fit before the close
  // (10.7.1).
  function int unsigned held_window_least();
    real cycle_ns = real'(CLK_PS) / 1000.0;
    real frame_ns = real'(MIN_FRAME + WIRE_OVERHEAD) * 8000.0 / real'(cfg.line_rate_mbps);
    real turn_ns = 2.0 * real'(P) * cycle_ns;
    real step_ns = frame_ns > turn_ns ? frame_ns : turn_ns;
    real room = real'(LINE_WINDOW_NS - PRE_LEAD_NS) - real'(2 * P + 3) * cycle_ns -
        $ceil(frame_ns);
    return room < 0.0 ? 0 : 1 + int'($floor(room / step_ns));
  endfunction

  // Express frames on the wire in each held window of ports 1 to P - 1 whose
  // backlog lasted the whole window, after the first window of the list,
  // which no hold precedes
  function void held_window_counts(cht_tb_frame frames[$], ref int unsigned counts[$]);
    counts.delete();
    for (int p = 1; p < P; p++)
    for (int k = 1; k < line_dry.size(); k++) begin
      longint unsigned open = line_list.base + longint'(k) * line_list.cycle_ns;
      int unsigned     count = 0;
      if (line_dry[k][p]) continue;
      foreach (frames[i])
      if (frames[i].desc.egress_port == p && frames[i].channel == 0 &&
          frames[i].state == FRAME_DELIVERED && frames[i].on_wire.first.sync >= open &&
          frames[i].on_wire.first.sync < open + LINE_WINDOW_NS)
        count++;
      counts.push_back(count);
    end
  endfunction

  // Frames of one port and channel are read in dequeue order, so the k-th
  // read of a channel is its k-th dequeue
  function int_pair_t selection_to_mac(cht_tb_frame frames[$]);
    int_pair_t worst = '{0, 0};
    for (int p = 0; p < P; p++)
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cht_tb_frame   read [$];
      dequeue_note_t notes[$];
      foreach (pre_dequeues[i])
      if (pre_dequeues[i].port == p && pre_dequeues[i].channel == ch) notes.push_back(pre_dequeues[i]);
      foreach (frames[i]) begin
        int at;
        if (frames[i].desc.egress_port != p || frames[i].channel != ch ||
            frames[i].state != FRAME_DELIVERED)
          continue;
        at = read.size();
        while (at > 0 && read[at-1].read_cycle > frames[i].read_cycle) at--;
        read.insert(at, frames[i]);
      end
      // Dequeues before the first frame of this list belong to bring-up traffic
      for (int k = 0; k < read.size() && k < notes.size(); k++) begin
        int index = notes.size() - read.size() + k;
        int loop;
        if (index < 0) continue;
        loop = int'(read[k].t2_cycle - notes[index].show);
        if (loop > worst[ch]) worst[ch] = loop;
      end
    end
    return worst;
  endfunction
  localparam int LINE_BACKLOG_LIMIT = 12;

  task test_preempt_line_rate();
    int unsigned     rounds = 600;
    real             interval;
    longint unsigned start;
    longint unsigned enqueues;
    longint unsigned releases;
    longint unsigned window;
    longint unsigned lag_worst = 0;
    longint unsigned burst = 2000;
    longint unsigned first_release;
    real             enqueue_cycles;
    real             release_cycles;
    cht_tb_frame     port0 [$];
    cht_tb_frame     sent  [$];
    int unsigned     backlog_worst = 0;
    int unsigned     loop_worst    [2];
    pre_list_t       list;
    int unsigned     holdover = int'(wire_ns(mac_preemption_bytes()));
    int unsigned     advance = holdover + LINE_ADVANCE_MARGIN_NS;
    int unsigned     counts [$];
    int unsigned     least = held_window_least();
    int unsigned     fewest = 0;
    int unsigned     most = 0;
    real             mean = 0.0;

    list = make_list('{8'hF0, 8'h0F, 8'h00}, '{1, 0, 1},
                     '{LINE_WINDOW_NS, LINE_WINDOW_NS - advance, advance});
    for (int p = 0; p < P; p++) use_port(p, 8'h0F);
    bring_up_base(list.base);
    for (int p = 1; p < P; p++) use_list(p, list);
    bring_up();
    check_list_ahead(list.base);
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    for (int p = 1; p < P; p++) set_holdover(p, holdover);
    measure_entry = 1;
    gate_defer    = 1;
    pre_watch     = 1;
    line_list     = list;
    line_dry.delete();
    line_watch    = 1;
    wait_sync(list.base + 1_000);

    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    start = cycle + 200;
    for (int r = 0; r < rounds; r++) begin
      int unsigned order[$];
      for (int p = 0; p < P; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        route_e      route = order[k] != 0 && $urandom_range(1) ? ROUTE_SHAPED : ROUTE_BEST_EFFORT;
        frame_spec_t spec = spec_route(route, $urandom_range(P - 1), order[k]);
        cht_tb_frame frame;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        if (route == ROUTE_BEST_EFFORT) spec.pcp = $urandom_range(7);
        else spec.proc_lead = 256;
        frame            = make_frame(spec);
        frame.not_before = start + longint'(real'(r * P + k) * interval);
        queue_frame(frame);
        sent.push_back(frame);
        if (order[k] == 0) port0.push_back(frame);
      end
    end

    // Sustained phase: lag, enqueue rate and port 0's backlog
    enqueues = accepted_count;
    releases = release_count;
    while (send_queue.size() != 0) begin
      @(posedge vif.clk);
      if (presenting != null && cycle > presenting.not_before &&
          cycle - presenting.not_before > lag_worst)
        lag_worst = cycle - presenting.not_before;
      if (cycle % 256 == 0) begin
        int unsigned backlog = 0;
        foreach (port0[i])
        if (port0[i].state != FRAME_QUEUED && port0[i].state != FRAME_DELIVERED) backlog++;
        if (backlog > backlog_worst) backlog_worst = backlog;
      end
    end
    window   = cycle - start;
    enqueues = accepted_count - enqueues;
    releases = release_count - releases;
    drain(400_000);
    line_watch = 0;
    foreach (port0[i])
    check(port0[i].channel == 1, $sformatf("port 0 handle 0x%04h left on channel %0d",
                                           port0[i].handle, port0[i].channel));
    measure_entry = 0;
    loop_worst    = selection_to_mac(sent);

    // Held windows with an express backlog throughout
    held_window_counts(sent, counts);
    foreach (counts[i]) begin
      if (i == 0 || counts[i] < fewest) fewest = counts[i];
      if (counts[i] > most) most = counts[i];
      mean += real'(counts[i]) / real'(counts.size());
    end
    $display(
        "MEASURED express 64-byte frames per held window of %0d ns with an express backlog throughout, ports 1 to %0d, lead %0d ns, holdover %0d ns after a hold of %0d ns: %0d windows, fewest %0d, mean %.2f, most %0d (least by the specification %0d, window less lead at line rate %0d) [make test, top_preempt_line_rate_%s]",
        LINE_WINDOW_NS, P - 1, PRE_LEAD_NS, holdover, advance, counts.size(), fewest, mean, most,
        least, int'((LINE_WINDOW_NS - PRE_LEAD_NS) * cfg.line_rate_mbps /
                    ((MIN_FRAME + WIRE_OVERHEAD) * 8000)), build);
    check(counts.size() >= 10 * (P - 1), $sformatf(
          "only %0d held windows with an express backlog throughout", counts.size()));
    check(fewest >= least, $sformatf(
          "a held window with an express backlog carried %0d express frames, the specification allows no fewer than %0d",
          fewest, least));
    $display(
        "MEASURED longest time from the first show of a dequeue request to the MAC's first beat: express %0d cycles, preemptable %0d cycles, lead %0d ns [make test, top_preempt_line_rate_%s]",
        loop_worst[0], loop_worst[1], PRE_LEAD_NS, build);
    if (gate_faults != 0) $display("first model gate error: %s", gate_fault_first);
    check(gate_faults == 0, $sformatf("the model found %0d frames outside their window",
                                      gate_faults));
    $display(
        "MEASURED sustained 64-byte line rate, %0d ports, half the classes preemptable, aligned express windows on ports 1 to %0d: %0d descriptors in %0d cycles (%.3f per cycle offered %.3f), largest lag %0d cycles, %0d releases, %0d discards, port 0 backlog at most %0d frames (limit %0d) [make test, top_preempt_line_rate_%s]",
        P, P - 1, enqueues, window, real'(enqueues) / real'(window), 1.0 / interval, lag_worst,
        releases, discarded_count, backlog_worst, LINE_BACKLOG_LIMIT, build);
    $display(
        "MEASURED entry latency into an empty transmission queue at 64-byte line rate with preemption: %0d samples, worst %0d cycles, %0d above 6 (target at most 6) [make test, top_preempt_line_rate_%s]",
        entry_samples, entry_worst, entry_late, build);
    check(discarded_count == 0, $sformatf(
          "%0d conforming frames dropped at line rate", discarded_count));
    check(lag_worst < 64, $sformatf(
          "descriptor intake fell %0d cycles behind the line rate", lag_worst));
    check(entry_samples >= 100, $sformatf("only %0d entry samples", entry_samples));
    check(entry_late == 0, $sformatf(
          "%0d entries later than 6 cycles, worst %0d", entry_late, entry_worst));
    check(backlog_worst <= LINE_BACKLOG_LIMIT, $sformatf(
          "port 0 held a backlog of %0d frames", backlog_worst));

    // Burst phase: back-to-back descriptors held to one release time
    begin
      int unsigned key_lead = 3 * burst + 2000;
      for (int i = 0; i < burst; i++) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), i % P);
        cht_tb_frame frame;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.proc_lead    = key_lead - 2 * i;
        queue_frame(frame);
      end
    end
    enqueues = accepted_count;
    start    = cycle;
    while (!(accepted_count - enqueues >= burst)) @(posedge vif.clk);
    enqueue_cycles = real'(cycle - start) / real'(burst);
    releases = release_count;
    while (!(release_count != releases)) @(posedge vif.clk);
    first_release = cycle;
    while (!(release_count - releases >= burst)) @(posedge vif.clk);
    release_cycles = real'(cycle - first_release) / real'(burst - 1);
    $display(
        "MEASURED burst of %0d descriptors with preemption: %.3f cycles per enqueue, %.3f cycles per release (target 2.0 each) [make test, top_preempt_line_rate_%s]",
        burst, enqueue_cycles, release_cycles, build);
    check(enqueue_cycles <= 2.0, $sformatf("%.3f cycles per enqueue", enqueue_cycles));
    check(release_cycles <= 2.0, $sformatf("%.3f cycles per release", release_cycles));
    finish_test(600_000);
  endtask

  // ===========================================================================
  // Resets with a preemptable frame paused
  // ===========================================================================
  // Ports 0 to 3 take best-effort frames of every priority under the reset
  // maps. Classes 0 and 1 are preemptable with long frames, the express
  // classes carry short ones, and port 1 runs a list whose express window
  // of 2 us in every 5 us (four times as long in the small build) holds its
  // preemptable MAC. Each reset is made
  // while a preemptable frame is paused at the MAC.

  localparam int RESET_PORTS = 4;
  localparam int RESET_HOLD_PORT = 1;
  localparam int RESET_HOLDOVER = 300;

  task reset_traffic(int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned egress = i % RESET_PORTS;
      int unsigned pcp = $urandom_range(7);
      bit          preemptable = pcp < 4;
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, $urandom_range(P - 1), egress);
      spec.pcp        = pcp;
      spec.tag        = -1;
      spec.length_min = preemptable ? 800 : MIN_FRAME;
      spec.length_max = preemptable ? 1_514 : 300;
      spec.gap        = $urandom_range(P == 16 ? 40 : 160);
      queue_frame(make_frame(spec));
    end
  endtask

  task reset_setup();
    int unsigned scale = P == 16 ? 1 : 4;
    pre_list_t   list = make_list('{8'hFC, 8'hFF}, '{1, 0}, '{2_000 * scale, 3_000 * scale});
    for (int p = 0; p < RESET_PORTS; p++) use_port(p, 8'h03);
    bring_up_base(list.base);
    use_list(RESET_HOLD_PORT, list);
  endtask

  task wait_paused(longint unsigned accepted_least);
    for (int i = 0; i < 800_000; i++) begin
      @(posedge vif.clk);
      if (accepted_count < accepted_least) continue;
      for (int p = 0; p < RESET_PORTS; p++) if (mac.paused[p] && live.size() > 8) return;
    end
    fail("no preemptable frame paused to reset in");
  endtask

  task test_preempt_core_reset();
    int unsigned rdata;
    bit          error;
    bit          aborted;
    int unsigned data[4];

    reset_setup();
    bring_up();
    check_list_ahead(pre_list[RESET_HOLD_PORT].base);
    for (int p = 0; p < RESET_PORTS; p++) set_edit_mode(p, $urandom_range(2));
    reset_traffic(P == 16 ? 1_200 : 600);
    wait_paused(send_queue.size() / 4);
    $display("core reset with %0d frames in flight and a preemptable frame paused", live.size());

    core_reset_assert();
    send_queue.delete();
    reset_bookkeeping();
    wait_pclk(6);
    apb_transfer(1, cht_tb_reg("SCRATCH", 0), 32'h1111_2222, rdata, error, aborted);
    check(error && !aborted, "APB write during core reset did not give PSLVERR");
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    apb_transfer(1, cht_tb_reg("PORT_HOLDOVER", 0), RESET_HOLDOVER, rdata, error, aborted, 1);
    check(error && !aborted,
          "APB write in the first pclk cycle after the core reset did not give PSLVERR");
    wait_init();

    // Every class express, no hold and the reset holdover again
    apb_expect("HOLD_STATUS", 0, 0);
    for (int p = 0; p < RESET_PORTS; p++) apb_expect("PORT_HOLDOVER", p, holdover_reset());
    for (int c = 0; c < NUM_TC; c++) begin
      table_read(TBL_SHAPER, RESET_HOLD_PORT * NUM_TC + c, data);
      check(data[0] == 0, $sformatf("TBL_SHAPER class %0d reads 0x%08h after the reset", c,
                                    data[0]));
    end
    for (int i = 0; i < 2_000; i++) begin
      @(posedge vif.clk);
      check(vif.hold_request === '0 && vif.m_axis_pre_tvalid === '0,
            "hold_request or m_axis_pre_tvalid high after a core reset, with nothing preemptable");
    end

    check_identity();
    apb_write("TAG_ETHERTYPE", 0, lib.tag_ethertype);
    tag_ethertype = lib.tag_ethertype;
    pre_list[RESET_HOLD_PORT].base = vif.sync_time + 40_000;
    commit_config();
    for (int p = 0; p < RESET_PORTS; p++) set_edit_mode(p, $urandom_range(2));
    reset_traffic(P == 16 ? 600 : 300);
    finish_test(2_000_000);
  endtask

  task test_preempt_apb_reset();
    int unsigned     rdata;
    bit              error;
    bit              aborted;
    longint unsigned preemptable_before;

    reset_setup();
    bring_up();
    check_list_ahead(pre_list[RESET_HOLD_PORT].base);
    for (int p = 0; p < RESET_PORTS; p++) set_edit_mode(p, $urandom_range(2));
    for (int p = 0; p < RESET_PORTS; p++) set_holdover(p, RESET_HOLDOVER + p);
    reset_traffic(P == 16 ? 1_200 : 600);
    wait_paused(send_queue.size() / 4);

    // Reset in the access phase of a write, with the core left running
    fork
      apb_transfer(1, cht_tb_reg("SCRATCH", 0), 32'hA5A5_5A5A, rdata, error, aborted);
      begin
        wait (vif.penable === 1'b1);
        @(negedge vif.pclk);
        vif.presetn = 1'b0;
      end
    join
    check(aborted, "the APB write was not aborted by presetn");
    preemptable_before = 0;
    for (int p = 0; p < RESET_PORTS; p++) preemptable_before += mac.frames[p][1];
    $display("APB reset with %0d frames in flight and a preemptable frame paused", live.size());
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    wait_pclk(3);
    @(negedge vif.pclk);
    vif.presetn = 1'b1;

    // Read in the first pclk cycle after the reset ends
    apb_transfer(0, cht_tb_reg("PORT_HOLDOVER", 0), 0, rdata, error, aborted, 1);
    check(!error && !aborted, "first transfer after the APB reset did not execute");
    check(rdata == RESET_HOLDOVER, $sformatf("PORT_HOLDOVER[0] reads %0d after an APB reset",
                                             rdata));
    for (int p = 1; p < RESET_PORTS; p++) apb_expect("PORT_HOLDOVER", p, RESET_HOLDOVER + p);
    wait_cycles(4_000);
    begin
      longint unsigned preemptable_after = 0;
      for (int p = 0; p < RESET_PORTS; p++) preemptable_after += mac.frames[p][1];
      check(preemptable_after > preemptable_before,
            "no preemptable frame left in the 4,000 cycles after the APB reset");
    end
    finish_test(2_000_000);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "preempt_express_latency": test_preempt_express_latency();
      "preempt_hold_timing":     test_preempt_hold_timing();
      "preempt_hold_release":    test_preempt_hold_release();
      "preempt_channel_move":    test_preempt_channel_move();
      "preempt_holdover":        test_preempt_holdover();
      "preempt_line_rate":       test_preempt_line_rate();
      "preempt_core_reset":      test_preempt_core_reset();
      "preempt_apb_reset":       test_preempt_apb_reset();
      default:                   super.run_test();
    endcase
  endtask

endclass
