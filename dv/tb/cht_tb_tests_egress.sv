// =============================================================================
// cht_tb_tests_egress.sv : selection, shaper, gate and counter cases
// =============================================================================

class cht_tb_tests_egress extends cht_tb_tests_meet;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Dequeue log
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    int unsigned     traffic_class;
    longint unsigned sync;
  } dequeue_note_t;

  dequeue_note_t dequeue_notes[$];
  int            dequeue_port = -1;

  task dequeue_monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.dequeue_valid && vif.dequeue_ready &&
          32'(vif.dequeue.port) == dequeue_port) begin
        dequeue_note_t note;
        note.cycle         = cycle;
        note.traffic_class = vif.dequeue.traffic_class;
        note.sync          = vif.sync_time;
        dequeue_notes.push_back(note);
      end
    end
  endtask

  function cht_tb_frame sized_frame(int unsigned ingress, int unsigned egress, int unsigned pcp,
                                    int unsigned length);
    frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, ingress, egress);
    cht_tb_frame frame;
    spec.pcp           = pcp;
    spec.tag           = 0;
    spec.expect_reason = 0;
    frame              = make_frame(spec);
    resize_frame(frame, length);
    return frame;
  endfunction

  function string class_list(int unsigned classes[$]);
    string text = "";
    foreach (classes[i]) text = {text, $sformatf("%0d", classes[i])};
    return text;
  endfunction

  // ===========================================================================
  // Strict priority over unshaped classes, round robin below it
  // ===========================================================================
  // Port 1 runs every class unshaped, PCP n to class n, in insert mode.
  // Classes 2 to 7 are strict, classes 0 and 1 run DRR with quanta of 100
  // and 1,000 bytes, so class 0 gets less than one frame per visit. Its MAC
  // stalls while all frames are admitted. One class 2 frame goes first and
  // fills the byte limit, so no other frame is selected before the MAC
  // resumes. From then on every class is backlogged, and the order of
  // dequeues is fixed: strict classes from 7 down, then the DRR sequence
  // that the deficit rules give for the known wire lengths.

  localparam int PRIORITY_PORT = 1;
  localparam int PRIORITY_STRICT_FRAMES = 4;
  localparam int PRIORITY_DRR_FRAMES = 10;
  localparam int PRIORITY_PCP_MAP = 24'hFA_C688;
  localparam int PRIORITY_STALL = 6000;

  int unsigned priority_quantum[2] = '{100, 1000};

  task program_priority();
    for (int c = 0; c < 2; c++)
    shaper_write(PRIORITY_PORT, c, ALGORITHM_DRR, 0, 0, 0, priority_quantum[c]);
  endtask

  // Classes in dequeue order for DRR classes 0 and 1 holding the given wire
  // lengths, from pointer 0 and zero deficits
  function void drr_order(int unsigned waiting[2][$], ref int unsigned order[$]);
    int          deficit[2] = '{0, 0};
    int unsigned pointer = 0;
    while (waiting[0].size() != 0 || waiting[1].size() != 0) begin
      int unsigned chosen;
      if (waiting[pointer].size() != 0 && deficit[pointer] >= 0) begin
        chosen = pointer;
      end else begin
        chosen = waiting[1-pointer].size() != 0 ? 1 - pointer : pointer;
        pointer = chosen;
        deficit[chosen] += priority_quantum[chosen];
      end
      deficit[chosen] -= waiting[chosen].pop_front();
      order.push_back(chosen);

      // An emptied class is no longer backlogged
      for (int c = 0; c < 2; c++) if (waiting[c].size() == 0) deficit[c] = 0;
    end
  endfunction

  task test_egress_priority();
    int unsigned     count         [NUM_TC];
    int unsigned     drr_wire      [2]     [$];
    int unsigned     expected      [$];
    int unsigned     seen          [$];
    int unsigned     total;
    int unsigned     order         [$];
    longint unsigned stall_end;
    int unsigned     before_resume;
    int unsigned     waiting;

    bring_up();
    set_edit_mode(PRIORITY_PORT, EDIT_INSERT);
    apb_write("PORT_TC_SHAPED", PRIORITY_PORT, 0);
    apb_write("PORT_PCP_TC_MAP", PRIORITY_PORT, PRIORITY_PCP_MAP);
    dequeue_port = PRIORITY_PORT;
    fork
      dequeue_monitor();
    join_none

    mac.stall[PRIORITY_PORT] = PRIORITY_STALL;
    stall_end                = cycle + PRIORITY_STALL;

    // First frame alone, then every class in random order
    queue_frame(sized_frame($urandom_range(P - 1), PRIORITY_PORT, 2, 300));
    for (int c = 0; c < NUM_TC; c++) begin
      count[c] = c < 2 ? PRIORITY_DRR_FRAMES : PRIORITY_STRICT_FRAMES;
      for (int k = 0; k < count[c]; k++) order.push_back(c);
    end
    order.shuffle();
    foreach (order[i]) begin
      int unsigned length = order[i] < 2 ? $urandom_range(500, 100) : $urandom_range(200, 64);
      cht_tb_frame frame = sized_frame($urandom_range(P - 1), PRIORITY_PORT, order[i], length);
      if (i == 0) frame.gap = 300;
      if (order[i] < 2) drr_wire[order[i]].push_back(length + TAG_BYTES + WIRE_OVERHEAD);
      queue_frame(frame);
    end
    total = order.size() + 1;

    // Every frame admitted and waiting before the MAC resumes
    while (accepted_count < total && cycle < stall_end) @(posedge vif.clk);
    wait_cycles(200);
    check(cycle + 100 < stall_end, $sformatf(
          "only %0d of %0d frames were accepted before the MAC resumed", accepted_count, total));
    check(discarded_count == 0, "a frame was discarded");
    waiting = 0;
    for (int c = 0; c < NUM_TC; c++) waiting += vif.tq_nonempty[PRIORITY_PORT*8+c];
    check(waiting == NUM_TC, $sformatf(
          "%0d of %0d classes of port %0d show a head with the MAC stalled",
          waiting,
          NUM_TC,
          PRIORITY_PORT
          ));
    before_resume = dequeue_notes.size();
    check(before_resume == 1 && dequeue_notes[0].traffic_class == 2, $sformatf(
          "%0d dequeues before the MAC resumed, expected the first class 2 frame alone",
          before_resume
          ));

    drain(400_000);

    // Strict classes from the top, the lone class 2 frame already gone
    expected.push_back(2);
    for (int c = NUM_TC - 1; c >= 2; c--)
    for (int k = 0; k < count[c]; k++) expected.push_back(c);
    drr_order(drr_wire, expected);
    foreach (dequeue_notes[i]) seen.push_back(dequeue_notes[i].traffic_class);
    $display("dequeue order of port %0d: %s", PRIORITY_PORT, class_list(seen));
    $display("expected order:          %s", class_list(expected));
    check(seen.size() == expected.size(), $sformatf(
          "%0d dequeues of port %0d, expected %0d", seen.size(), PRIORITY_PORT, expected.size()));
    foreach (expected[i])
    if (i < seen.size())
      check(seen[i] == expected[i], $sformatf(
            "dequeue %0d of port %0d is class %0d, expected class %0d", i, PRIORITY_PORT, seen[i],
            expected[i]));
    $display(
        "MEASURED port %0d: %0d dequeues in strict and DRR order, quanta %0d and %0d bytes [make test, top_egress_priority_%s]",
        PRIORITY_PORT, seen.size(), priority_quantum[0], priority_quantum[1], build);
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Strict priority between unshaped classes under contention
  // ===========================================================================
  // Ports 2 and 3 run all eight classes unshaped, PCP n to class n, in insert
  // mode. Every class of port 2 is strict. Class 4 of port 3 is a CBS class
  // at 40 % of the line rate between strict classes, which share one order
  // with it by class number, and it takes about 40 % of that port's frames,
  // so its credit runs out in every burst. Bursts of best-effort and
  // unshaped-stream frames of random classes, lengths and tag states arrive
  // at about three times each port's line rate, and quiet spells of one and
  // a half bursts let every queue drain, so lower classes wait behind higher
  // ones in every burst. The priority check of the environment judges each
  // dequeue, and the test requires it to have judged a quarter of the frames
  // after they waited while a higher class was dequeued.

  localparam int STRICT_PORT = 2;
  localparam int STRICT_CBS_PORT = 3;
  localparam int STRICT_CBS_CLASS = 4;
  localparam int STRICT_CBS_HI_CREDIT = 2000;
  localparam int STRICT_BURST = 40;
  localparam int STRICT_ROUNDS = 12;
  localparam int STRICT_LENGTH_MAX = 536;

  longint unsigned strict_taken[2][NUM_TC];

  task program_strict();
    int unsigned slope = int'(0.4 * 65536.0 / real'(ticks_per_byte_reset()) * 65536.0);
    shaper_write(STRICT_CBS_PORT, STRICT_CBS_CLASS, ALGORITHM_CBS, slope, STRICT_CBS_HI_CREDIT,
                 CBS_LO_CREDIT);
  endtask

  task strict_monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.dequeue_valid && vif.dequeue_ready)
        if (32'(vif.dequeue.port) == STRICT_PORT || 32'(vif.dequeue.port) == STRICT_CBS_PORT)
          strict_taken[32'(vif.dequeue.port)-STRICT_PORT][vif.dequeue.traffic_class]++;
    end
  endtask

  task test_egress_strict();
    real         port_bytes_per_cycle = real'(cfg.line_rate_mbps) / (8.0 * 480.0);
    int unsigned frame_cycles = int'(real'((MIN_FRAME + STRICT_LENGTH_MAX) / 2 + TAG_BYTES +
                                           WIRE_OVERHEAD) / port_bytes_per_cycle);
    int unsigned total = 2 * STRICT_ROUNDS * STRICT_BURST;
    longint unsigned taken = 0;

    bring_up();
    for (int port = STRICT_PORT; port <= STRICT_CBS_PORT; port++) begin
      set_edit_mode(port, EDIT_INSERT);
      apb_write("PORT_TC_SHAPED", port, 0);
      apb_write("PORT_PCP_TC_MAP", port, PRIORITY_PCP_MAP);
    end
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    mac.stall_percent = 2;
    fork
      strict_monitor();
    join_none

    for (int round = 0; round < STRICT_ROUNDS; round++)
    for (int i = 0; i < 2 * STRICT_BURST; i++) begin
      route_e      route = $urandom_range(1) ? ROUTE_UNSHAPED : ROUTE_BEST_EFFORT;
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), STRICT_PORT + i % 2);
      cht_tb_frame frame;
      spec.pcp = i % 2 && $urandom_range(2) == 0 ? STRICT_CBS_CLASS : $urandom_range(NUM_TC - 1);
      spec.expect_reason = 0;
      spec.gap = i == 0 && round != 0 ? STRICT_BURST * frame_cycles * 3 / 4 :
          $urandom_range(frame_cycles / 3);
      frame = make_frame(spec);
      resize_frame(frame, $urandom_range(STRICT_LENGTH_MAX, MIN_FRAME));
      queue_frame(frame);
    end
    drain(STRICT_ROUNDS * STRICT_BURST * frame_cycles * 4);

    for (int k = 0; k < 2; k++) begin
      $display("port %0d dequeues by class 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
               STRICT_PORT + k, strict_taken[k][0], strict_taken[k][1], strict_taken[k][2],
               strict_taken[k][3], strict_taken[k][4], strict_taken[k][5], strict_taken[k][6],
               strict_taken[k][7]);
      foreach (strict_taken[k][c]) taken += strict_taken[k][c];
    end
    check(taken == total, $sformatf(
          "%0d dequeues of ports %0d and %0d, expected %0d",
          taken,
          STRICT_PORT,
          STRICT_CBS_PORT,
          total
          ));
    $display(
        "MEASURED ports %0d and %0d, strict classes and one CBS class: %0d dequeues, %0d judged by the priority check, %0d of them after waiting while a higher class was dequeued, %0d with a higher class holding frames, %0d skipped as ambiguous, 0 taken past an eligible higher class [make test, top_egress_strict_%s]",
        STRICT_PORT, STRICT_CBS_PORT, taken, priority_check.judged,
        priority_check.judged_waited, priority_check.judged_busy, priority_check.skipped, build);
    check(priority_check.judged_waited >= total / 4, $sformatf(
          "only %0d dequeues judged after waiting behind a higher class, expected %0d or more",
          priority_check.judged_waited, total / 4));
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Credit-based shaper behind a gate
  // ===========================================================================
  // Class 3 of port 2 is a CBS class whose gate is open for a short part of
  // each cycle, and the class stays backlogged throughout. Its credit keeps
  // accruing while the gate is shut and stops at hi_credit H, so every
  // window opens with C = H. With W the wire length and I * T the accrual of
  // the open time, a window then takes at least floor(H / W) + 1 frames and
  // at most floor((H + I * T) / W) + 1. A credit left to grow past H, or one
  // cleared while the gate is shut, leaves that range.

  localparam int CBS_PORT = 2;
  localparam int CBS_CLASS = 3;
  localparam int CBS_PCP = 6;
  localparam int CBS_LENGTH = 64;
  localparam int CBS_HI_CREDIT = 400;
  localparam int CBS_LO_CREDIT = 1600;
  localparam int CBS_LEAD_NS = 400;
  localparam int CBS_WINDOWS = 3;

  longint unsigned cbs_base;
  int unsigned     cbs_open_ns;
  int unsigned     cbs_cycle_ns;
  int unsigned     cbs_slope;

  function int unsigned ticks_per_byte_reset();
    return cht_tb_const(P == 16 ? "PORT_TICKS_LARGE_RESET" : "PORT_TICKS_SMALL_RESET");
  endfunction

  task program_cbs_gate();
    real port_bytes_per_tick = 65536.0 / real'(ticks_per_byte_reset());
    cbs_open_ns  = P == 16 ? 1_500 : 4_000;
    cbs_cycle_ns = P == 16 ? 7_500 : 16_000;
    cbs_slope    = int'(0.15 * port_bytes_per_tick * 65536.0);
    cbs_base     = vif.sync_time + 30_000;
    shaper_write(CBS_PORT, CBS_CLASS, ALGORITHM_CBS, cbs_slope, CBS_HI_CREDIT, CBS_LO_CREDIT);
    gate_entry_write(CBS_PORT, 0, 8'hFF, cbs_open_ns);
    gate_entry_write(CBS_PORT, 1, 8'hFF & ~(1 << CBS_CLASS), cbs_cycle_ns - cbs_open_ns);
    gate_schedule_write(CBS_PORT, cbs_base, cbs_cycle_ns, 1, 1);
    gate_timing_write(CBS_PORT, 8'hFF & ~(1 << CBS_CLASS), CBS_LEAD_NS);
  endtask

  task test_egress_cbs_gate();
    int unsigned     wire_length = CBS_LENGTH + WIRE_OVERHEAD;
    real             slope;
    real             ns_per_tick = real'(CLK_PS) / 1000.0;
    real             open_ticks;
    int unsigned     least;
    int unsigned     most;
    int unsigned     frames;
    int unsigned     window_frames[CBS_WINDOWS + 2];
    longint unsigned first_window;

    bring_up();
    slope      = real'(cbs_slope) / 65536.0;
    open_ticks = real'(cbs_open_ns) / ns_per_tick + 16.0;
    least      = CBS_HI_CREDIT / wire_length + 1;
    most       = int'($floor((real'(CBS_HI_CREDIT) + slope * open_ticks) / real'(wire_length))) + 1;
    check(real'(cbs_cycle_ns - cbs_open_ns) / ns_per_tick * slope > real'(CBS_HI_CREDIT + wire_length),
          "the shut part of the cycle is too short for the credit to reach hi_credit");
    dequeue_port = CBS_PORT;
    fork
      dequeue_monitor();
    join_none

    check(vif.sync_time < cbs_base, "the gate list starts before the bring-up swap ended");

    // Enough frames to stay backlogged past the last window counted
    frames = CBS_WINDOWS * most + 2;
    for (int i = 0; i < frames; i++)
    queue_frame(sized_frame($urandom_range(P - 1), CBS_PORT, CBS_PCP, CBS_LENGTH));

    // The first window counted opens after the credit has had time to
    // climb from 0 to hi_credit with every frame waiting
    while (accepted_count < frames) @(posedge vif.clk);
    begin
      longint unsigned filled = vif.sync_time +
          longint'(real'(CBS_HI_CREDIT + wire_length) / slope * ns_per_tick);
      first_window = filled < cbs_base ? 0 : (filled - cbs_base) / cbs_cycle_ns + 1;
    end
    for (int i = 0; i < first_window * most; i++)
    queue_frame(sized_frame($urandom_range(P - 1), CBS_PORT, CBS_PCP, CBS_LENGTH));
    while (vif.sync_time < cbs_base + (first_window + CBS_WINDOWS) * cbs_cycle_ns)
      @(posedge vif.clk);
    check(vif.tq_nonempty[CBS_PORT*8+CBS_CLASS], "the CBS class ran empty before the last window");

    foreach (window_frames[w]) window_frames[w] = 0;
    foreach (dequeue_notes[i]) begin
      longint unsigned window = (dequeue_notes[i].sync - cbs_base) / cbs_cycle_ns;
      longint unsigned offset = (dequeue_notes[i].sync - cbs_base) % cbs_cycle_ns;
      check(dequeue_notes[i].traffic_class == CBS_CLASS, "a class other than the CBS class left");
      check(dequeue_notes[i].sync >= cbs_base && offset < cbs_open_ns + 100, $sformatf(
            "class %0d dequeued at %0d ns, %0d ns into a cycle whose window is %0d ns",
            CBS_CLASS,
            dequeue_notes[i].sync,
            offset,
            cbs_open_ns
            ));
      if (window >= first_window && window < first_window + CBS_WINDOWS)
        window_frames[window-first_window]++;
    end
    for (int w = 0; w < CBS_WINDOWS; w++) begin
      $display(
          "MEASURED CBS class %0d behind its gate, window %0d of the list: %0d frames of %0d wire bytes, allowed %0d to %0d (H %0d, I %0.3f bytes per tick, %0.0f open ticks) [make test, top_egress_cbs_gate_%s]",
          CBS_CLASS, first_window + w, window_frames[w], wire_length, least, most, CBS_HI_CREDIT,
          slope, open_ticks, build);
      check(window_frames[w] >= least && window_frames[w] <= most, $sformatf(
            "window %0d took %0d frames, hi_credit %0d allows %0d to %0d",
            w,
            window_frames[w],
            CBS_HI_CREDIT,
            least,
            most
            ));
    end
    finish_test(2_000_000);
  endtask

  // ===========================================================================
  // CBS limits changed by a swap
  // ===========================================================================
  // Class 2 of port 3 is a CBS class held by a shut hold mask with
  // hi_credit 1,000 until its credit has reached that limit. One swap then
  // lowers hi_credit to 200 and opens the hold mask. The credit is kept
  // across the swap and the new limit applies from the cycle after it, so
  // the credit stands at most at 200 when the gate view opens. In the first
  // D ticks after the first dequeue the class can then take from
  // floor(200 / W) + 1 to floor((200 + I * D) / W) + 1 frames, where a
  // credit still held at 1,000 would fill the line.

  localparam int SWAP_CBS_PORT = 3;
  localparam int SWAP_CBS_CLASS = 2;
  localparam int SWAP_CBS_PCP = 4;
  localparam int SWAP_CBS_OLD_HI = 1000;
  localparam int SWAP_CBS_NEW_HI = 200;

  int unsigned swap_cbs_slope;

  task program_cbs_swap(int unsigned hi_credit, int unsigned hold_mask);
    swap_cbs_slope = int'(0.3 * 65536.0 / real'(ticks_per_byte_reset()) * 65536.0);
    shaper_write(SWAP_CBS_PORT, SWAP_CBS_CLASS, ALGORITHM_CBS, swap_cbs_slope, hi_credit,
                 CBS_LO_CREDIT);
    gate_timing_write(SWAP_CBS_PORT, hold_mask, 0);
  endtask

  task test_egress_cbs_swap();
    int unsigned     wire_length = CBS_LENGTH + WIRE_OVERHEAD;
    int unsigned     frames = 40;
    real             slope;
    int unsigned     least;
    int unsigned     most;
    int unsigned     burst = 0;
    longint unsigned pending;
    longint unsigned filled;
    int unsigned     span = P == 16 ? 500 : 2000;

    bring_up();
    slope = real'(swap_cbs_slope) / 65536.0;
    least = SWAP_CBS_NEW_HI / wire_length + 1;
    most  = int'($floor((real'(SWAP_CBS_NEW_HI) + slope * real'(span + 4)) /
                        real'(wire_length))) + 1;
    dequeue_port = SWAP_CBS_PORT;
    fork
      dequeue_monitor();
    join_none
    for (int i = 0; i < frames; i++)
    queue_frame(sized_frame($urandom_range(P - 1), SWAP_CBS_PORT, SWAP_CBS_PCP, CBS_LENGTH));
    while (accepted_count < frames) @(posedge vif.clk);

    // Credit up to the old limit, then the swap
    filled = cycle + longint'(real'(SWAP_CBS_OLD_HI + wire_length) / slope) + 200;
    program_cbs_swap(SWAP_CBS_NEW_HI, 8'hFF);
    while (cycle < filled) @(posedge vif.clk);
    check(dequeue_notes.size() == 0, "the CBS class left through its shut hold mask");
    swap_banks(pending, 1);
    wait_cycles(span + 200);

    check(dequeue_notes.size() != 0, "the CBS class sent nothing after the swap");
    foreach (dequeue_notes[i]) begin
      check(dequeue_notes[i].traffic_class == SWAP_CBS_CLASS, "a class other than the CBS class left");
      if (dequeue_notes[i].cycle <= dequeue_notes[0].cycle + span) burst++;
    end
    $display(
        "MEASURED CBS class %0d after a swap from hi_credit %0d to %0d: %0d frames of %0d wire bytes in the first %0d ticks, allowed %0d to %0d [make test, top_egress_cbs_swap_%s]",
        SWAP_CBS_CLASS, SWAP_CBS_OLD_HI, SWAP_CBS_NEW_HI, burst, wire_length, span, least, most,
        build);
    check(burst >= least && burst <= most, $sformatf(
          "%0d frames in the first %0d ticks after the swap, hi_credit %0d allows %0d to %0d",
          burst,
          span,
          SWAP_CBS_NEW_HI,
          least,
          most
          ));
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Counters loaded near their wrap
  // ===========================================================================
  // Port P - 1 and two streams carry no traffic but this test's own. After a
  // first round of frames, one entry of each statistics table is written
  // through the table window while other ports carry traffic, with every
  // counter a few events short of its wrap and reserved bits set. Each
  // entry reads back as written with reserved bits 0, a write beyond the
  // table changes nothing, and a second round of frames must carry every
  // counter across its wrap. Expected values are the written values plus
  // the frames and bytes sent, modulo the widths of the counter table.

  localparam int WRAP_STREAM = 5;  // shaped, latency class 1
  localparam int WRAP_INGRESS = 0;
  localparam int WRAP_FRAMES = 3;
  localparam int WRAP_DROPS = 2;

  typedef int unsigned entry_t[4];

  function void put_field(ref entry_t words, input int unsigned low, input int unsigned width,
                          input longint unsigned value);
    for (int b = 0; b < width; b++) words[(low+b)/32][(low+b)%32] = value[b];
  endfunction

  function longint unsigned get_field(entry_t words, int unsigned low, int unsigned width);
    longint unsigned value = 0;
    for (int b = 0; b < width; b++) value[b] = words[(low+b)/32][(low+b)%32];
    return value;
  endfunction

  function longint unsigned wrapped(longint unsigned value, int unsigned width);
    return width == 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  task expect_entry(int unsigned table_id, int unsigned index, entry_t wanted, string what);
    entry_t data;
    table_read(table_id, index, data);
    for (int word = 0; word < 4; word++)
    check(data[word] == wanted[word], $sformatf(
          "%s: table %0d entry %0d word %0d reads 0x%08h, expected 0x%08h",
          what,
          table_id,
          index,
          word,
          data[word],
          wanted[word]
          ));
  endtask

  task wrap_round(int unsigned egress, ref int unsigned lengths[$]);
    for (int i = 0; i < WRAP_FRAMES; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, WRAP_INGRESS, egress);
      cht_tb_frame frame;
      spec.stream        = WRAP_STREAM;
      spec.length_min    = 300;
      spec.length_max    = 1514;
      spec.expect_reason = 0;
      frame              = make_frame(spec);
      lengths.push_back(frame.desc.length);
      queue_frame(frame);
    end
    for (int i = 0; i < WRAP_DROPS; i++) begin
      frame_spec_t spec = spec_route(ROUTE_UNSHAPED, WRAP_INGRESS, egress);
      spec.stream     = STREAM_SDU;
      spec.length_min = 201;
      spec.length_max = 1514;
      queue_drop(spec, DROP_OVERSIZE);
    end
  endtask

  task test_egress_counter_wrap();
    int unsigned     egress = P - 1;
    int unsigned     sq = (egress * P + WRAP_INGRESS) * 4 + 1;
    int unsigned     tq;
    int unsigned     lengths      [$];
    longint unsigned bytes;
    entry_t          admit_load;
    entry_t          drop_load;
    entry_t          sq_load;
    entry_t          tq_load;
    entry_t          beyond_load;
    entry_t          wanted;
    entry_t          zero = '{0, 0, 0, 0};

    stream_cfg.delete();
    default_streams();
    stream_cfg[STREAM_SDU]         = stream_plain(0, 0);
    stream_cfg[STREAM_SDU].max_sdu = 200;
    bring_up();
    tq = egress * 8 + (7 - stream_latency_class(WRAP_STREAM));

    // First round, counted before the load overwrites it
    wrap_round(egress, lengths);
    drain(200_000);
    lengths.delete();

    // Background traffic on the other ports, best effort and unshaped
    for (int i = 0; i < (P == 16 ? 400 : 200); i++) begin
      frame_spec_t spec = spec_route(
          $urandom_range(1) ? ROUTE_BEST_EFFORT : ROUTE_UNSHAPED,
          1 + $urandom_range(P - 2),
          $urandom_range(P - 2)
      );
      spec.length_max = 600;
      spec.gap        = $urandom_range(20);
      queue_frame(make_frame(spec));
    end
    wait_cycles(200);

    // Loads a few events short of the wrap, reserved bits all ones
    admit_load = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    put_field(admit_load, 0, 32, 64'hFFFF_FFFF - WRAP_FRAMES + 2);
    put_field(admit_load, 32, 40, (64'd1 << 40) - 700);
    put_field(admit_load, 72, 28, (64'd1 << 28) - 1);
    put_field(admit_load, 100, 28, (64'd1 << 28) - 5);
    drop_load = '{32'hFFFF_FFF0, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000};
    put_field(drop_load, 100, 28, (64'd1 << 28) - WRAP_DROPS + 1);
    sq_load     = '{32'hFFFF_FFFF - WRAP_FRAMES + 1, 32'hFFFF_FFFE, 32'hFFFF_FFF0, 32'h1234_5678};
    tq_load     = '{32'hFFFF_FFFF - WRAP_FRAMES + 2, 32'hFFFF_FED4, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    beyond_load = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    table_write(TBL_STAT_ADMIT, WRAP_STREAM, admit_load);
    table_write(TBL_STAT_ADMIT, STREAM_SDU, drop_load);
    table_write(TBL_STAT_SQ, sq, sq_load);
    table_write(TBL_STAT_TQ, tq, tq_load);
    table_write(TBL_STAT_TQ, P * 8, beyond_load);
    table_write(TBL_STAT_ADMIT, cfg.streams, beyond_load);

    // Read back with reserved bits 0
    wanted = admit_load;
    expect_entry(TBL_STAT_ADMIT, WRAP_STREAM, wanted, "loaded admission entry");
    wanted = drop_load;
    expect_entry(TBL_STAT_ADMIT, STREAM_SDU, wanted, "loaded drop entry");
    wanted = sq_load;
    expect_entry(TBL_STAT_SQ, sq, wanted, "loaded shaper queue entry");
    wanted = zero;
    put_field(wanted, 0, 32, get_field(tq_load, 0, 32));
    put_field(wanted, 32, 48, get_field(tq_load, 32, 48));
    expect_entry(TBL_STAT_TQ, tq, wanted, "loaded transmission queue entry");
    expect_entry(TBL_STAT_TQ, P * 8, zero, "entry beyond the transmission queue table");
    expect_entry(TBL_STAT_ADMIT, cfg.streams, zero, "entry beyond the stream table");

    // Second round carries every loaded counter across its wrap
    wrap_round(egress, lengths);
    drain(400_000);
    bytes = 0;
    foreach (lengths[i]) bytes += lengths[i];

    wanted = zero;
    put_field(wanted, 0, 32, wrapped(get_field(admit_load, 0, 32) + WRAP_FRAMES, 32));
    put_field(wanted, 32, 40, wrapped(get_field(admit_load, 32, 40) + bytes, 40));
    put_field(wanted, 72, 28, get_field(admit_load, 72, 28));
    put_field(wanted, 100, 28, get_field(admit_load, 100, 28));
    expect_entry(TBL_STAT_ADMIT, WRAP_STREAM, wanted, "admission entry after the wrap");
    wanted = drop_load;
    put_field(wanted, 100, 28, wrapped(get_field(drop_load, 100, 28) + WRAP_DROPS, 28));
    expect_entry(TBL_STAT_ADMIT, STREAM_SDU, wanted, "drop entry after the wrap");
    wanted = sq_load;
    put_field(wanted, 0, 32, wrapped(get_field(sq_load, 0, 32) + WRAP_FRAMES, 32));
    put_field(wanted, 32, 32, wrapped(get_field(sq_load, 32, 32) + WRAP_FRAMES, 32));
    expect_entry(TBL_STAT_SQ, sq, wanted, "shaper queue entry after the wrap");
    wanted = zero;
    put_field(wanted, 0, 32, wrapped(get_field(tq_load, 0, 32) + WRAP_FRAMES, 32));
    put_field(wanted, 32, 48, wrapped(get_field(tq_load, 32, 48) + bytes, 48));
    expect_entry(TBL_STAT_TQ, tq, wanted, "transmission queue entry after the wrap");
    $display(
        "MEASURED counters across their wrap: %0d frames of %0d bytes on stream %0d, %0d drops on stream %0d [make test, top_egress_counter_wrap_%s]",
        WRAP_FRAMES, bytes, WRAP_STREAM, WRAP_DROPS, STREAM_SDU, build);
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Group of heads with one key
  // ===========================================================================
  // Each round sends m shaped frames to m different shaper queues and
  // transmission queues, all with eligibility time K and admitted long
  // before K - 64. Alone in the calendar, with the queue manager taking a
  // pop per slot and every release ready, such a group must leave the
  // release port in cycles K + 1 to K + m for m up to 24, one head per
  // cycle. At one tick per cycle, the head released n-th is seen on the
  // release handshake with local time K + 1 + n.

  localparam int GROUP_LEAD = 600;

  int unsigned group_sizes[4] = '{24, 8, 24, 1};
  int unsigned group_late[$];
  int unsigned group_key;
  bit          group_watch;

  task release_monitor();
    forever begin
      @(posedge vif.clk);
      if (group_watch && vif.rst_n === 1'b1 && vif.release_valid && vif.release_ready) begin
        check(vif.release_entry.head.key == group_key, $sformatf(
              "shaper queue %0d released key %0d in a group of key %0d",
              vif.release_entry.sq,
              vif.release_entry.head.key,
              group_key
              ));
        group_late.push_back(vif.local_time - group_key);
      end
    end
  endtask

  task test_egress_release_group();
    int unsigned worst = 0;
    bring_up();
    fork
      release_monitor();
    join_none

    foreach (group_sizes[g]) begin
      int unsigned size = group_sizes[g];
      int unsigned slots[$];

      // Distinct (egress port, latency class) pairs, so distinct queues
      for (int k = 0; k < P * 3; k++) slots.push_back(k);
      slots.shuffle();
      group_key   = vif.local_time + GROUP_LEAD;
      group_late.delete();
      group_watch = 1;
      for (int i = 0; i < size; i++) begin
        int unsigned egress = slots[i] % P;
        int unsigned latency_class = slots[i] / P;
        frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), egress);
        cht_tb_frame frame;
        spec.stream        = latency_class + 4 * $urandom_range(SHAPED_STREAMS / 4 - 1);
        spec.length_max    = 128;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.fixed_times     = 1;
        frame.fixed_proc_time = group_key;
        frame.fixed_rx_time   = group_key - 40;
        queue_frame(frame);
      end
      while (send_queue.size() != 0 || presenting != null) @(posedge vif.clk);
      check(time_before(vif.local_time + 200, group_key), $sformatf(
            "group %0d of %0d heads was taken only %0d ticks before its key",
            g,
            size,
            group_key - vif.local_time
            ));
      drain(200_000);
      group_watch = 0;

      group_late.sort();
      $display("group %0d of %0d heads, release cycles after the key: %s", g, size, group_text());
      check(group_late.size() == size, $sformatf(
            "group %0d: %0d releases seen for %0d heads", g, group_late.size(), size));
      foreach (group_late[n]) begin
        check(group_late[n] == n + 1, $sformatf(
              "group %0d of %0d heads: release %0d seen %0d cycles after the key, expected %0d",
              g,
              size,
              n,
              group_late[n],
              n + 1
              ));
        if (group_late[n] > worst) worst = group_late[n];
      end
    end
    $display(
        "MEASURED groups of 24, 8, 24 and 1 heads with one key: every head released in cycles K + 1 to K + m, latest %0d cycles after the key [make test, top_egress_release_group_%s]",
        worst, build);
    check_counters();
    report_traffic();
  endtask

  function string group_text();
    string text = "";
    foreach (group_late[n]) text = {text, $sformatf(" %0d", group_late[n])};
    return text;
  endfunction

  // ===========================================================================
  // Gate list started in the past
  // ===========================================================================
  // Port 4 runs a list whose base_time lies 3.3 list cycles before its
  // programming, so it has passed when the bring-up swap makes it active.
  // Entry 0 opens class 3 and entry 1 shuts it, and the hold mask shuts it
  // too. Such a list runs at once and steps through the entries already
  // past, so class 3 keeps the windows at base_time + k x cycle_time. The
  // class stays backlogged for several cycles. Every dequeue must fall in a
  // window of that phase, every window must take frames, and the scoreboard
  // checks each frame on the wire against the model's windows.

  localparam int PAST_PORT = 4;
  localparam int PAST_CLASS = 3;
  localparam int PAST_PCP = 6;
  localparam int PAST_LENGTH = 64;
  localparam int PAST_WINDOWS = 6;
  localparam int PAST_BACKLOG = 32;

  longint unsigned past_base;
  int unsigned     past_open_ns;
  int unsigned     past_cycle_ns;

  task program_gate_past();
    past_open_ns  = P == 16 ? 1_500 : 4_000;
    past_cycle_ns = P == 16 ? 7_500 : 16_000;
    past_base     = vif.sync_time - 3 * past_cycle_ns - past_cycle_ns / 3;
    gate_entry_write(PAST_PORT, 0, 8'hFF, past_open_ns);
    gate_entry_write(PAST_PORT, 1, 8'hFF & ~(1 << PAST_CLASS), past_cycle_ns - past_open_ns);
    gate_schedule_write(PAST_PORT, past_base, past_cycle_ns, 1, 1);
    gate_timing_write(PAST_PORT, 8'hFF & ~(1 << PAST_CLASS), CBS_LEAD_NS);
  endtask

  task test_egress_gate_past();
    longint unsigned started;
    longint unsigned first_window;
    longint unsigned checked_before;
    longint unsigned exempt_before;
    int unsigned     queued = 0;
    int unsigned     window_frames[PAST_WINDOWS];
    int unsigned     fewest;
    longint unsigned shift;

    bring_up();
    started        = vif.sync_time;
    checked_before = gate_checked;
    exempt_before  = gate_exempt;
    check(started > past_base + 3 * past_cycle_ns && started - past_base < (64'd1 << 30), $sformatf(
          "base_time %0d ns is not between 3 list cycles and 2^30 ns before the swap at %0d ns",
          past_base,
          started
          ));

    // Windows counted from the swap would lie clear of those of base_time
    shift = (started - past_base) % past_cycle_ns;
    check(shift > past_open_ns + 500 && shift + past_open_ns + 500 < past_cycle_ns, $sformatf(
          "the swap lies %0d ns into a cycle of base_time, too close to its phase to tell the two apart",
          shift
          ));
    dequeue_port = PAST_PORT;
    fork
      dequeue_monitor();
    join_none

    // Backlog kept topped up until the last window counted has closed. The
    // first window counted opens at least 1 us after the swap, which leaves
    // time for the catch-up and the first admissions.
    first_window = (started + 1_000 - past_base) / past_cycle_ns + 1;
    while (vif.sync_time < past_base + (first_window + PAST_WINDOWS) * past_cycle_ns) begin
      if (queued < dequeue_notes.size() + PAST_BACKLOG) begin
        queue_frame(sized_frame($urandom_range(P - 1), PAST_PORT, PAST_PCP, PAST_LENGTH));
        queued++;
      end
      @(posedge vif.clk);
    end
    check(vif.tq_nonempty[PAST_PORT*8+PAST_CLASS], "the class ran empty before the last window");
    finish_test(400_000);

    foreach (window_frames[w]) window_frames[w] = 0;
    foreach (dequeue_notes[i]) begin
      longint unsigned window = (dequeue_notes[i].sync - past_base) / past_cycle_ns;
      longint unsigned offset = (dequeue_notes[i].sync - past_base) % past_cycle_ns;
      check(dequeue_notes[i].traffic_class == PAST_CLASS, "a class other than class 3 left");
      check(offset < past_open_ns + 100, $sformatf(
            "class %0d dequeued at %0d ns, %0d ns into a cycle from base_time whose window is %0d ns",
            PAST_CLASS,
            dequeue_notes[i].sync,
            offset,
            past_open_ns
            ));
      if (window >= first_window && window < first_window + PAST_WINDOWS)
        window_frames[window-first_window]++;
    end
    fewest = window_frames[0];
    foreach (window_frames[w]) begin
      if (window_frames[w] < fewest) fewest = window_frames[w];
      check(window_frames[w] != 0, $sformatf(
            "window %0d of the list after the swap took no frame", first_window + w));
    end
    check(gate_checked - checked_before >= dequeue_notes.size() - (gate_exempt - exempt_before),
          "a frame of the list was not judged by the gate check");
    $display(
        "MEASURED gate list with base_time %0d ns before the swap (%0d ns into a cycle): %0d dequeues, windows %0d to %0d took at least %0d frames each, %0d frames judged against the windows of base_time, %0d exempt after the hold mask [make test, top_egress_gate_past_%s]",
        started - past_base, shift, dequeue_notes.size(), first_window, first_window + PAST_WINDOWS - 1,
        fewest, gate_checked - checked_before, gate_exempt - exempt_before, build);
  endtask

  // ===========================================================================
  // Held-head expiry behind a stalled discard port
  // ===========================================================================
  // Three hold streams share egress port 1 from ingress ports 0 to 2, each
  // alone in its shaper queue. Their meters pass one frame per 32 granules
  // of 256 ticks and hold each later head, and the hold limit is 3,000
  // ticks. Each stream sends three frames back to back with the discard
  // port stalled. The first frame of each passes and is released. Every
  // check of the second and third lies within 32 granules of that pass, so
  // they are held until their deadlines and must expire, six heads in all.
  // The port stays stalled until every deadline is well past, which leaves
  // at least two expired heads waiting for it. The first one offered must
  // stay on the port unchanged and be the first discard taken once the port
  // resumes, and each expired head must then leave with reason head expiry
  // exactly once. The model judges every check verdict, every release and
  // every expiry against its deadline.

  localparam int STALL_STREAMS = 3;
  localparam int STALL_FRAMES = 3;
  localparam int STALL_EGRESS = 1;
  localparam int STALL_METER_FIRST = 40;
  localparam int STALL_SHIFT = 8;
  localparam int STALL_WINDOW = 5;
  localparam int STALL_LIMIT = 3000;
  localparam int STALL_DRAIN = 1000;

  // Discard offered on the stalled port, held until taken
  bit              stall_watch;
  bit              stall_shown;
  cht_discard_t    stall_offer;
  longint unsigned stall_offer_cycle;

  task discard_hold_monitor();
    forever begin
      @(posedge vif.clk);
      if (!stall_watch || vif.rst_n !== 1'b1) continue;
      if (stall_shown)
        check(vif.discard_valid === 1'b1 && vif.discard == stall_offer, $sformatf(
              "discard of handle 0x%04h offered in cycle %0d changed before it was taken",
              stall_offer.handle,
              stall_offer_cycle
              ));
      else if (vif.discard_valid === 1'b1) begin
        stall_shown       = 1;
        stall_offer       = vif.discard;
        stall_offer_cycle = cycle;
      end
    end
  endtask

  task test_egress_expiry_stalled();
    cht_tb_frame     frames      [STALL_STREAMS][$];
    int unsigned     total = STALL_STREAMS * STALL_FRAMES;
    int unsigned     expected_expired = STALL_STREAMS * (STALL_FRAMES - 1);
    longint unsigned expired_before;
    longint unsigned model_expired;
    longint unsigned model_released;
    longint unsigned first_discard;
    longint unsigned stall_cycles;
    longint unsigned stall_start;
    time_t           last_deadline;
    bit              offered;

    default_streams();
    for (int m = 0; m < STALL_STREAMS; m++) begin
      int unsigned stream = HOLD_FIRST + m;
      int unsigned meter = STALL_METER_FIRST + m;
      stream_cfg[stream]             = stream_plain(1, HOLD_CLASS);
      stream_cfg[stream].meter_valid = 1;
      stream_cfg[stream].meter       = meter;
      stream_meter[stream]           = meter;
      programs[meter]                = program_leaky(1, STALL_SHIFT, STALL_WINDOW, 1);
      programs[meter].hold           = 1;
      programs[meter].hold_limit     = STALL_LIMIT;
    end
    programs_with_streams = 1;
    bring_up();
    expired_before = reason_count[DROP_HEAD_EXPIRY];
    model_expired  = sb.held_count(HELD_EXPIRED);
    model_released = sb.held_count(HELD_RELEASED);
    fork
      discard_hold_monitor();
    join_none

    // Discard port stalled before the first frame
    pbuf.discard_stall_percent = 100;
    wait_cycles(4);
    stall_start = cycle;
    stall_watch = 1;
    for (int k = 0; k < STALL_FRAMES; k++) begin
      for (int m = 0; m < STALL_STREAMS; m++) begin
        frame_spec_t spec = spec_default(m, STALL_EGRESS);
        cht_tb_frame frame;
        spec.stream_valid  = 1;
        spec.stream        = HOLD_FIRST + m;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = -1;
        frame              = make_frame(spec);
        frames[m].push_back(frame);
        queue_frame(frame);
      end
    end
    while (accepted_count < total) @(posedge vif.clk);
    last_deadline = 0;
    foreach (frames[m, k]) begin
      time_t deadline = frames[m][k].desc.proc_time + STALL_LIMIT;
      if (k != 0 && (last_deadline == 0 || time_before(last_deadline, deadline)))
        last_deadline = deadline;
    end

    // Every deadline passed by two granules and the look-ahead
    while (time_before(vif.local_time, last_deadline + 2 * (1 << STALL_SHIFT) + 64))
      @(posedge vif.clk);
    stall_cycles = cycle - stall_start;
    offered      = stall_shown && stall_offer.reason == DROP_HEAD_EXPIRY;
    check(offered, "no head expiry offered on the stalled discard port after every deadline");
    foreach (frames[m]) begin
      check(frames[m][0].state == FRAME_DELIVERED || frames[m][0].state == FRAME_SENT ||
                frames[m][0].state == FRAME_READ, $sformatf(
            "first frame of hold stream %0d is in state %s after every deadline",
            HOLD_FIRST + m,
            frames[m][0].state.name()
            ));
    end

    // Discard port free again
    stall_watch                = 0;
    pbuf.discard_stall_percent = 0;
    wait_cycles(STALL_DRAIN);
    check(reason_count[DROP_HEAD_EXPIRY] - expired_before == expected_expired, $sformatf(
          "%0d head expiries within %0d cycles of the discard port resuming, expected %0d",
          reason_count[DROP_HEAD_EXPIRY] - expired_before,
          STALL_DRAIN,
          expected_expired
          ));
    finish_test(200_000);
    first_discard = 0;
    foreach (frames[m, k])
    if (frames[m][k].state == FRAME_DISCARDED &&
        (first_discard == 0 || frames[m][k].done_cycle < first_discard))
      first_discard = frames[m][k].done_cycle;
    foreach (frames[m, k]) begin
      bit released = k == 0;
      if (offered && frames[m][k].handle == 32'(stall_offer.handle))
        check(!released && frames[m][k].done_cycle == first_discard, $sformatf(
              "handle 0x%04h offered during the stall is frame %0d of hold stream %0d, taken in cycle %0d, first discard in cycle %0d",
              stall_offer.handle,
              k,
              HOLD_FIRST + m,
              frames[m][k].done_cycle,
              first_discard
              ));
      check(released ? frames[m][k].state == FRAME_DELIVERED : frames[m][k].state ==
                FRAME_DISCARDED && frames[m][k].reason == DROP_HEAD_EXPIRY, $sformatf(
            "frame %0d of hold stream %0d ends in state %s, reason %0d, expected %s",
            k,
            HOLD_FIRST + m,
            frames[m][k].state.name(),
            frames[m][k].reason,
            released ? "delivered" : "head expiry"
            ));
    end
    check(reason_count[DROP_HEAD_EXPIRY] - expired_before == expected_expired, $sformatf(
          "%0d head expiries in all, expected %0d",
          reason_count[DROP_HEAD_EXPIRY] - expired_before,
          expected_expired
          ));

    // Each judged by the model as a held head against its deadline
    model_expired  = sb.held_count(HELD_EXPIRED) - model_expired;
    model_released = sb.held_count(HELD_RELEASED) - model_released;
    check(model_expired == expected_expired && model_released == STALL_STREAMS, $sformatf(
          "the model judged %0d held expiries and %0d held releases, expected %0d and %0d",
          model_expired,
          model_released,
          expected_expired,
          STALL_STREAMS
          ));
    $display(
        "MEASURED held-head expiry with the discard port stalled for %0d cycles: %0d of %0d frames expired after the port resumed, the one offered during the stall held for %0d cycles and taken first, %0d released, %0d head checks replayed [make test, top_egress_expiry_stalled_%s]",
        stall_cycles, reason_count[DROP_HEAD_EXPIRY] - expired_before, total,
        stall_start + stall_cycles - stall_offer_cycle, delivered_count,
        sb.held_count(HELD_CHECKS), build);
  endtask

  // ===========================================================================
  // Bring-up and dispatch
  // ===========================================================================

  virtual task commit_tables();
    super.commit_tables();
    case (test_name)
      "egress_priority": program_priority();
      "egress_strict":   program_strict();
      "egress_cbs_gate": program_cbs_gate();
      "egress_cbs_swap": program_cbs_swap(SWAP_CBS_OLD_HI, 8'hFF & ~(1 << SWAP_CBS_CLASS));
      "egress_gate_past": program_gate_past();
      default:           ;
    endcase
  endtask

  task run_test();
    case (test_name)
      "egress_priority":     test_egress_priority();
      "egress_strict":       test_egress_strict();
      "egress_cbs_gate":     test_egress_cbs_gate();
      "egress_cbs_swap":     test_egress_cbs_swap();
      "egress_counter_wrap": test_egress_counter_wrap();
      "egress_release_group": test_egress_release_group();
      "egress_gate_past":     test_egress_gate_past();
      "egress_expiry_stalled": test_egress_expiry_stalled();
      default:               super.run_test();
    endcase
  endtask

endclass
