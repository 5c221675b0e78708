// =============================================================================
// cht_tb_tests_step.sv : gate windows across steps of synchronized time
// =============================================================================

class cht_tb_tests_step extends cht_tb_tests_edge;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Set-up
  // ===========================================================================
  // One port sends best-effort frames of every class, PCP n to class n, all
  // unshaped, in transparent mode. The hold mask is shut, so every frame
  // leaves through the running list and is judged against it. Windows are
  // worked out here from the list and the synchronized time that the harness
  // drives, and each frame's end from the MAC model's last beat.

  localparam int STEP_PORT = 1;
  localparam int STEP_PCP_MAP = 24'hFA_C688;
  localparam int STEP_LEAD_NS = 150;
  localparam int STEP_BACKLOG = 3;
  localparam int STEP_LIST_MAX = 4;

  int unsigned     step_mask        [STEP_LIST_MAX];
  longint unsigned step_interval    [STEP_LIST_MAX];
  int unsigned     step_entries;
  longint unsigned step_cycle_ns;
  longint unsigned step_base;
  int unsigned     step_length_min;
  int unsigned     step_length_max;

  // Intervals of the small build are three times longer, for its 2.5 Gb/s
  function int unsigned step_scale();
    return P == 16 ? 1 : 3;
  endfunction

  function longint unsigned list_cycles_to_clock(real list_cycles);
    return longint'(list_cycles * real'(step_cycle_ns) * 1000.0 / real'(CLK_PS));
  endfunction

  task program_step_list(longint unsigned base, longint unsigned cycle_ns, int unsigned masks[$],
                         longint unsigned intervals[$]);
    step_entries  = masks.size();
    step_cycle_ns = cycle_ns;
    step_base     = base;
    foreach (masks[i]) begin
      step_mask[i]     = masks[i];
      step_interval[i] = intervals[i];
      gate_entry_write(STEP_PORT, i, masks[i], 32'(intervals[i]));
    end
    gate_schedule_write(STEP_PORT, base, 32'(cycle_ns), step_entries - 1, 1);
    gate_timing_write(STEP_PORT, 8'h00, STEP_LEAD_NS);
  endtask

  task program_step();
    int unsigned s = step_scale();
    case (test_name)
      "sync_step_forward", "sync_step_random":
      program_step_list(vif.sync_time + (test_name == "sync_step_forward" ? 20_000 : 10_000) * s,
                        6_000 * s, '{8'h0F, 8'hF0}, '{3_000 * s, 3_000 * s});
      "sync_step_backward":
      program_step_list(vif.sync_time - 5 * 3_000 * s, 3_000 * s, '{8'hFF, 8'h0F},
                        '{2_000 * s, 1_000 * s});
      default: ;
    endcase
  endtask

  task step_port_setup(int unsigned byte_limit, int unsigned length_min, int unsigned length_max);
    apb_write("PORT_TC_SHAPED", STEP_PORT, 0);
    apb_write("PORT_PCP_TC_MAP", STEP_PORT, STEP_PCP_MAP);
    apb_write("PORT_BYTE_LIMIT", STEP_PORT, byte_limit);
    set_edit_mode(STEP_PORT, EDIT_TRANSPARENT);
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 16;
    mac.stall_percent = 0;
    step_length_min   = length_min;
    step_length_max   = length_max;
    gate_defer        = 1;
    fork
      step_feeder();
      step_monitor();
    join_none
  endtask

  // ===========================================================================
  // Window of a class at a time
  // ===========================================================================
  // Cycles run at base_time + k x cycle_time whatever steps were made, since
  // a step restarts the list at its base time. The window of class t at time
  // x is the run of entries with bit t set that holds x, and it closes at the
  // end of the last of them. Returns 0 when the gate of t is shut at x.

  function longint unsigned entry_length(int unsigned entry);
    longint unsigned prefix = 0;
    if (entry + 1 < step_entries) return step_interval[entry];
    for (int i = 0; i + 1 < step_entries; i++) prefix += step_interval[i];
    return step_cycle_ns - prefix;
  endfunction

  function longint unsigned window_close(longint unsigned x, int unsigned traffic_class);
    longint unsigned close;
    int unsigned     entry = 0;
    if (x < step_base) return 0;
    close = x - (x - step_base) % step_cycle_ns + entry_length(0);
    while (entry + 1 < step_entries && x >= close) begin
      entry++;
      close += entry_length(entry);
    end
    if (!step_mask[entry][traffic_class]) return 0;
    for (int k = 1; k < step_entries; k++) begin
      int unsigned next = (entry + k) % step_entries;
      if (!step_mask[next][traffic_class]) return close;
      close += entry_length(next);
    end
    return 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  // ===========================================================================
  // Traffic and observation
  // ===========================================================================

  bit              step_feeding;
  cht_tb_frame     step_waiting     [NUM_TC][$];
  longint          select_shift     [NUM_TC][$];
  longint          frame_select_shift[int unsigned];
  longint unsigned read_after_step  [int unsigned];

  // Read requests of the port, and the longest time without one
  bit              step_measuring;
  longint unsigned last_read_cycle;
  longint unsigned silence_longest;
  longint unsigned silence_end_cycle;
  longint unsigned silence_end_sync;
  longint unsigned read_requests;

  // Steps, with the synchronized time just after each
  longint unsigned step_cycles      [$];
  longint          step_sizes       [$];
  longint unsigned step_times       [$];

  task step_feeder();
    step_feeding = 1;
    forever begin
      @(posedge vif.clk);
      if (!step_feeding) continue;
      for (int c = 0; c < NUM_TC; c++) begin
        while (step_waiting[c].size() != 0 && step_waiting[c][0].state != FRAME_QUEUED &&
               step_waiting[c][0].state != FRAME_ACCEPTED)
          void'(step_waiting[c].pop_front());
        if (step_waiting[c].size() < STEP_BACKLOG) begin
          cht_tb_frame frame = sized_frame(
              $urandom_range(P - 1), STEP_PORT, c, $urandom_range(step_length_max, step_length_min)
          );
          step_waiting[c].push_back(frame);
          queue_frame(frame);
        end
      end
    end
  endtask

  function void note_silence(longint unsigned now);
    if (step_measuring && last_read_cycle != 0 && now - last_read_cycle > silence_longest) begin
      silence_longest   = now - last_read_cycle;
      silence_end_cycle = now;
      silence_end_sync  = vif.sync_time;
    end
  endfunction

  // Dequeues and read requests of one class keep their order, so each read
  // request takes the step sum noted at the oldest dequeue of its class
  task step_monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (vif.rdreq_valid && vif.rdreq_ready && 32'(vif.rdreq.port) == STEP_PORT &&
          live.exists(vif.rdreq.handle)) begin
        int unsigned handle = vif.rdreq.handle;
        int unsigned traffic_class = live[handle].desc.pcp;
        check(select_shift[traffic_class].size() != 0, $sformatf(
              "read request of class %0d handle 0x%04h without a dequeue", traffic_class, handle));
        frame_select_shift[handle] = select_shift[traffic_class].pop_front();
        if (step_cycles.size() != 0) read_after_step[handle] = cycle - step_cycles[$];
        note_silence(cycle);
        if (step_measuring) read_requests++;
        last_read_cycle = cycle;
      end
      if (vif.dequeue_valid && vif.dequeue_ready && 32'(vif.dequeue.port) == STEP_PORT)
        select_shift[vif.dequeue.traffic_class].push_back(vif.sync_shift);
    end
  endtask

  task make_step(longint size);
    vif.sync_step_ns      = size;
    vif.sync_step_invalid = 1;
    vif.sync_step_requests++;
    step_cycles.push_back(cycle);
    step_sizes.push_back(size);
    wait_cycles(4);
    check(vif.sync_shift == step_total(), $sformatf(
          "synchronized time stepped by %0d ns in all, %0d ns asked", vif.sync_shift, step_total()));
  endtask

  function longint step_total();
    longint total = 0;
    foreach (step_sizes[i]) total += step_sizes[i];
    return total;
  endfunction

  task wait_sync(longint unsigned target);
    while (vif.sync_time_valid !== 1'b1 || vif.sync_time < target) @(posedge vif.clk);
  endtask

  // ===========================================================================
  // Judgment of each frame on the wire
  // ===========================================================================
  // A frame is judged in the synchronized time of its selection. Its end is
  // the MAC's last beat plus the bytes of that beat at the line rate.

  longint unsigned judged;
  longint unsigned outside;
  longint unsigned overrun_count;
  longint          overrun_worst = -64'sd1_000_000_000;
  string           overrun_text;
  string           outside_text;

  virtual function longint frame_shift(int unsigned port, cht_tb_frame frame);
    if (port == STEP_PORT && frame_select_shift.exists(frame.handle)) begin
      longint shift = frame_select_shift[frame.handle];
      frame_select_shift.delete(frame.handle);
      return shift;
    end
    return super.frame_shift(port, frame);
  endfunction

  virtual function void frame_on_wire(int unsigned port, cht_tb_frame frame,
                                      longint unsigned first, longint unsigned last);
    int unsigned     traffic_class;
    int unsigned     length;
    int unsigned     last_beat;
    longint unsigned finish;
    longint unsigned close;
    string           after = "before the first step";

    if (port != STEP_PORT) return;
    traffic_class = frame.desc.pcp;
    length        = mac.bytes[port][frame.channel].size();
    last_beat     = length % 8 == 0 ? 8 : length % 8;
    finish        = last + longint'($ceil(real'(last_beat) * 8000.0 / real'(cfg.line_rate_mbps)));
    close         = window_close(first, traffic_class);
    if (read_after_step.exists(frame.handle)) begin
      after = $sformatf("%0d cycles after step %0d", read_after_step[frame.handle],
                        step_cycles.size());
      read_after_step.delete(frame.handle);
    end
    judged++;
    if (close == 0) begin
      if (outside++ == 0)
        outside_text = $sformatf(
            "class %0d frame of %0d bytes started at %0d ns, outside every window of its class (read request %s)",
            traffic_class,
            length,
            first,
            after
        );
      return;
    end
    if (close != 64'hFFFF_FFFF_FFFF_FFFF && longint'(finish - close) > overrun_worst) begin
      overrun_worst = longint'(finish - close);
      overrun_text  = $sformatf(
          "class %0d frame of %0d bytes on the wire from %0d to %0d ns, window closed at %0d ns (read request %s)",
          traffic_class,
          length,
          first,
          finish,
          close,
          after
      );
    end
    if (close != 64'hFFFF_FFFF_FFFF_FFFF && finish > close) overrun_count++;
  endfunction

  // ===========================================================================
  // Figures and verdict
  // ===========================================================================

  task step_verdict(string what, longint unsigned judged_least);
    longint unsigned limit = list_cycles_to_clock(2.0);
    longint unsigned catch_up = 0;

    // A restarted list steps through the entries past one per fetch
    foreach (step_times[i]) begin
      longint unsigned entries = step_entries * ((step_times[i] - step_base) / step_cycle_ns + 1);
      if (entries * (2 * P + 6) > catch_up) catch_up = entries * (2 * P + 6);
    end

    $display(
        "MEASURED %s: %0d frames judged, %0d ended after their window (worst %0d ns), %0d started outside every window, %0d outside a window by the model, %0d read requests, longest silence %0d cycles (%0.0f ns) ending at %0d ns, limit %0d cycles (two list cycles), catch-up of a restarted list at most %0d cycles [make test, top_%s_%s]",
        what, judged, overrun_count, overrun_worst, outside, gate_faults, read_requests,
        silence_longest, real'(silence_longest) * real'(CLK_PS) / 1000.0, silence_end_sync, limit,
        catch_up, test_name, build);
    if (overrun_text != "") $display("worst frame: %s", overrun_text);
    if (outside_text != "") $display("first frame outside: %s", outside_text);
    if (gate_faults != 0) $display("first model gate error: %s", gate_fault_first);

    check(catch_up < list_cycles_to_clock(1.0), $sformatf(
          "the catch-up of %0d cycles leaves less than a list cycle of the silence limit", catch_up));
    check(judged >= judged_least, $sformatf(
          "only %0d frames judged against the windows, %0d expected at least", judged, judged_least));
    check(outside == 0, $sformatf("%0d frames started outside every window of their class: %s",
                                  outside, outside_text));
    check(overrun_count == 0, $sformatf(
          "%0d frames ended after their window closed, worst by %0d ns: %s",
          overrun_count,
          overrun_worst,
          overrun_text
          ));
    check(gate_faults == 0, $sformatf(
          "the model found %0d frames outside their window, first: %s", gate_faults, gate_fault_first
          ));
    check(silence_longest <= limit, $sformatf(
          "no read request for port %0d in %0d cycles, ending at %0d ns, more than two list cycles (%0d cycles)",
          STEP_PORT,
          silence_longest,
          silence_end_sync,
          limit
          ));
  endtask

  task step_at(longint size);
    make_step(size);
    step_times.push_back(vif.sync_time);
    $display("step %0d of %0d ns in cycle %0d, synchronized time now %0d ns, %0d ns after base_time",
             step_times.size(), size, step_cycles[$], vif.sync_time, vif.sync_time - step_base);
  endtask

  task step_stop();
    note_silence(cycle);
    step_measuring = 0;
    step_feeding   = 0;
    finish_test(1_000_000);
  endtask

  // ===========================================================================
  // Forward steps
  // ===========================================================================
  // Entries of 3,000 ns open classes 0 to 3 and then 4 to 7 (9,000 ns in the
  // small build), with every class backlogged by frames of 800 to 1,500
  // bytes and a byte limit of 6,000. In the middle of entry 0 of the fourth
  // list cycle time jumps by three list cycles, so the windows keep their
  // phase. Three more steps follow, four list cycles apart.

  task test_sync_step_forward();
    bring_up();
    step_port_setup(6_000, 800, 1_500);
    wait_sync(step_base);
    step_measuring = 1;
    for (int k = 0; k < 4; k++) begin
      longint unsigned target = k == 0 ? step_base + 3 * step_cycle_ns + step_interval[0] / 2 :
          step_times[$] + 4 * step_cycle_ns;
      wait_sync(target);
      step_at(3 * step_cycle_ns);
    end
    wait_sync(step_times[$] + 4 * step_cycle_ns);
    step_stop();
    step_verdict($sformatf("four forward steps of %0d ns", 3 * step_cycle_ns), 60);
  endtask

  // ===========================================================================
  // Backward step
  // ===========================================================================
  // Every class is open for 2,000 ns, then classes 0 to 3 for 1,000 ns, from
  // a base_time five list cycles before the bring-up, with frames of 64 to
  // 400 bytes and a byte limit of 2,000. After 6,000 cycles of traffic time
  // steps back by three list cycles. The port must be served again within
  // two list cycles.

  task test_sync_step_backward();
    bring_up();
    step_port_setup(2_000, MIN_FRAME, 400);
    while (last_read_cycle == 0) @(posedge vif.clk);
    step_measuring = 1;
    wait_cycles(6_000);
    step_at(-3 * longint'(step_cycle_ns));
    wait_cycles(32'(list_cycles_to_clock(8.0)));
    step_stop();
    step_verdict($sformatf("one backward step of %0d ns", 3 * step_cycle_ns), 60);
  endtask

  // ===========================================================================
  // Random steps
  // ===========================================================================
  // The list of the forward test, a byte limit of 2,000 to 6,000 and frames
  // of 64 to 1,500 bytes. Eight steps, two to three list cycles apart, go
  // forward by up to two list cycles or back by up to two, never to before
  // the second cycle of the list. Sizes and places come from the seed.

  localparam int RANDOM_STEPS = 8;

  task test_sync_step_random();
    int unsigned byte_limit = $urandom_range(6_000, 2_000);
    bring_up();
    step_port_setup(byte_limit, MIN_FRAME, 1_500);
    $display("random steps: byte limit %0d", byte_limit);
    wait_sync(step_base);
    step_measuring = 1;
    wait_sync(step_base + 2 * step_cycle_ns);
    for (int k = 0; k < RANDOM_STEPS; k++) begin
      int unsigned most = 32'(2 * step_cycle_ns);
      int unsigned ahead;
      wait_cycles(32'(list_cycles_to_clock(2.0 + real'($urandom_range(100)) / 100.0)));
      ahead = 32'(vif.sync_time - step_base - step_cycle_ns);
      if ($urandom_range(1) || ahead < 200) step_at($urandom_range(most, 100));
      else step_at(-longint'($urandom_range(ahead < most ? ahead : most, 100)));
    end
    wait_cycles(32'(list_cycles_to_clock(3.0)));
    step_stop();
    step_verdict($sformatf("%0d random steps", RANDOM_STEPS), 100);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  virtual task commit_tables();
    super.commit_tables();
    program_step();
  endtask

  task run_test();
    case (test_name)
      "sync_step_forward":  test_sync_step_forward();
      "sync_step_backward": test_sync_step_backward();
      "sync_step_random":   test_sync_step_random();
      default:              super.run_test();
    endcase
  endtask

endclass
