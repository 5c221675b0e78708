// =============================================================================
// cht_tb_tests_select.svh : shapers, gates, statistics and swap tests
// =============================================================================
// Included in the body of cht_tb_tests.

  // ===========================================================================
  // Table access
  // ===========================================================================

  localparam int STATUS_SWAP_PENDING = 32'h0000_0002;
  localparam int IRQ_SWAP_DONE = 32'h0000_0010;
  localparam int GATE_STRIDE = 32;
  localparam int GATE_SCHEDULE = 16;
  localparam int GATE_TIMING = 17;
  localparam int SWAP_WAIT_CYCLES = 400_000;

  typedef enum int {
    ALGORITHM_STRICT = 0,
    ALGORITHM_CBS    = 1,
    ALGORITHM_DRR    = 2
  } algorithm_e;

  task table_write(int unsigned table_id, int unsigned index, int unsigned data[4]);
    apb_write("TBL_SELECT", 0, table_id);
    apb_write("TBL_INDEX", 0, index);
    for (int word = 0; word < 4; word++) apb_write("TBL_DATA", word, data[word]);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
  endtask

  task table_read(int unsigned table_id, int unsigned index, output int unsigned data[4]);
    apb_write("TBL_SELECT", 0, table_id);
    apb_write("TBL_INDEX", 0, index);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    for (int word = 0; word < 4; word++) apb_read("TBL_DATA", word, data[word]);
  endtask

  // Idle slope in bytes per tick as Q8.16
  task shaper_write(int unsigned port, int unsigned traffic_class, algorithm_e algorithm,
                    int unsigned idle_slope = 0, int unsigned hi_credit = 0,
                    int unsigned lo_credit = 0, int unsigned quantum = 0,
                    bit preemptable = 0);
    int unsigned data[4];
    data[0] = algorithm | 32'(preemptable) << 2;
    data[1] = idle_slope & 32'h00FF_FFFF;
    data[2] = (lo_credit & 16'hFFFF) << 16 | (hi_credit & 16'hFFFF);
    data[3] = quantum & 16'hFFFF;
    table_write(TBL_SHAPER, port * 8 + traffic_class, data);
  endtask

  task gate_entry_write(int unsigned port, int unsigned entry, int unsigned mask,
                        int unsigned interval, bit hold = 0);
    int unsigned data[4];
    data = '{mask & 8'hFF | 32'(hold) << 8, interval, 0, 0};
    table_write(TBL_GATE, port * GATE_STRIDE + entry, data);
  endtask

  task gate_schedule_write(int unsigned port, longint unsigned base_time, int unsigned cycle_time,
                           int unsigned last_entry, bit enable);
    int unsigned data[4];
    data = '{base_time[31:0], base_time[63:32], cycle_time, {enable, 4'(last_entry)}};
    table_write(TBL_GATE, port * GATE_STRIDE + GATE_SCHEDULE, data);
  endtask

  function int unsigned ns_per_byte_reset();
    return P == 16 ? 32'h00_CCCC : 32'h03_3333;
  endfunction

  function int unsigned bytes_per_ns_reset();
    return P == 16 ? 32'h1400 : 32'h0500;
  endfunction

  task gate_timing_write(int unsigned port, int unsigned hold_mask, int unsigned lead);
    int unsigned data[4];
    data = '{hold_mask & 8'hFF, lead & 16'hFFFF, ns_per_byte_reset(), bytes_per_ns_reset()};
    table_write(TBL_GATE, port * GATE_STRIDE + GATE_TIMING, data);
  endtask

  function bit swap_pending_now(int unsigned status);
    return (status & STATUS_SWAP_PENDING) != 0;
  endfunction

  // Swap, then wait until the old bank is free again. With hold_intake no
  // descriptor is taken while the COMMAND write is in flight, because the
  // model places the swap at the end of the write and cannot tell which bank
  // such a descriptor took.
  task swap_banks(output longint unsigned pending_cycles, input bit hold_intake = 0);
    int unsigned     status;
    longint unsigned start;
    bit              driving = driver_enable;
    if (hold_intake) begin
      driver_enable = 0;
      while (presenting != null) @(posedge vif.clk);
    end
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
    driver_enable = driving;
    shadow_bank   = 1 - shadow_bank;
    start       = cycle;
    forever begin
      apb_read("STATUS", 0, status);
      check(((status & cht_tb_const("STATUS_ACTIVE_BANK")) != 0) == (shadow_bank == 0), $sformatf(
            "STATUS 0x%08h after swap, shadow bank %0d", status, shadow_bank));
      if (!swap_pending_now(status)) break;
      if (cycle - start > SWAP_WAIT_CYCLES)
        fail($sformatf("swap_pending still set %0d cycles after the swap", cycle - start));
      wait_cycles(64);
    end
    pending_cycles = cycle - start;
  endtask

  // ===========================================================================
  // End-of-test statistics
  // ===========================================================================
  // Every entry that the traffic touched is read through the table window and
  // compared word by word with the model, as are index 0 and the last index of
  // each table, which keeps the check from passing on an empty list.

  longint unsigned stat_entries;
  longint unsigned stat_nonzero;

  function int unsigned stat_table_size(int unsigned table_id);
    case (table_id)
      TBL_STAT_ADMIT: return cfg.streams;
      TBL_STAT_SQ:    return P * P * 4;
      default:        return P * 8;
    endcase
  endfunction

  task check_stat_entry(int unsigned table_id, int unsigned index);
    int unsigned data[4];
    apb_write("TBL_INDEX", 0, index);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    for (int word = 0; word < 4; word++) begin
      int          known;
      int unsigned wanted = cht_dpi_stats_expect(sb.model, table_id, index, word, known);
      int unsigned mask = cht_dpi_stats_mask(sb.model, table_id, word);
      apb_read("TBL_DATA", word, data[word]);
      check((data[word] & mask) == wanted, $sformatf(
            "statistics table %0d entry %0d word %0d reads 0x%08h, model expects 0x%08h (mask 0x%08h)",
            table_id,
            index,
            word,
            data[word],
            wanted,
            mask
            ));
      if (wanted != 0) stat_nonzero++;
    end
    stat_entries++;
  endtask

  task check_statistics();
    int unsigned tables[3] = '{TBL_STAT_ADMIT, TBL_STAT_SQ, TBL_STAT_TQ};
    stat_entries = 0;
    stat_nonzero = 0;
    foreach (tables[t]) begin
      int unsigned table_id = tables[t];
      int unsigned last = stat_table_size(table_id) - 1;
      bit          seen_last = 0;
      apb_write("TBL_SELECT", 0, table_id);
      check_stat_entry(table_id, 0);
      for (int k = 0;; k++) begin
        int unsigned index = cht_dpi_stats_used(sb.model, table_id, k);
        if (index == 32'hFFFF_FFFF) break;
        if (index == last) seen_last = 1;
        if (index != 0) check_stat_entry(table_id, index);
      end
      if (!seen_last) check_stat_entry(table_id, last);
    end
    $display("statistics: %0d entries compared with the model, %0d non-zero words", stat_entries,
             stat_nonzero);
    check(stat_nonzero != 0 || accepted_count == 0,
          "statistics check compared no counted event although traffic was accepted");
  endtask

  // ===========================================================================
  // Shares of shaped and round-robin classes
  // ===========================================================================
  // One port runs two CBS classes and two DRR classes, all kept backlogged by
  // best-effort frames of one fixed length per class. Dequeues are counted at
  // the dequeue probe over a window of local ticks. A CBS class must send
  // I * T wire bytes within hi_credit plus its own largest wire length, and
  // the DRR classes must fit one number of rounds R with each class within
  // twice (Q + W) of R * Q, which allows for the window's cut through a round
  // at either end.

  localparam int SHARE_PORT = 1;
  localparam int SHARE_HI_CREDIT = 600;
  localparam int SHARE_LO_CREDIT = 1600;

  int unsigned     share_pcp      [4]  = '{0, 2, 4, 6};
  int unsigned     share_length   [4]  = '{512, 128, 256, 64};
  real             share_fraction [4]  = '{0.0, 0.0, 0.10, 0.20};
  int unsigned     share_quantum  [4]  = '{1000, 3000, 0, 0};
  real             share_offered  [4]  = '{0.60, 0.90, 0.15, 0.30};
  longint unsigned share_dequeues [8];
  bit              share_counting;

  task program_shares();
    int unsigned ticks_per_byte = cht_tb_const(
        P == 16 ? "PORT_TICKS_LARGE_RESET" : "PORT_TICKS_SMALL_RESET"
    );
    real port_bytes_per_tick = 65536.0 / real'(ticks_per_byte);
    for (int c = 0; c < 4; c++) begin
      if (share_fraction[c] > 0.0)
        shaper_write(SHARE_PORT, c, ALGORITHM_CBS,
                     int'(share_fraction[c] * port_bytes_per_tick * 65536.0), SHARE_HI_CREDIT,
                     SHARE_LO_CREDIT);
      else shaper_write(SHARE_PORT, c, ALGORITHM_DRR, 0, 0, 0, share_quantum[c]);
    end
  endtask

  function int unsigned share_wire(int unsigned traffic_class, int unsigned mode);
    return share_length[traffic_class] + (mode == EDIT_INSERT ? TAG_BYTES : 0) + WIRE_OVERHEAD;
  endfunction

  task share_monitor();
    forever begin
      @(posedge vif.clk);
      if (share_counting && vif.dequeue_valid && vif.dequeue_ready &&
          32'(vif.dequeue.port) == SHARE_PORT)
        share_dequeues[vif.dequeue.traffic_class]++;
    end
  endtask

  task test_shares();
    int unsigned mode = EDIT_TRANSPARENT;
    string mode_name;
    int unsigned ticks_per_byte = cht_tb_const(
        P == 16 ? "PORT_TICKS_LARGE_RESET" : "PORT_TICKS_SMALL_RESET"
    );
    real port_bytes_per_tick = 65536.0 / real'(ticks_per_byte);
    longint unsigned window_cycles = P == 16 ? 120_000 : 240_000;
    int unsigned frames[4];
    int unsigned start_time;
    int unsigned ticks;
    real drr_low = 0.0;
    real drr_high = 1.0e12;
    real drr_bytes[2];

    void'($value$plusargs("mode=%d", mode));
    mode_name = mode == EDIT_INSERT ? "insert" : "transparent";
    bring_up();
    set_edit_mode(SHARE_PORT, mode);
    pbuf.latency_min = 2;
    pbuf.latency_max = 16;

    // Offered load per class as frames over the window plus the warm-up
    for (int c = 0; c < 4; c++)
      frames[c] = int'(share_offered[c] * port_bytes_per_tick * real'(window_cycles + 40_000) /
                       real'(share_wire(c, mode)));
    begin
      int unsigned     left                                                    [4] = frames;
      int unsigned     total = frames[0] + frames[1] + frames[2] + frames[3];
      real             interval = real'(window_cycles + 40_000) / real'(total);
      longint unsigned start = cycle + 100;
      for (int i = 0; i < total; i++) begin
        int unsigned c;
        frame_spec_t spec;
        cht_tb_frame frame;
        do c = $urandom_range(3); while (left[c] == 0);
        left[c]--;
        spec            = spec_route(ROUTE_BEST_EFFORT, $urandom_range(P - 1), SHARE_PORT);
        spec.pcp        = share_pcp[c];
        spec.tag        = 0;
        spec.length_max = 1514;
        frame           = make_frame(spec);
        resize_frame(frame, share_length[c]);
        frame.not_before = start + longint'(real'(i) * interval);
        queue_frame(frame);
      end
    end

    fork
      share_monitor();
    join_none
    wait_cycles(40_000);
    start_time     = vif.local_time;
    share_counting = 1;
    wait_cycles(window_cycles);
    share_counting = 0;
    ticks          = vif.local_time - start_time;

    for (int c = 0; c < 4; c++) begin
      real bytes = real'(share_dequeues[c]) * real'(share_wire(c, mode));
      int  algorithm;
      real idle;
      int  hi_credit;
      int  quantum;
      cht_dpi_shaper(sb.model, SHARE_PORT, c, algorithm, idle, hi_credit, quantum);
      if (algorithm == ALGORITHM_CBS) begin
        real wanted = idle * real'(ticks);
        real bound = real'(hi_credit + share_wire(c, mode));
        $display(
            "MEASURED CBS class %0d, %s mode: %0.0f wire bytes in %0d ticks, model I * T = %0.0f, difference %0.0f, bound %0.0f (%0.2f %% of the port, slope %0.2f %%) [make test, top_shares_%s_%s]",
            c, mode_name, bytes, ticks, wanted, bytes - wanted, bound,
            100.0 * bytes / (port_bytes_per_tick * real'(ticks)),
            100.0 * idle / port_bytes_per_tick, mode_name, build);
        check(bytes - wanted <= bound && wanted - bytes <= bound, $sformatf(
              "CBS class %0d sent %0.0f wire bytes, model expects %0.0f within %0.0f",
              c,
              bytes,
              wanted,
              bound
              ));
      end else begin
        real slack = 2.0 * real'(quantum + share_wire(c, mode));
        real low = (bytes - slack) / real'(quantum);
        real high = (bytes + slack) / real'(quantum);
        drr_bytes[c] = bytes;
        if (low > drr_low) drr_low = low;
        if (high < drr_high) drr_high = high;
      end
    end
    begin
      real model_share = cht_dpi_expected_share(
          sb.model, SHARE_PORT, 1, 4'hF, ticks_per_byte
      ) / (cht_dpi_expected_share(
          sb.model, SHARE_PORT, 0, 4'hF, ticks_per_byte
      ) + cht_dpi_expected_share(
          sb.model, SHARE_PORT, 1, 4'hF, ticks_per_byte
      ));
      $display(
          "MEASURED DRR classes 1 and 0 (quanta 3000 and 1000): %0.0f and %0.0f wire bytes, class 1 share %0.3f, model %0.3f, rounds %0.1f to %0.1f [make test, top_shares_%s_%s]",
          drr_bytes[1], drr_bytes[0], drr_bytes[1] / (drr_bytes[0] + drr_bytes[1]), model_share,
          drr_low, drr_high, mode_name, build);
      check(drr_low <= drr_high, $sformatf(
            "DRR bytes %0.0f and %0.0f fit no common number of rounds", drr_bytes[1], drr_bytes[0]
            ));
      check(drr_bytes[0] > 0 && drr_bytes[1] > 0, "a DRR class sent nothing in the window");
    end
    finish_test(4_000_000);
  endtask

  // ===========================================================================
  // Gate schedules
  // ===========================================================================
  // Two ports run list A, in which classes 0, 1 and 2 open in turn and class 3
  // never opens. Frames of every length up to 1,514 bytes keep the closing
  // windows busy, so long frames meet the guard band. Every frame at the MAC
  // is checked against the schedule by the model. After the swap to list B,
  // in which class 3 opens, the first class 3 frame must not start before the
  // new list's first cycle, and swap_pending must not clear before it.

  localparam int GATE_PORTS = 2;
  localparam int GATE_LEAD_NS = 400;
  localparam int GATE_CYCLE_NS = 12_000;

  int unsigned     gate_pcp         [        4]  = '{0, 2, 4, 6};
  longint unsigned gate_base_a;
  longint unsigned class3_first_sync[MAX_PORTS];
  bit              class3_watch;

  task class3_monitor();
    forever begin
      @(posedge vif.clk);
      if (class3_watch)
        for (int p = 0; p < GATE_PORTS; p++)
        if (vif.dequeue_valid && vif.dequeue_ready && 32'(vif.dequeue.port) == p &&
              vif.dequeue.traffic_class == 3 && class3_first_sync[p] == 0)
          class3_first_sync[p] = vif.sync_time;
    end
  endtask

  // Windows are scaled with the line rate, so the longest frame fits every
  // window of both lists in both builds (1,538 wire bytes take 1.23 us at
  // 10 Gb/s and 4.9 us at 2.5 Gb/s)
  function int unsigned gate_scale();
    return P == 16 ? 1 : 4;
  endfunction

  task program_list_a(int unsigned port, longint unsigned base);
    gate_entry_write(port, 0, 8'h01, 3_000 * gate_scale());
    gate_entry_write(port, 1, 8'h02, 2_000 * gate_scale());
    gate_entry_write(port, 2, 8'h04, 4_000 * gate_scale());
    gate_entry_write(port, 3, 8'h07, 3_000 * gate_scale());
    gate_schedule_write(port, base, GATE_CYCLE_NS * gate_scale(), 3, 1);
    gate_timing_write(port, 8'hFF, GATE_LEAD_NS);
  endtask

  task program_list_b(int unsigned port, longint unsigned base);
    gate_entry_write(port, 0, 8'h08, 2_500 * gate_scale());
    gate_entry_write(port, 1, 8'h03, 2_500 * gate_scale());
    gate_entry_write(port, 2, 8'h0F, 1_000 * gate_scale());
    gate_schedule_write(port, base, 10_000 * gate_scale(), 2, 1);
    gate_timing_write(port, 8'hFF, GATE_LEAD_NS);
  endtask

  task queue_gate_traffic(int unsigned count, bit with_class3);
    for (int i = 0; i < count; i++) begin
      int unsigned c = with_class3 ? $urandom_range(3) : $urandom_range(2);
      frame_spec_t spec = spec_route(
          ROUTE_BEST_EFFORT, $urandom_range(P - 1), $urandom_range(GATE_PORTS - 1)
      );
      spec.pcp        = gate_pcp[c];
      spec.length_max = $urandom_range(3) == 0 ? 1514 : 400;
      spec.length_min = spec.length_max == 1514 ? 1000 : MIN_FRAME;
      spec.gap        = $urandom_range(P == 16 ? 200 : 700);
      queue_frame(make_frame(spec));
    end
  endtask

  task test_gates();
    longint unsigned switch_early[MAX_PORTS];
    longint unsigned switch_late [MAX_PORTS];
    longint unsigned swap_sync;
    int unsigned     status;

    bring_up();
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 16;
    mac.stall_percent = 0;

    fork
      class3_monitor();
    join_none
    queue_gate_traffic(P == 16 ? 1600 : 500, 0);
    while (send_queue.size() != 0) @(posedge vif.clk);

    // Class 3 frames are taken while list A runs and wait for list B
    while (vif.sync_time < gate_base_a + 1_000) @(posedge vif.clk);
    class3_watch = 1;
    for (int i = 0; i < 8; i++) begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, i % P, i % GATE_PORTS);
      spec.pcp = gate_pcp[3];
      queue_frame(make_frame(spec));
    end
    queue_gate_traffic(P == 16 ? 400 : 150, 1);
    while (send_queue.size() != 0 || presenting != null) @(posedge vif.clk);
    wait_cycles(2000);
    for (int p = 0; p < GATE_PORTS; p++)
      check(class3_first_sync[p] == 0, $sformatf(
            "port %0d dequeued class 3 at %0d ns, list A never opens it", p, class3_first_sync[p]));

    // List B into the shadow bank (the old list A bank, free again), swap
    for (int p = 0; p < GATE_PORTS; p++) program_list_b(p, vif.sync_time + 5_000);
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
    shadow_bank = 1 - shadow_bank;
    swap_sync   = vif.sync_time;
    for (int p = 0; p < GATE_PORTS; p++) begin
      switch_early[p] = cht_dpi_new_cycle_start(sb.model, p, 0);
      switch_late[p]  = cht_dpi_new_cycle_start(sb.model, p, 1);
      $display("port %0d: swap seen at %0d ns, list B predicted from %0d to %0d ns", p, swap_sync,
               switch_early[p], switch_late[p]);
      check(switch_early[p] > swap_sync - 1000 && switch_late[p] != 0, $sformatf(
            "model gives no new gate cycle for port %0d", p));
    end

    // Pending until every port has started a cycle of list B
    forever begin
      longint unsigned seen = vif.sync_time;
      apb_read("STATUS", 0, status);
      if (!swap_pending_now(status)) begin
        for (int p = 0; p < GATE_PORTS; p++)
        check(seen >= switch_early[p], $sformatf(
              "swap_pending cleared at %0d ns, before port %0d starts list B at %0d ns",
              seen,
              p,
              switch_early[p]
              ));
        break;
      end
      check(seen < switch_late[0] + 2_000 && seen < switch_late[GATE_PORTS-1] + 2_000, $sformatf(
            "swap_pending still set at %0d ns, list B started by %0d ns", seen, switch_late[0]));
      wait_cycles(32);
    end

    // The old bank is open to APB again
    apb_write("TBL_SELECT", 0, TBL_GATE);
    apb_write("TBL_INDEX", 0, GATE_SCHEDULE);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    queue_gate_traffic(P == 16 ? 800 : 300, 1);

    drain(3_000_000);
    for (int p = 0; p < GATE_PORTS; p++) begin
      check(class3_first_sync[p] != 0, $sformatf("port %0d sent no class 3 frame", p));
      // The dequeue follows the gate view, which lags the engine by 4 cycles
      check(class3_first_sync[p] >= switch_early[p], $sformatf(
            "port %0d dequeued class 3 at %0d ns, list B starts at %0d ns",
            p,
            class3_first_sync[p],
            switch_early[p]
            ));
      $display(
          "MEASURED port %0d: first class 3 dequeue %0d ns after the earliest start of list B [make test, top_gates_%s]",
          p, class3_first_sync[p] - switch_early[p], build);
    end
    $display(
        "MEASURED gate check: %0d frames against the schedule, 0 outside an open window, %0d exempt near a list start [make test, top_gates_%s]",
        gate_checked, gate_exempt, build);
    check(gate_checked > (P == 16 ? 2400 : 800), $sformatf(
          "only %0d frames checked against the gates", gate_checked));
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Swap with descriptors held in the pipeline
  // ===========================================================================
  // Discards are held by the packet buffer, so descriptors of a disabled
  // stream stop the filter and hold good descriptors behind them. The swap
  // then leaves old-bank users in flight: every access to the old bank must
  // be refused until they have drained and port 0 has started a gate cycle
  // of its new list. The stream that the held descriptors use is disabled in
  // the new bank, so each of them shows which bank it read. With +swap_gates=0
  // no list runs, and only the descriptors hold the swap.

  localparam int SWAP_GOOD_STREAM = SHAPED_STREAMS;  // unshaped stream 16

  longint unsigned long_base;
  bit              swap_gates = 1;

  task program_long_list();
    void'($value$plusargs("swap_gates=%d", swap_gates));
    if (!swap_gates) return;
    long_base = vif.sync_time + 40_000;
    program_list_a(0, long_base);
    gate_schedule_write(0, long_base, 60_000, 3, 1);
  endtask

  task test_swap_stall();
    longint unsigned accepted_before;
    longint unsigned swap_cycle;
    longint unsigned released_cycle;
    longint unsigned last_accepted;
    longint unsigned switch_early;
    longint unsigned switch_late;
    longint unsigned drained_sync;
    int unsigned     status;
    int unsigned     data;
    int unsigned     irq;
    cht_tb_frame     held            [$];
    cht_tb_frame     later           [$];

    bring_up();

    // The new bank holds the same streams with the good one disabled, and
    // the same long list on port 0, so the gate condition keeps
    // swap_pending set after the descriptors have drained
    program_long_list();
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_cfg[index]) begin
      stream_cfg_t entry = stream_cfg[index];
      if (index == SWAP_GOOD_STREAM) entry.enable = 0;
      write_stream(index, entry);
    end
    apb_write("IRQ_STATUS", 0, IRQ_SWAP_DONE);
    if (swap_gates) while (vif.sync_time < long_base + 2_000) @(posedge vif.clk);

    // Discards stop, then disabled-stream and good descriptors pile up
    pbuf.discard_stall_percent = 100;
    for (int i = 0; i < 48; i++) begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, i % P, (i + 1) % P);
      cht_tb_frame frame;
      if (i % 3 == 0) begin
        spec.stream_valid  = 1;
        spec.stream        = STREAM_DISABLED;
        spec.expect_reason = DROP_STREAM;
      end else begin
        spec.stream_valid = 1;
        spec.stream       = SWAP_GOOD_STREAM;
      end
      spec.length_max = 256;
      frame           = make_frame(spec);
      queue_frame(frame);
      if (i % 3 != 0) held.push_back(frame);
    end
    do begin
      accepted_before = accepted_count;
      wait_cycles(400);
    end while (accepted_count != accepted_before);
    check(send_queue.size() != 0 || presenting != null,
          "the pipeline took every descriptor, none is left to take the new bank");
    check(discarded_count == 0, "a discard left while the packet buffer held them");

    // Held descriptors read the old bank, later ones the new
    foreach (held[i]) begin
      if (held[i].state == FRAME_ACCEPTED) held[i].expect_reason = 0;
      else begin
        held[i].expect_reason = DROP_STREAM;
        later.push_back(held[i]);
      end
    end
    check(later.size() != 0 && later.size() != held.size(), $sformatf(
          "%0d of %0d good descriptors were held in the pipeline",
          held.size() - later.size(),
          held.size()
          ));

    apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
    shadow_bank  = 1 - shadow_bank;
    swap_cycle   = cycle;
    switch_early = cht_dpi_new_cycle_start(sb.model, 0, 0);
    switch_late  = cht_dpi_new_cycle_start(sb.model, 0, 1);

    // Every old-bank access is refused at once
    apb_read("STATUS", 0, status);
    check(swap_pending_now(status), $sformatf("STATUS 0x%08h right after the swap", status));
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    apb_write("TBL_INDEX", 0, SWAP_GOOD_STREAM);
    apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), cht_tb_const("TBL_COMMAND_WRITE"),
                "stream table write while the swap is pending");
    apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), cht_tb_const("TBL_COMMAND_READ"),
                "stream table read while the swap is pending");
    if (swap_gates) begin
      apb_write("TBL_SELECT", 0, TBL_SHAPER);
      apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), cht_tb_const("TBL_COMMAND_WRITE"),
                  "shaper table write while the swap is pending");
      apb_write("TBL_SELECT", 0, TBL_GATE);
      apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), cht_tb_const("TBL_COMMAND_READ"),
                  "gate table read while the swap is pending");
    end
    apb_refused(0, cht_tb_reg("CLASS_MIN", 0), 0, "CLASS_MIN read while the swap is pending");
    apb_refused(1, cht_tb_reg("ALPHA", 0), 0, "ALPHA write while the swap is pending");
    apb_refused(1, cht_tb_reg("COMMAND", 0), cht_tb_const("COMMAND_SWAP"),
                "second swap while the swap is pending");
    apb_write("TBL_SELECT", 0, TBL_STAT_TQ);
    apb_write("TBL_INDEX", 0, 0);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));

    // Still pending while the held descriptors stay
    wait_cycles(3000);
    apb_read("STATUS", 0, status);
    check(swap_pending_now(status), $sformatf(
          "STATUS 0x%08h with descriptors of the old bank still held", status));
    apb_read("IRQ_STATUS", 0, irq);
    check((irq & IRQ_SWAP_DONE) == 0, "SWAP_DONE set while the swap is pending");

    // Release, drain, then wait for the gate cycle of the new list
    pbuf.discard_stall_percent = 0;
    released_cycle             = cycle;
    while (live.size() != 0 || send_queue.size() != 0 || presenting != null) @(posedge vif.clk);
    last_accepted = cycle;
    drained_sync  = vif.sync_time;
    forever begin
      longint unsigned seen = vif.sync_time;
      apb_read("STATUS", 0, status);
      if (!swap_pending_now(status)) begin
        check(seen >= switch_early, $sformatf(
              "swap_pending cleared at %0d ns, before port 0 starts its new list at %0d ns",
              seen,
              switch_early
              ));
        break;
      end
      check(seen < (switch_late > drained_sync ? switch_late : drained_sync) + 2_000, $sformatf(
            "swap_pending still set at %0d ns, the new list started by %0d ns, drained at %0d ns",
            seen,
            switch_late,
            drained_sync
            ));
      wait_cycles(32);
    end
    apb_read("IRQ_STATUS", 0, irq);
    check((irq & IRQ_SWAP_DONE) != 0, "SWAP_DONE not set when swap_pending cleared");
    $display(
        "MEASURED swap with held descriptors: pending %0d cycles after the swap, drained %0d cycles after release, list start %0d to %0d ns [make test, top_swap_stall_%s]",
        cycle - swap_cycle, last_accepted - released_cycle, switch_early, switch_late, build);

    // The old bank is reachable again and still holds the good stream enabled
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    read_back_stream(SWAP_GOOD_STREAM, stream_cfg[SWAP_GOOD_STREAM]);
    apb_read("CLASS_MIN", 0, data);
    check(data == class_min_cfg[0], $sformatf("CLASS_MIN[0] reads %0d after the swap", data));
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Swaps under traffic
  // ===========================================================================
  // Random traffic runs through three swaps that change the buffer
  // thresholds, the shaper table and the stream routes while frames wait in
  // their queues. The model judges every admission against the bank the
  // descriptor took. Regulator rates and damper deltas are not changed.

  task test_swap_traffic();
    longint unsigned pending;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    mac.stall_percent = 5;
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_cfg[index]) write_stream(index, stream_cfg[index]);
    queue_random(P == 16 ? 6000 : 3000, 1514, gap_for_load(400, 95), 2000);
    for (int round = 0; round < 3; round++) begin
      wait_cycles(P == 16 ? 40_000 : 60_000);
      for (int c = 0; c < NUM_TC; c++) class_min_cfg[c] = round == 1 ? 2 : 8;
      alpha_cfg          = round == 1 ? 32'hEEEE_EEEE : 32'h1111_1111 * round;
      thresholds_changed = 1;
      for (int c = 0; c < NUM_TC; c++) apb_write("CLASS_MIN", c, class_min_cfg[c]);
      apb_write("ALPHA", 0, alpha_cfg);
      for (int p = 0; p < P; p++)
      shaper_write(p, round, ALGORITHM_DRR, 0, 0, 0, 1600 + 100 * round);
      apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
      for (int s = 0; s < SHAPED_STREAMS; s++) begin
        stream_cfg[s].latency_class = (s + round + 1) % 4;
        write_stream(s, stream_cfg[s]);
      end
      swap_banks(pending, 1);
      $display("swap %0d: swap_pending for %0d cycles under traffic", round, pending);
      // The other bank must match before the next round edits it
      apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
      for (int s = 0; s < SHAPED_STREAMS; s++) write_stream(s, stream_cfg[s]);
      for (int c = 0; c < NUM_TC; c++) apb_write("CLASS_MIN", c, class_min_cfg[c]);
      apb_write("ALPHA", 0, alpha_cfg);
    end
    finish_test(3_000_000);
  endtask

  // ===========================================================================
  // Throughput with shapers and gates programmed open
  // ===========================================================================
  // Classes 0 and 1 run DRR, 2 and 3 CBS with a slope just below the line
  // rate, and every port runs a two-entry list with all gates open, so the
  // line-rate test also crosses every gate entry change.

  longint unsigned open_base;

  task program_open();
    int unsigned ticks_per_byte = cht_tb_const(
        P == 16 ? "PORT_TICKS_LARGE_RESET" : "PORT_TICKS_SMALL_RESET"
    );
    int unsigned slope = int'(0.98 * 65536.0 * 65536.0 / real'(ticks_per_byte));
    open_base = vif.sync_time + 60_000;
    for (int p = 0; p < P; p++) begin
      shaper_write(p, 0, ALGORITHM_DRR, 0, 0, 0, 1600);
      shaper_write(p, 1, ALGORITHM_DRR, 0, 0, 0, 3200);
      shaper_write(p, 2, ALGORITHM_CBS, slope, 4000, 2000);
      shaper_write(p, 3, ALGORITHM_CBS, slope, 4000, 2000);
      gate_entry_write(p, 0, 8'hFF, 3_000);
      gate_entry_write(p, 1, 8'hFF, 2_000);
      gate_schedule_write(p, open_base, 5_000, 1, 1);
      gate_timing_write(p, 8'hFF, GATE_LEAD_NS);
    end
  endtask

  task test_throughput_shaped();
    test_throughput();
  endtask

  // ===========================================================================
  // Bring-up hooks
  // ===========================================================================
  // Tables go into the shadow bank before the bring-up swap, so the first
  // active bank holds them together with the streams.

  task select_program();
    case (test_name)
      "shares":            program_shares();
      "gates": begin
        gate_base_a = vif.sync_time + 40_000;
        for (int p = 0; p < GATE_PORTS; p++) program_list_a(p, gate_base_a);
      end
      "swap_stall":        program_long_list();
      "throughput_shaped": program_open();
      "preempt_smoke":     program_preempt_smoke();
      default:             ;
    endcase
  endtask

  task select_settle();
    if (test_name == "throughput_shaped")
      while (vif.sync_time < open_base + 1_000) @(posedge vif.clk);
  endtask
