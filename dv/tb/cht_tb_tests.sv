// =============================================================================
// cht_tb_tests.sv : top-level test sequences
// =============================================================================

class cht_tb_tests extends cht_tb_env;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
    for (int c = 0; c < NUM_TC; c++) class_min_cfg[c] = cht_tb_const("CLASS_MIN_RESET");
    for (int p = 0; p < MAX_PORTS; p++) port_min_cfg[p] = cht_tb_const("PORT_MIN_RESET");
    alpha_cfg          = cht_tb_const("ALPHA_RESET");
    thresholds_changed = 0;
  endfunction

  // ===========================================================================
  // Stream set
  // ===========================================================================

  localparam int SHAPED_STREAMS = 16;  // streams 0 to 15, latency class s % 4
  localparam int UNSHAPED_STREAMS = 8;  // streams 16 to 23
  localparam int STREAM_SHARE = 48;  // share-limited, shaped
  localparam int STREAM_PCP = 49;  // priority 5 checked
  localparam int STREAM_SDU = 50;  // largest SDU 200 bytes
  localparam int STREAM_DISABLED = 51;  // written with enable 0
  localparam int STREAM_UNWRITTEN = 60;

  int unsigned shadow_bank;

  // Buffer thresholds written before the next swap
  int unsigned class_min_cfg      [   NUM_TC];
  int unsigned port_min_cfg       [MAX_PORTS];
  int unsigned alpha_cfg;
  bit          thresholds_changed;

  function stream_cfg_t stream_plain(bit shaped, int unsigned latency_class);
    stream_cfg_t entry;
    entry.enable          = 1;
    entry.pcp_check       = 0;
    entry.pcp             = 0;
    entry.max_sdu         = 1522;
    entry.shaped          = shaped;
    entry.latency_class   = latency_class;
    entry.share           = 0;
    entry.regulator_valid = 0;
    entry.regulator       = 0;
    entry.damp            = 0;
    entry.meter_valid     = 0;
    entry.meter           = 0;
    return entry;
  endfunction

  function void default_streams();
    stream_cfg.delete();
    for (int s = 0; s < SHAPED_STREAMS; s++) stream_cfg[s] = stream_plain(1, s % 4);
    for (int s = 0; s < UNSHAPED_STREAMS; s++) stream_cfg[SHAPED_STREAMS+s] = stream_plain(0, 0);
  endfunction

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task wait_pclk(int unsigned count);
    repeat (count) @(posedge vif.pclk);
  endtask

  // Polls ID until a transfer executes, which needs init_done (registers)
  task wait_init();
    int unsigned data;
    bit          error;
    bit          aborted;
    for (int attempt = 0; attempt < 4000; attempt++) begin
      apb_transfer(0, cht_tb_reg("ID", 0), 0, data, error, aborted);
      if (!error && !aborted) begin
        check(data == cht_tb_const("ID_VALUE"), $sformatf("ID reads 0x%08h", data));
        wait_pclk(8);
        return;
      end
      check(data == 0, "a read with PSLVERR returned data");
      wait_pclk(32);
    end
    fail("initialization did not end");
  endtask

  function void reset_bookkeeping();
    for (int p = 0; p < MAX_PORTS; p++) edit_mode[p] = EDIT_TRANSPARENT;
    tag_ethertype = cht_tb_const("TAG_ETHERTYPE_RESET");
    max_frame     = cht_tb_const("MAX_FRAME_RESET");
    shadow_bank   = 1;
    for (int r = 0; r < NUM_DROP_REASONS; r++) reason_count[r] = 0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      fcs_events[p]    = 0;
      read_events[p]   = 0;
      length_events[p] = 0;
    end
  endfunction

  task power_up();
    reset_bookkeeping();
    driver_enable = 1;
    wait_pclk(3);
    wait_cycles(3);
    @(negedge vif.pclk);
    vif.presetn = 1'b1;
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    wait_init();
  endtask

  task check_identity();
    int unsigned data;
    apb_expect("ID", 0, cht_tb_const("ID_VALUE"));
    apb_read("BUILD_PORTS", 0, data);
    check(data[7:0] == P && data[15:8] == 4 && data[23:16] == 8, $sformatf(
          "BUILD_PORTS reads 0x%08h", data));
    apb_expect("BUILD_LINE_RATE", 0, cfg.line_rate_mbps);
    apb_expect("BUILD_STREAMS", 0, cfg.streams);
    apb_expect("BUILD_METERS", 0, cfg.meters);
    apb_expect("BUILD_DESCRIPTORS", 0, cfg.descriptors);
    apb_expect("FREE_COUNT", 0, cfg.descriptors);
    apb_expect("CONTROL", 0, cht_tb_const("CONTROL_RESET"));
    apb_expect("TAG_ETHERTYPE", 0, cht_tb_const("TAG_ETHERTYPE_RESET"));
    apb_expect("MAX_FRAME", 0, cht_tb_const("MAX_FRAME_RESET"));
    apb_expect("PORT_BYTE_LIMIT", P - 1, cht_tb_const("PORT_BYTE_LIMIT_RESET"));
    apb_expect("PORT_TICKS_PER_BYTE", 0, cht_tb_const(
               P == 16 ? "PORT_TICKS_LARGE_RESET" : "PORT_TICKS_SMALL_RESET"));
  endtask

  task write_stream(int unsigned index, stream_cfg_t entry);
    apb_write("TBL_INDEX", 0, index);
    for (int word = 0; word < 2; word++)
      apb_write("TBL_DATA", word, cht_tb_stream_word(
                word,
                entry.enable,
                entry.pcp_check,
                entry.pcp,
                entry.max_sdu,
                entry.meter_valid,
                entry.meter,
                entry.regulator_valid,
                entry.regulator,
                entry.shaped,
                entry.latency_class,
                entry.damp,
                entry.share
                ));
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
  endtask

  task read_back_stream(int unsigned index, stream_cfg_t entry);
    int unsigned data;
    apb_write("TBL_INDEX", 0, index);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    for (int word = 0; word < 4; word++) begin
      int unsigned wanted = word < 2 ? cht_tb_stream_word(
          word,
          entry.enable,
          entry.pcp_check,
          entry.pcp,
          entry.max_sdu,
          entry.meter_valid,
          entry.meter,
          entry.regulator_valid,
          entry.regulator,
          entry.shaped,
          entry.latency_class,
          entry.damp,
          entry.share
      ) : 0;
      apb_read("TBL_DATA", word, data);
      check(data == wanted, $sformatf(
            "stream %0d word %0d reads 0x%08h, expected 0x%08h", index, word, data, wanted));
    end
  endtask

  // Streams and thresholds go to the shadow bank, then one swap makes them
  // active. Port registers are not banked and are written directly.
  task commit_config();
    longint unsigned swap_cycles;
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_cfg[index]) write_stream(index, stream_cfg[index]);
    if (thresholds_changed) begin
      for (int c = 0; c < NUM_TC; c++) apb_write("CLASS_MIN", c, class_min_cfg[c]);
      for (int p = 0; p < P; p++) apb_write("PORT_MIN", p, port_min_cfg[p]);
      apb_write("ALPHA", 0, alpha_cfg);
    end
    foreach (stream_cfg[index]) begin
      read_back_stream(index, stream_cfg[index]);
      break;
    end
    commit_preemptable();
    commit_tables();
    swap_banks(swap_cycles);
  endtask

  // Further banked tables of a test, written to the shadow bank before the swap
  virtual task commit_tables();
  endtask

  task set_edit_mode(int unsigned port, int unsigned mode);
    apb_write("PORT_EDIT_MODE", port, mode);
    edit_mode[port] = mode;
  endtask

  // Standard bring-up: reset, identity, tag EtherType and streams
  task bring_up();
    power_up();
    check_identity();
    apb_write("TAG_ETHERTYPE", 0, lib.tag_ethertype);
    tag_ethertype = lib.tag_ethertype;
    apb_write("IRQ_ENABLE", 0, cht_tb_const("IRQ_ALL"));
    if (stream_cfg.size() == 0) default_streams();
    select_program();
    commit_config();
    select_settle();
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  typedef enum int {
    ROUTE_BEST_EFFORT,  // no stream handle
    ROUTE_UNSHAPED,     // unshaped stream
    ROUTE_SHAPED        // shaped stream
  } route_e;

  function frame_spec_t spec_route(route_e route, int unsigned ingress, int unsigned egress);
    frame_spec_t spec = spec_default(ingress, egress);
    spec.length_max = 1514;
    case (route)
      ROUTE_UNSHAPED: begin
        spec.stream_valid = 1;
        spec.stream       = SHAPED_STREAMS + $urandom_range(UNSHAPED_STREAMS - 1);
      end
      ROUTE_SHAPED: begin
        spec.stream_valid = 1;
        spec.stream       = $urandom_range(SHAPED_STREAMS - 1);
      end
      default: ;
    endcase
    return spec;
  endfunction

  function route_e random_route();
    int unsigned pick = $urandom_range(2);
    return route_e'(pick);
  endfunction

  // Mean gap that offers the given percentage of the total line rate
  function int unsigned gap_for_load(int unsigned mean_bytes, int unsigned percent);
    real bytes_per_cycle = real'(P) * real'(cfg.line_rate_mbps) / (8.0 * 480.0);
    real cycles = real'(mean_bytes + WIRE_OVERHEAD) / bytes_per_cycle;
    cycles = cycles * 100.0 / real'(percent);
    return cycles < 1.0 ? 0 : int'(cycles);
  endfunction

  function void queue_random(int unsigned count, int unsigned length_max, int unsigned mean_gap,
                             int unsigned lead_max);
    for (int i = 0; i < count; i++) begin
      route_e      route = random_route();
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), $urandom_range(P - 1));
      spec.length_max = length_max;
      spec.gap        = mean_gap == 0 ? 0 : $urandom_range(2 * mean_gap);
      if (route == ROUTE_SHAPED && lead_max != 0) spec.proc_lead = $urandom_range(lead_max);
      queue_frame(make_frame(spec));
    end
  endfunction

  // ===========================================================================
  // Drain and final checks
  // ===========================================================================

  function bit mac_idle();
    for (int p = 0; p < P; p++) for (int ch = 0; ch < CHANNELS; ch++) if (mac.open[p][ch]) return 0;
    return 1;
  endfunction

  task drain(longint unsigned limit);
    longint unsigned start = cycle;
    while (send_queue.size() != 0 || presenting != null || live.size() != 0 || !pbuf.idle() ||
           !mac_idle()) begin
      @(posedge vif.clk);
      if (cycle - start > limit) begin
        int shown = 0;
        foreach (live[handle]) begin
          if (shown++ < 8)
            $display(
                "  handle 0x%04h state %s egress %0d stream %0d/%0d accepted at %0d",
                handle,
                live[handle].state.name(),
                live[handle].desc.egress_port,
                live[handle].desc.stream_valid,
                live[handle].desc.stream,
                live[handle].accept_cycle
            );
        end
        if (send_queue.size() != 0)
          $display(
              "  next descriptor: gap %0d, not before cycle %0d, presenting %0d",
              send_queue[0].gap,
              send_queue[0].not_before,
              presenting != null
          );
        fail($sformatf(
             "%0d frames still in flight %0d cycles after the drain started",
             live.size() + send_queue.size(),
             limit
             ));
      end
    end
    wait_cycles(4);
  endtask

  // Counters and free count against the testbench's own tally since reset
  task check_counters();
    int unsigned data;
    check_statistics();
    apb_expect("FREE_COUNT", 0, cfg.descriptors);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      apb_read("DROP_COUNT", r, data);
      check(data == reason_count[r], $sformatf(
            "DROP_COUNT[%0d] reads %0d, %0d discards seen", r, data, reason_count[r]));
    end
    for (int p = 0; p < P; p++) begin
      apb_read("FCS_ERROR_COUNT", p, data);
      check(data == fcs_events[p], $sformatf(
            "FCS_ERROR_COUNT[%0d] reads %0d, expected %0d", p, data, fcs_events[p]));
      apb_read("READ_ERROR_COUNT", p, data);
      check(data == read_events[p], $sformatf(
            "READ_ERROR_COUNT[%0d] reads %0d, expected %0d", p, data, read_events[p]));
      apb_read("LENGTH_ERROR_COUNT", p, data);
      check(data == length_events[p], $sformatf(
            "LENGTH_ERROR_COUNT[%0d] reads %0d, expected %0d", p, data, length_events[p]));
    end
  endtask

  function void report_traffic();
    $display("traffic: accepted %0d, read %0d, delivered %0d, discarded %0d, reclaimed %0d",
             accepted_count, read_count, delivered_count, discarded_count, reclaimed_count);
    $display("traffic: aborted at reset %0d, releases %0d", aborted_count, release_count);
    check(accepted_count == delivered_count + discarded_count + reclaimed_count,
          "accepted descriptors do not match delivered, discarded and reclaimed frames");
  endfunction

  task finish_test(longint unsigned drain_limit);
    drain(drain_limit);
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Directed end to end
  // ===========================================================================
  // Three rounds rotate the edit modes, so every port runs every mode with
  // every route and both tag states.

  task test_directed();
    bring_up();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < P; p++) set_edit_mode(p, (p + round) % 3);
      for (int p = 0; p < P; p++) begin
        for (int kind = 0; kind < 6; kind++) begin
          frame_spec_t spec = spec_route(route_e'(kind % 3), (p + kind) % P, p);
          spec.tag           = kind / 3;
          spec.expect_reason = 0;
          spec.gap           = 4;
          if (kind % 3 == ROUTE_SHAPED) spec.proc_lead = 64;
          queue_frame(make_frame(spec));
        end
        begin
          frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, p, p);
          spec.length_max    = MIN_FRAME;
          spec.tag           = 1;
          spec.expect_reason = 0;
          queue_frame(make_frame(spec));
          spec.length_min = 1400;
          spec.length_max = 1514;
          spec.tag        = -1;
          queue_frame(make_frame(spec));
        end
      end
      drain(400_000);
    end
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task test_random();
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    pbuf.gap_percent  = 10;
    mac.stall_percent = 2;
    queue_random(P == 16 ? 8000 : 4000, 1514, gap_for_load(400, 70), 400);
    finish_test(2_000_000);
  endtask

  task test_backpressure();
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    pbuf.latency_min           = 1;
    pbuf.latency_max           = PBUF_LATENCY_LARGEST;
    pbuf.gap_percent           = 40;
    pbuf.rdreq_stall_percent   = 40;
    pbuf.discard_stall_percent = 50;
    mac.stall_percent          = 15;
    mac.stall_longest          = 60;
    queue_random(P == 16 ? 5000 : 2500, 512, gap_for_load(200, 110), 200);
    finish_test(2_000_000);
  endtask

  // ===========================================================================
  // Drop reasons
  // ===========================================================================

  task queue_drop(frame_spec_t spec, int reason, int length = 0, int unsigned gap = 2);
    cht_tb_frame frame;
    spec.expect_reason = reason;
    spec.gap           = gap;
    frame              = make_frame(spec);
    if (length != 0) frame.desc.length = len_t'(length);
    queue_frame(frame);
  endtask

  task test_drops();
    frame_spec_t spec;
    stream_cfg_t entry;
    int unsigned data;
    int          insert_port = 1;
    int          class_port = 2;

    default_streams();
    entry                       = stream_plain(1, 1);
    entry.share                 = 2;
    stream_cfg[STREAM_SHARE]    = entry;
    entry                       = stream_plain(0, 0);
    entry.pcp_check             = 1;
    entry.pcp                   = 5;
    stream_cfg[STREAM_PCP]      = entry;
    entry                       = stream_plain(0, 0);
    entry.max_sdu               = 200;
    stream_cfg[STREAM_SDU]      = entry;
    entry                       = stream_plain(1, 0);
    entry.enable                = 0;
    stream_cfg[STREAM_DISABLED] = entry;
    bring_up();
    set_edit_mode(insert_port, EDIT_INSERT);

    // Latency class 3 to unshaped class 2, priority 7 to shaped class 6
    apb_write("PORT_LC_TC_MAP", class_port, (cht_tb_const("PORT_LC_TC_MAP_RESET"
              ) & ~32'hE00) | (2 << 9));
    apb_write("PORT_PCP_TC_MAP", class_port, (cht_tb_const("PORT_PCP_TC_MAP_RESET"
              ) & ~32'hE0_0000) | (6 << 21));

    // Malformed: length and, where the port field can exceed the build, ports
    spec = spec_route(ROUTE_BEST_EFFORT, 0, 0);
    queue_drop(spec, DROP_MALFORMED, 60);
    queue_drop(spec, DROP_MALFORMED, 63);
    queue_drop(spec, DROP_MALFORMED, max_frame + 1);
    spec.length_min = 1518;
    spec.length_max = 1518;
    spec.tag        = 0;
    spec.egress     = insert_port;
    queue_drop(spec, DROP_MALFORMED);
    spec.tag = 1;
    queue_drop(spec, 0);
    if (P < 16) begin
      spec = spec_route(ROUTE_BEST_EFFORT, P, 0);
      queue_drop(spec, DROP_MALFORMED);
      spec = spec_route(ROUTE_BEST_EFFORT, 0, 15);
      queue_drop(spec, DROP_MALFORMED);
    end

    // Stream checks, first failing check wins
    spec              = spec_route(ROUTE_BEST_EFFORT, 3, 0);
    spec.stream_valid = 1;
    spec.stream       = STREAM_DISABLED;
    queue_drop(spec, DROP_STREAM);
    spec.stream = STREAM_UNWRITTEN;
    queue_drop(spec, DROP_STREAM);
    queue_drop(spec, DROP_MALFORMED, 62);
    if (cfg.streams < 4096) begin
      spec.stream = cfg.streams + 7;
      queue_drop(spec, DROP_STREAM);
    end
    spec.stream = STREAM_PCP;
    spec.pcp    = 2;
    queue_drop(spec, DROP_PRIORITY);
    spec.pcp = 5;
    queue_drop(spec, 0);
    spec.stream     = STREAM_SDU;
    spec.pcp        = -1;
    spec.length_min = 201;
    spec.length_max = 1514;
    queue_drop(spec, DROP_OVERSIZE);
    spec.length_min = 64;
    spec.length_max = 200;
    queue_drop(spec, 0);

    // Class map in both directions
    spec = spec_route(ROUTE_SHAPED, 0, class_port);
    spec.stream = 3;
    queue_drop(spec, DROP_CLASS_MAP);
    spec.stream = 2;
    queue_drop(spec, 0);
    spec = spec_route(ROUTE_BEST_EFFORT, 0, class_port);
    spec.pcp = 7;
    queue_drop(spec, DROP_CLASS_MAP);
    spec.pcp = 6;
    queue_drop(spec, 0);
    spec = spec_route(ROUTE_UNSHAPED, 0, class_port);
    spec.pcp = 7;
    queue_drop(spec, DROP_CLASS_MAP);

    // Share: two frames held far ahead, the next two refused
    spec = spec_route(ROUTE_SHAPED, 4, 3);
    spec.stream    = STREAM_SHARE;
    spec.proc_lead = 20_000;
    queue_drop(spec, 0);
    queue_drop(spec, 0);
    queue_drop(spec, DROP_SHARE);
    queue_drop(spec, DROP_SHARE, 0, 0);
    queue_drop(spec, DROP_SHARE, 0, 0);

    drain(200_000);

    // Codes 6, 7 and 8 need the meter, regulator and damper, and code 11 a
    // held head, none of which this release contains
    $display(
        "drop reasons not reachable in this release: meter (6), nonconforming (7), residence (8), head expiry (11)");
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      $display("  reason %2d: %0d discards", r, reason_count[r]);
    check(
        reason_count[DROP_MALFORMED] != 0 && reason_count[DROP_STREAM] != 0 &&
          reason_count[DROP_PRIORITY] != 0 && reason_count[DROP_OVERSIZE] != 0 &&
          reason_count[DROP_CLASS_MAP] != 0 && reason_count[DROP_SHARE] != 0,
        "a reachable drop reason was not produced");

    // Drop interrupt
    apb_read("IRQ_STATUS", 0, data);
    check((data & cht_tb_const("IRQ_DROP")) != 0, $sformatf("IRQ_STATUS 0x%08h after drops", data));
    check(vif.irq === 1'b1, "irq low with IRQ_STATUS.DROP set and enabled");
    apb_write("IRQ_STATUS", 0, cht_tb_const("IRQ_ALL"));
    wait_cycles(4);
    check(vif.irq === 1'b0, "irq still high after IRQ_STATUS was cleared");

    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Buffer exhaustion with minimums held
  // ===========================================================================
  // The last port gets a port minimum that leaves a small shared pool. Frames
  // held far ahead fill the pool from the low ports, then every other port
  // and class must still reach its own minimum. Verdicts come from the
  // admission rules, evaluated here while nothing is freed.

  int unsigned held_class_reserved[MAX_PORTS] [NUM_TC];
  int unsigned held_port_reserved [MAX_PORTS];
  int unsigned held_class_shared  [MAX_PORTS] [NUM_TC];
  int unsigned held_shared;

  function int predict_admission(int unsigned port, int unsigned traffic_class);
    longint shared_limit = cfg.descriptors;
    longint shared_free;
    longint threshold;
    int     alpha = $signed(4'(alpha_cfg >> (4 * traffic_class)));
    for (int q = 0; q < P; q++) shared_limit -= port_min_cfg[q];
    for (int c = 0; c < NUM_TC; c++) shared_limit -= P * class_min_cfg[c];
    shared_free = shared_limit - held_shared;
    if (shared_free < 0) shared_free = 0;
    threshold = alpha >= 0 ? shared_free << alpha : shared_free >> (-alpha);
    threshold &= (1 << 22) - 1;
    if (held_class_reserved[port][traffic_class] < class_min_cfg[traffic_class]) begin
      held_class_reserved[port][traffic_class]++;
      return 0;
    end
    if (held_port_reserved[port] < port_min_cfg[port]) begin
      held_port_reserved[port]++;
      return 0;
    end
    if (held_class_shared[port][traffic_class] < threshold) begin
      held_class_shared[port][traffic_class]++;
      held_shared++;
      return 0;
    end
    return DROP_BUFFER;
  endfunction

  task test_exhaustion();
    int unsigned shared_target = P == 16 ? 600 : 200;
    int unsigned fill_ports = P / 2;
    int unsigned lead = P == 16 ? 30_000 : 20_000;
    int unsigned refused;

    default_streams();
    for (int c = 0; c < NUM_TC; c++) class_min_cfg[c] = 8;
    for (int p = 0; p < P; p++) port_min_cfg[p] = 0;
    port_min_cfg[P-1]  = cfg.descriptors - P * 8 * 8 - shared_target;
    alpha_cfg          = 32'h7777_7777;
    thresholds_changed = 1;
    bring_up();
    for (int p = 0; p < P; p++)
      for (int c = 0; c < NUM_TC; c++) begin
        held_class_reserved[p][c] = 0;
        held_class_shared[p][c]   = 0;
      end
    for (int p = 0; p < P; p++) held_port_reserved[p] = 0;
    held_shared = 0;

    // Shaped frames of latency class 0 (traffic class 7), held by their lead.
    // Fill the shared pool from the low ports and overflow it.
    for (int i = 0; i < shared_target + 8 * fill_ports + 40; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, i % P, i % fill_ports);
      spec.stream        = 4 * (i % 4);
      spec.length_max    = MIN_FRAME;
      spec.proc_lead     = lead;
      spec.expect_reason = predict_admission(i % fill_ports, 7);
      queue_frame(make_frame(spec));
    end

    // Other ports and classes still reach their minimums, then are refused
    for (int p = fill_ports; p < P; p++) begin
      for (int i = 0; i < 20; i++) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, i % P, p);
        spec.stream        = 4 * (i % 4) + (i % 2);
        spec.length_max    = MIN_FRAME;
        spec.proc_lead     = lead;
        spec.expect_reason = predict_admission(p, 7 - (i % 2));
        queue_frame(make_frame(spec));
      end
    end
    for (int i = 0; i < 40; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, i % P, P - 1);
      spec.stream        = 4 * (i % 4) + 2;
      spec.length_max    = MIN_FRAME;
      spec.proc_lead     = lead;
      spec.expect_reason = predict_admission(P - 1, 5);
      queue_frame(make_frame(spec));
    end

    refused = 0;
    foreach (send_queue[i]) if (send_queue[i].expect_reason == DROP_BUFFER) refused++;
    $display("exhaustion: %0d frames, %0d expected refusals, shared pool %0d", send_queue.size(),
             refused, shared_target);
    check(refused != 0 && held_shared == shared_target, "exhaustion plan does not fill the pool");
    drain(lead + 400_000);
    check(reason_count[DROP_BUFFER] == refused, "buffer refusals differ from the admission rules");
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Local time wrap
  // ===========================================================================

  task load_time(int unsigned value);
    int unsigned data;

    // Queued descriptors go first, because none is accepted once intake stops
    drain(400_000);
    apb_write("CONTROL", 0, 0);
    apb_read("STATUS", 0, data);
    check((data & cht_tb_const("STATUS_IDLE")) != 0, $sformatf("STATUS 0x%08h not idle", data));
    last_key.delete();
    apb_write("TIME_LOAD_VALUE", 0, value);
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_TIME_LOAD"));
    apb_read("NOW", 0, data);
    check(data - value < 2000, $sformatf("NOW reads 0x%08h after loading 0x%08h", data, value));
    apb_write("CONTROL", 0, cht_tb_const("CONTROL_INTAKE_ENABLE"));
  endtask

  task test_time_wrap();
    int unsigned stream = 5;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);

    // A time load is refused while the block is busy
    begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, 1, 2);
      spec.stream    = stream;
      spec.proc_lead = 5000;
      queue_frame(make_frame(spec));
      wait_cycles(200);
      apb_write("COMMAND", 0, cht_tb_const("COMMAND_TIME_LOAD"), 1);
    end

    // First burst of one stream at ordinary time
    for (int i = 0; i < 40; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, 1, 2);
      spec.stream    = stream;
      spec.proc_lead = $urandom_range(300);
      queue_frame(make_frame(spec));
    end

    // Second burst of the same stream and random traffic waiting across the wrap
    load_time(32'hFFFF_FFFF - 6000);
    for (int i = 0; i < 40; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, 1, 2);
      spec.stream    = stream;
      spec.proc_lead = 4000 + $urandom_range(6000);
      queue_frame(make_frame(spec));
    end
    queue_random(P == 16 ? 800 : 300, 1514, gap_for_load(400, 50), 9000);
    finish_test(1_000_000);
    check(vif.local_time < 32'h8000_0000, "local time did not wrap during the test");
  endtask

  // ===========================================================================
  // Frame errors
  // ===========================================================================

  task test_frame_errors();
    bring_up();
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < P; p++) set_edit_mode(p, (p + round) % 3);
      for (int p = 0; p < P; p++) begin
        for (int kind = 0; kind < 5; kind++) begin
          frame_spec_t spec = spec_route(route_e'((p + kind) % 3), (p + 1) % P, p);
          cht_tb_frame frame;
          spec.expect_reason = 0;
          spec.gap           = 8;
          spec.length_max    = 600;
          frame              = make_frame(spec);
          case (kind)
            0: begin
              int last = frame.data.size() - 1;
              frame.bad_fcs    = 1;
              frame.data[last] = frame.data[last] ^ 8'h01;
            end
            1: frame.read_error = 1;
            2: frame.length_error = 1;
            3: begin
              frame.bad_fcs    = 1;
              frame.read_error = 1;
              frame.data[0]    = frame.data[0] ^ 8'h80;
            end
            default: ;
          endcase
          queue_frame(frame);
        end
      end
      drain(400_000);
    end
    begin
      int unsigned data;
      int unsigned flags = cht_tb_const(
          "IRQ_FCS_ERROR"
      ) | cht_tb_const(
          "IRQ_READ_ERROR"
      ) | cht_tb_const(
          "IRQ_LENGTH_ERROR"
      );
      apb_read("IRQ_STATUS", 0, data);
      check((data & flags) == flags, $sformatf("IRQ_STATUS 0x%08h after frame errors", data));
    end
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Resets under traffic
  // ===========================================================================

  // Waits until a good part of the traffic has passed and frames are open
  // on both frame streams of one port
  task wait_mid_frame(longint unsigned accepted_least);
    for (int i = 0; i < 400_000; i++) begin
      @(posedge vif.clk);
      if (accepted_count < accepted_least) continue;
      for (int p = 0; p < P; p++)
      if (mac.open[p][0] && pbuf.active[p][0] != null && live.size() > 8) return;
    end
    fail("no frame in progress to reset in");
  endtask

  task test_core_reset();
    frame_spec_t spec;
    cht_tb_frame first;
    int unsigned rdata;
    bit          error;
    bit          aborted;
    bit          minimum = $test$plusargs("minimum_reset");
    realtime     reset_start;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    queue_random(P == 16 ? 1500 : 600, 1514, gap_for_load(400, 90), 300);
    wait_mid_frame(send_queue.size() / 3);
    $display("core reset with %0d frames in flight", live.size());

    core_reset_assert();
    reset_start = $realtime;
    send_queue.delete();
    reset_bookkeeping();
    spec = spec_route(ROUTE_BEST_EFFORT, 0, 0);
    spec.expect_reason = 0;
    first = make_frame(spec);

    // With +minimum_reset, rst_n rises exactly 4 pclk periods after it fell
    // and away from any clock edge. A transfer during the reset is left out,
    // because its access phase could not end inside so short a reset.
    if (minimum) begin
      #(4 * PCLK_PS - ($realtime - reset_start));
    end else begin
      wait_pclk(6);

      // A transfer during reset completes with PSLVERR
      apb_transfer(1, cht_tb_reg("SCRATCH", 0), 32'h1111_2222, rdata, error, aborted);
      check(error && !aborted, "APB write during core reset did not give PSLVERR");
      @(negedge vif.clk);
    end

    // Descriptor and APB write in the first cycle after the reset ends
    vif.rst_n = 1'b1;
    $display("rst_n low for %0.0f ps, minimum 4 pclk periods = %0d ps", $realtime - reset_start,
             4 * PCLK_PS);
    check(!minimum || $realtime - reset_start == 4 * PCLK_PS, "core reset not of minimum length");
    first.handle         = allocate_handle();
    first.desc.handle    = handle_t'(first.handle);
    first.desc.proc_time = vif.local_time;
    first.desc.rx_time   = vif.local_time - first.rx_age;
    live[first.handle]   = first;
    presenting           = first;
    vif.desc             = first.desc;
    vif.desc_valid       = 1'b1;
    apb_transfer(1, cht_tb_reg("SCRATCH", 0), 32'h3333_4444, rdata, error, aborted, 1);
    check(error && !aborted,
          "APB write in the first pclk cycle after the core reset did not give PSLVERR");

    wait_init();
    drain(100_000);
    apb_expect("SCRATCH", 0, 0);
    check_identity();
    apb_write("TAG_ETHERTYPE", 0, lib.tag_ethertype);
    tag_ethertype = lib.tag_ethertype;
    commit_config();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    queue_random(P == 16 ? 1000 : 400, 1514, gap_for_load(400, 70), 300);
    finish_test(2_000_000);
  endtask

  task test_apb_reset();
    int unsigned rdata;
    bit          error;
    bit          aborted;
    bit          minimum = $test$plusargs("minimum_reset");
    realtime     reset_start;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, $urandom_range(2));
    apb_write("SCRATCH", 0, 32'h1234_5678);
    queue_random(P == 16 ? 1500 : 600, 1514, gap_for_load(400, 80), 300);
    wait_mid_frame(send_queue.size() / 3);

    // Reset in the access phase of a write. With +minimum_reset, presetn
    // stays low for exactly 4 clk periods, placed 1 ns after a falling pclk
    // edge so that it spans one rising edge, where the master sees the abort.
    fork
      apb_transfer(1, cht_tb_reg("SCRATCH", 0), 32'hA5A5_5A5A, rdata, error, aborted);
      begin
        wait (vif.penable === 1'b1);
        @(negedge vif.pclk);
        if (minimum) #1000;
        vif.presetn = 1'b0;
        reset_start = $realtime;
        if (minimum) begin
          #(4 * CLK_PS);
          check(vif.pready === 1'b0 && vif.pslverr === 1'b0,
                "PREADY or PSLVERR high during APB reset");
          vif.psel    = 1'b0;
          vif.penable = 1'b0;
        end
      end
    join
    check(aborted, "the APB write was not aborted by presetn");
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    if (!minimum) begin
      wait_pclk(3);
      check(vif.pready === 1'b0 && vif.pslverr === 1'b0, "PREADY or PSLVERR high during APB reset");
      @(negedge vif.pclk);
    end
    $display("APB reset with %0d frames in flight", live.size());

    // Read in the first pclk cycle after the reset ends
    vif.presetn = 1'b1;
    $display("presetn low for %0.0f ps, minimum 4 clk periods = %0d ps", $realtime - reset_start,
             4 * CLK_PS);
    check(!minimum || $realtime - reset_start == 4 * CLK_PS, "APB reset not of minimum length");
    apb_transfer(0, cht_tb_reg("SCRATCH", 0), 0, rdata, error, aborted, 1);
    check(!error && !aborted, "first transfer after the APB reset did not execute");
    check(rdata == 32'h1234_5678 || rdata == 32'hA5A5_5A5A, $sformatf(
          "SCRATCH reads 0x%08h after an aborted write", rdata));
    apb_write("SCRATCH", 0, 32'h0F0F_F0F0);
    apb_expect("SCRATCH", 0, 32'h0F0F_F0F0);
    for (int p = 0; p < P; p++) apb_expect("PORT_EDIT_MODE", p, edit_mode[p]);

    finish_test(2_000_000);
  endtask

  // ===========================================================================
  // One port at 64-byte line rate, largest packet-buffer latency
  // ===========================================================================

  task test_line_rate_latency();
    int unsigned     port = P - 1;
    int unsigned     frames = 600;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned first_count;
    real             wire_cycles;
    real             utilization;

    bring_up();
    pbuf.latency_min = PBUF_LATENCY_LARGEST;
    pbuf.latency_max = PBUF_LATENCY_LARGEST;
    for (int i = 0; i < frames; i++) begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, i % P, port);
      spec.length_max    = MIN_FRAME;
      spec.tag           = 0;
      spec.pcp           = 0;
      spec.expect_reason = 0;
      spec.gap           = 8;
      queue_frame(make_frame(spec));
    end

    // Measure between the 100th and the 500th frame leaving the MAC
    while (!(mac.frames[port][0] >= 100)) @(posedge vif.clk);
    first_cycle = cycle;
    first_count = mac.frames[port][0];
    while (!(mac.frames[port][0] >= 500)) @(posedge vif.clk);
    last_cycle = cycle;
    wire_cycles = real'(mac.frames[port][0] - first_count) * real'(MIN_FRAME + WIRE_OVERHEAD) *
                  real'(cht_tb_mac::BYTE_COST) / real'(cfg.line_rate_mbps);
    utilization = wire_cycles / real'(last_cycle - first_cycle);
    $display(
        "MEASURED line rate, one port, 64-byte frames, packet-buffer latency %0d cycles: %.2f %% (target 100 %%, test accepts 99.5 %%) [make test, top_line_rate_latency_%s]",
        PBUF_LATENCY_LARGEST, 100.0 * utilization, build);
    check(utilization >= 0.995, $sformatf(
          "port %0d reaches %.2f %% of line rate", port, 100.0 * utilization));
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Throughput, all ports at 64-byte line rate
  // ===========================================================================
  // Descriptors are offered on a fixed schedule at the line rate of all
  // ports together, round robin over egress ports in random order.

  string throughput_name = "top_throughput";

  task test_throughput();
    int unsigned     rounds = 1000;
    real             interval;
    longint unsigned start;
    longint unsigned enqueues;
    longint unsigned releases;
    longint unsigned window;
    longint unsigned lag_worst;
    longint unsigned burst;
    longint unsigned first_release;
    longint unsigned last_release;
    real             enqueue_cycles;
    real             release_cycles;
    // With +entry, shaped frames are keyed 256 ticks after arrival and the
    // entry into empty transmission queues is measured in the sustained phase
    bit              entry = $test$plusargs("entry");
    string           name = entry ? "top_throughput_entry" : throughput_name;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    measure_entry = entry;
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    start = cycle + 200;
    for (int r = 0; r < rounds; r++) begin
      int unsigned order[$];
      for (int p = 0; p < P; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        int          index = r * P + k;
        route_e      route = $urandom_range(1) ? ROUTE_SHAPED : ROUTE_BEST_EFFORT;
        frame_spec_t spec = spec_route(route, $urandom_range(P - 1), order[k]);
        cht_tb_frame frame;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        if (route == ROUTE_BEST_EFFORT) spec.pcp = $urandom_range(7);
        if (entry && route == ROUTE_SHAPED) spec.proc_lead = 256;
        frame = make_frame(spec);
        frame.not_before = start + longint'(real'(index) * interval);
        queue_frame(frame);
      end
    end

    // Sustained phase: lag behind the schedule and the enqueue rate
    enqueues = accepted_count;
    releases = release_count;
    while (send_queue.size() != 0) begin
      @(posedge vif.clk);
      if (presenting != null && cycle > presenting.not_before &&
          cycle - presenting.not_before > lag_worst)
        lag_worst = cycle - presenting.not_before;
    end
    window   = cycle - start;
    enqueues = accepted_count - enqueues;
    releases = release_count - releases;
    drain(400_000);
    $display(
        "MEASURED sustained 64-byte line rate, %0d ports: %0d descriptors in %0d cycles (%.3f per cycle offered %.3f), largest lag %0d cycles, %0d releases, %0d discards [make test, %s_%s]",
        P, enqueues, window, real'(enqueues) / real'(window), 1.0 / interval, lag_worst, releases,
        discarded_count, name, build);
    check(discarded_count == 0, $sformatf(
          "%0d conforming frames dropped at line rate", discarded_count));
    // A descriptor that waits more than 64 cycles past its slot in the
    // schedule means intake did not keep up with the line rate
    check(lag_worst < 64, $sformatf(
          "descriptor intake fell %0d cycles behind the line rate", lag_worst));
    if (entry) begin
      measure_entry = 0;
      $display(
          "MEASURED entry latency into an empty transmission queue at 64-byte line rate: %0d samples, worst %0d cycles, %0d above 6 (target at most 6) [make test, top_throughput_entry_%s]",
          entry_samples, entry_worst, entry_late, build);
      for (int l = 0; l < 16; l++)
      if (entry_histogram[l] != 0)
        $display("  %2d%s cycles: %0d", l, l == 15 ? "+" : " ", entry_histogram[l]);
      check(entry_samples >= 100, $sformatf("only %0d entry samples", entry_samples));
      check(entry_late == 0, $sformatf(
            "%0d entries later than 6 cycles, worst %0d", entry_late, entry_worst));
    end

    // Burst phase: back-to-back descriptors held to one release time
    burst = 2000;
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
    last_release   = cycle;
    release_cycles = real'(last_release - first_release) / real'(burst - 1);
    $display(
        "MEASURED burst of %0d descriptors: %.3f cycles per enqueue, %.3f cycles per release (target 2.0 each) [make test, %s_%s]",
        burst, enqueue_cycles, release_cycles, name, build);
    check(enqueue_cycles <= 2.0, $sformatf("%.3f cycles per enqueue", enqueue_cycles));
    check(release_cycles <= 2.0, $sformatf("%.3f cycles per release", release_cycles));
    finish_test(600_000);
  endtask

  // ===========================================================================
  // Release latency
  // ===========================================================================
  // Isolated heads, groups of three with one key (the coincident case), and
  // unshaped traffic on the same ports.

  task test_release_latency();
    int unsigned groups = P == 16 ? 400 : 200;
    bring_up();
    measure_entry = 1;
    for (int g = 0; g < groups; g++) begin
      int unsigned size = (g % 4 == 3) ? 3 : 1;
      int unsigned lead = 300 + $urandom_range(200);
      for (int k = 0; k < size; k++) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), (g * 3 + k) % P);
        cht_tb_frame frame;
        spec.stream        = 4 * $urandom_range(3) + k;
        spec.length_max    = 256;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.proc_lead    = lead - 2 * k;
        frame.gap          = k == 0 ? 40 : 0;
        queue_frame(frame);
      end
      begin
        frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, $urandom_range(P - 1), (g * 3) % P);
        spec.length_max = 256;
        spec.gap        = 4;
        queue_frame(make_frame(spec));
      end
    end
    drain(1_000_000);
    $display(
        "MEASURED entry latency into an empty transmission queue: %0d samples, worst %0d cycles, %0d above 6 (target at most 6) [make test, top_release_latency_%s]",
        entry_samples, entry_worst, entry_late, build);
    for (int l = 0; l < 16; l++)
      if (entry_histogram[l] != 0)
        $display("  %2d%s cycles: %0d", l, l == 15 ? "+" : " ", entry_histogram[l]);
    $display(
        "MEASURED release handshake after the key: %0d samples, worst %0d cycles [make test, top_release_latency_%s]",
        release_samples, release_worst, build);
    check(entry_samples >= groups / 2, $sformatf("only %0d entry samples", entry_samples));
    check(entry_late == 0, $sformatf(
          "%0d entries later than 6 cycles, worst %0d", entry_late, entry_worst));
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Register file at the top
  // ===========================================================================

  task apb_refused(bit write, int unsigned address, int unsigned data, string what,
                   logic [3:0] strobe = 4'hF);
    int unsigned rdata;
    bit          error;
    bit          aborted;
    apb_transfer(write, address, data, rdata, error, aborted, 0, 0, strobe);
    check(error && !aborted && rdata == 0, $sformatf(
          "%s: PSLVERR %0d, data 0x%08h", what, error, rdata));
  endtask

  task test_registers();
    int unsigned     data;
    int unsigned     now_before;
    int unsigned     now_after;
    longint unsigned sync_before;
    longint unsigned sync_after;
    longint unsigned captured;

    power_up();
    check_identity();

    // Reset values
    for (int p = 0; p < P; p++) begin
      apb_expect("PORT_EDIT_MODE", p, cht_tb_const("EDIT_TRANSPARENT"));
      apb_expect("PORT_PCP_TC_MAP", p, cht_tb_const("PORT_PCP_TC_MAP_RESET"));
      apb_expect("PORT_LC_TC_MAP", p, cht_tb_const("PORT_LC_TC_MAP_RESET"));
      apb_expect("PORT_TC_SHAPED", p, cht_tb_const("PORT_TC_SHAPED_RESET"));
      apb_expect("PORT_MIN", p, cht_tb_const("PORT_MIN_RESET"));
    end
    for (int c = 0; c < NUM_TC; c++) apb_expect("CLASS_MIN", c, cht_tb_const("CLASS_MIN_RESET"));
    apb_expect("ALPHA", 0, cht_tb_const("ALPHA_RESET"));
    apb_expect("MARKED_ALPHA", 0, cht_tb_const("MARKED_ALPHA_RESET"));
    apb_expect("PRESCALE", 0, cht_tb_const("PRESCALE_RESET"));
    apb_expect("IRQ_STATUS", 0, 0);
    apb_expect("IRQ_ENABLE", 0, 0);
    apb_expect("IRQ_DROP_SELECT", 0, cht_tb_const("IRQ_DROP_SELECT_RESET"));
    apb_expect("TBL_SELECT", 0, 0);
    apb_expect("SCRATCH", 0, 0);
    for (int r = 0; r < NUM_DROP_REASONS; r++) apb_expect("DROP_COUNT", r, 0);
    apb_read("STATUS", 0, data);
    check((data & cht_tb_const("STATUS_INIT_DONE")) != 0 && (data & cht_tb_const(
          "STATUS_ACTIVE_BANK")) == 0, $sformatf("STATUS reads 0x%08h", data));

    // Plain read and write, reserved bits read as 0
    apb_write("SCRATCH", 0, 32'hDEAD_BEEF);
    apb_expect("SCRATCH", 0, 32'hDEAD_BEEF);
    apb_write("PORT_BYTE_LIMIT", 0, 32'hFFFF_FFFF);
    apb_expect("PORT_BYTE_LIMIT", 0, 32'h0000_FFFF);
    apb_write("PORT_BYTE_LIMIT", 0, cht_tb_const("PORT_BYTE_LIMIT_RESET"));
    apb_write("DROP_COUNT", 3, 32'h0000_1234);
    apb_expect("DROP_COUNT", 3, 32'h0000_1234);
    apb_write("DROP_COUNT", 3, 0);
    apb_expect("COMMAND", 0, 0);
    apb_expect("TBL_COMMAND", 0, 0);

    // Refused transfers change nothing
    apb_refused(0, cht_tb_reg("SCRATCH", 0) + 1, 0, "misaligned read");
    apb_refused(1, cht_tb_reg("SCRATCH", 0) + 2, 32'h1111_1111, "misaligned write");
    apb_refused(1, cht_tb_reg("SCRATCH", 0), 32'h2222_2222, "partial write", 4'b0011);
    apb_refused(0, 32'h0000_0FFC, 0, "unmapped read");
    apb_refused(0, cht_tb_reg("DROP_COUNT", 12), 0, "DROP_COUNT[12] read");
    apb_refused(1, cht_tb_reg("ID", 0), 0, "ID write");
    apb_refused(1, cht_tb_reg("FREE_COUNT", 0), 0, "FREE_COUNT write");
    apb_refused(1, cht_tb_reg("PRESCALE", 0), 0, "PRESCALE write of 0");
    apb_refused(1, cht_tb_reg("PORT_EDIT_MODE", 0), 3, "PORT_EDIT_MODE write of 3");
    apb_refused(1, cht_tb_reg("TBL_SELECT", 0), 15, "TBL_SELECT of an absent table");
    if (P < MAX_PORTS) apb_refused(0, cht_tb_reg("PORT_EDIT_MODE", P), 0, "port beyond the build");
    apb_expect("SCRATCH", 0, 32'hDEAD_BEEF);
    apb_expect("PRESCALE", 0, cht_tb_const("PRESCALE_RESET"));
    apb_expect("PORT_EDIT_MODE", 0, cht_tb_const("EDIT_TRANSPARENT"));
    apb_expect("TBL_SELECT", 0, 0);

    // Snapshot of local and synchronized time
    apb_read("NOW", 0, now_before);
    sync_before = vif.sync_time;
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_CAPTURE"));
    sync_after = vif.sync_time;
    apb_read("NOW", 0, now_after);
    apb_read("CAPTURE_LOCAL", 0, data);
    check(data - now_before <= now_after - now_before, $sformatf(
          "CAPTURE_LOCAL 0x%08h outside NOW 0x%08h to 0x%08h", data, now_before, now_after));
    apb_read("CAPTURE_SYNC_LOW", 0, data);
    captured = data;
    apb_read("CAPTURE_SYNC_HIGH", 0, data);
    captured |= longint'(data) << 32;
    check(captured >= sync_before && captured <= sync_after, $sformatf(
          "CAPTURE_SYNC 0x%016h outside 0x%016h to 0x%016h", captured, sync_before, sync_after));
    apb_expect("CAPTURE_SYNC_VALID", 0, 1);

    // Stream window beyond the table, and traffic on the programmed streams
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    apb_write("TBL_INDEX", 0, cfg.streams + 5);
    apb_write("TBL_DATA", 0, 32'hFFFF_FFFF);
    apb_write("TBL_DATA", 1, 32'hFFFF_FFFF);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    for (int word = 0; word < 4; word++) apb_expect("TBL_DATA", word, 0);
    apb_write("TAG_ETHERTYPE", 0, lib.tag_ethertype);
    tag_ethertype = lib.tag_ethertype;
    default_streams();
    commit_config();
    queue_random(4 * P, 600, 10, 100);
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Enqueue meeting the release of a one-element shaper queue
  // ===========================================================================
  // Frame A waits in an empty shaper queue. Frame B of the same queue arrives
  // so that its admission falls at every offset around A's pop, about 16
  // cycles before A's key. B's key is raised to A's.

  task test_collision();
    int unsigned     lead = 300;
    longint unsigned base;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    base = cycle + 400;
    for (int offset = -16; offset <= 16; offset++) begin
      for (int k = 0; k < 2; k++) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, 2, (offset + 16) % P);
        cht_tb_frame frame;
        spec.stream        = 4 * ((offset + 16) % 4) + 1;
        spec.length_max    = 128;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.proc_lead    = k == 0 ? lead : 0;
        if (k == 0) frame.not_before = base;
        else frame.not_before = longint'(base) + longint'(lead) - 24 + longint'(offset);
        queue_frame(frame);
      end
      base += 2 * lead;
    end
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Release flood into backlogged transmission queues
  // ===========================================================================
  // For one period every port receives shaped 64-byte frames at line rate,
  // held by a t5 one period ahead. In the next period the same ports receive
  // unshaped frames at line rate while the held frames fall due, so egress
  // is oversubscribed two to one. Odd ports rank their shaped classes below
  // the unshaped ones, so each kind of transmission queue backs up on half
  // of the ports. The probes are sampled at the falling clk edge.

  localparam int FLOOD_PERIOD_NS = 20_000;

  bit              flood_active;
  time_t           flood_keys              [        $];
  longint unsigned flood_reached;
  longint unsigned flood_released;
  longint unsigned flood_early;
  longint unsigned flood_release_refused;
  longint unsigned flood_release_missed;
  longint unsigned flood_release_lost;
  longint unsigned flood_backlog_peak;
  int unsigned     flood_release_run;
  int unsigned     flood_release_run_worst;
  longint unsigned flood_intake_lost;
  int unsigned     flood_intake_wait;
  int unsigned     flood_intake_wait_worst;
  longint unsigned flood_lag_worst;
  bit              flood_schedule_open;
  int              flood_tq_count          [   MAX_TQ];
  int              flood_peak              [        2];
  longint unsigned flood_appends           [        2];
  longint unsigned flood_linked            [        2];
  int unsigned     flood_pcp_map           [MAX_PORTS];

  function int unsigned pcp_class(int unsigned port, int unsigned pcp);
    return (flood_pcp_map[port] >> (3 * pcp)) & 7;
  endfunction

  function void flood_append(int unsigned tq, int kind);
    flood_appends[kind]++;
    if (flood_tq_count[tq] > 0) flood_linked[kind]++;
    flood_tq_count[tq]++;
    if (flood_tq_count[tq] > flood_peak[kind]) flood_peak[kind] = flood_tq_count[tq];
  endfunction

  // A frame reached in cycle k may leave in cycle k + 1 at the earliest, so a
  // cycle without a release while a reached frame waits is a missed cycle.
  // Missed cycles are reported only, because the pick order is free and a
  // head popped after its key leaves late. A release path that falls below
  // one per slot shows up instead as a growing backlog of reached frames.
  // Unshaped frames are counted into their queue at acceptance, a few cycles
  // before their append.
  task flood_monitor();
    while (flood_active) begin
      longint unsigned waiting;
      bit              released;
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;

      // Releases
      waiting = flood_reached - flood_released;
      if (waiting > flood_backlog_peak) flood_backlog_peak = waiting;
      released = vif.release_valid && vif.release_ready;
      if (waiting > 0 && !released) begin
        flood_release_missed++;
        flood_release_run++;
        if (flood_release_run % 2 == 0) flood_release_lost++;
        if (flood_release_run > flood_release_run_worst)
          flood_release_run_worst = flood_release_run;
      end else begin
        flood_release_run = 0;
      end
      if (released) begin
        flood_released++;
        if (!time_reached(vif.local_time, vif.release_entry.head.key)) flood_early++;
        flood_append(release_tq(vif.release_entry), 1);
      end
      if (vif.release_valid && !vif.release_ready) flood_release_refused++;
      while (flood_keys.size() != 0 && time_reached(
          vif.local_time, flood_keys[0]
      )) begin
        void'(flood_keys.pop_front());
        flood_reached++;
      end

      // Intake
      if (vif.desc_valid && vif.desc_ready) begin
        flood_intake_wait = 0;
        if (vif.desc.stream_valid && stream_is_shaped(vif.desc.stream))
          flood_keys.push_back(vif.desc.proc_time);
        else
          flood_append(32'(vif.desc.egress_port) * 8 + pcp_class(vif.desc.egress_port, vif.desc.pcp
                       ), 0);
      end else if (vif.desc_valid) begin
        flood_intake_wait++;
        if (flood_intake_wait % 2 == 0) flood_intake_lost++;
        if (flood_intake_wait > flood_intake_wait_worst)
          flood_intake_wait_worst = flood_intake_wait;
      end
      if (flood_schedule_open && presenting != null && cycle > presenting.not_before &&
          cycle - presenting.not_before > flood_lag_worst)
        flood_lag_worst = cycle - presenting.not_before;

      // Dequeues
      if (vif.dequeue_valid && vif.dequeue_ready) begin
        int unsigned tq = 32'(vif.dequeue.port) * 8 + 32'(vif.dequeue.traffic_class);
        if (flood_tq_count[tq] > 0) flood_tq_count[tq]--;
      end
    end
  endtask

  task test_release_flood();
    int unsigned     period_cycles = FLOOD_PERIOD_NS * 480 / 1000;
    int unsigned     lead = period_cycles;
    int unsigned     per_period;
    real             interval;
    longint unsigned start;
    longint unsigned held_peak;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);

    // Odd ports: latency class l to class 3 - l, shaped, PCP n to 4 + n / 2
    for (int p = 0; p < P; p++) begin
      flood_pcp_map[p] = cht_tb_const("PORT_PCP_TC_MAP_RESET");
      if (p % 2 == 0) continue;
      flood_pcp_map[p] = 0;
      for (int n = 0; n < 8; n++) flood_pcp_map[p] |= (4 + n / 2) << (3 * n);
      apb_write("PORT_TC_SHAPED", p, 32'h0F);
      apb_write("PORT_LC_TC_MAP", p, 3 | (2 << 3) | (1 << 6));
      apb_write("PORT_PCP_TC_MAP", p, flood_pcp_map[p]);
    end

    // Line-rate schedule over both periods. The small build holds about 600
    // frames in the first period, well inside its pool, so both builds run
    // the full 20 us periods.
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    per_period = int'(real'(period_cycles) / interval);
    start = cycle + 200;
    for (int r = 0; r < 2 * per_period / P; r++) begin
      int unsigned order[$];
      for (int p = 0; p < P; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        int          index = r * P + k;
        bit          shaped = index < per_period;
        frame_spec_t spec;
        cht_tb_frame frame;
        spec =
            spec_route(shaped ? ROUTE_SHAPED : ROUTE_BEST_EFFORT, $urandom_range(P - 1), order[k]);
        spec.length_max = MIN_FRAME;
        spec.tag = 0;
        spec.expect_reason = 0;
        if (!shaped) spec.pcp = $urandom_range(7);
        // Unshaped frames carry the same lead only to keep t5 non-decreasing
        // per ingress port. Their route ignores it.
        spec.proc_lead   = lead;
        frame            = make_frame(spec);
        frame.not_before = start + longint'(real'(index) * interval);
        queue_frame(frame);
      end
    end

    flood_active        = 1;
    flood_schedule_open = 1;
    measure_entry       = 1;
    fork
      flood_monitor();
    join_none
    held_peak = 0;
    while (send_queue.size() != 0 || presenting != null) begin
      @(posedge vif.clk);
      if (accepted_count - delivered_count - discarded_count > held_peak)
        held_peak = accepted_count - delivered_count - discarded_count;
    end
    flood_schedule_open = 0;
    drain(20 * period_cycles);
    flood_active = 0;
    wait_cycles(2);

    $display(
        "MEASURED release flood intake, %0d ports at 64-byte line rate for 2 x %0d ns: %0d descriptors, %0d lost intake slots (target 0), longest wait for desc_ready %0d cycles, largest lag behind the schedule %0d cycles [make test, top_release_flood_%s]",
        P, FLOOD_PERIOD_NS, accepted_count, flood_intake_lost, flood_intake_wait_worst,
        flood_lag_worst, build);
    $display(
        "MEASURED release flood releases: %0d released, %0d early (target 0), largest backlog of reached frames %0d (test limit 16), latest release %0d cycles after the key, %0d cycles and %0d slots with a reached frame waiting and no release, longest run %0d cycles, %0d cycles with release_ready low [make test, top_release_flood_%s]",
        flood_released, flood_early, flood_backlog_peak, release_worst, flood_release_missed,
        flood_release_lost, flood_release_run_worst, flood_release_refused, build);
    $display(
        "MEASURED release flood entry into an empty transmission queue: %0d samples, worst %0d cycles, %0d above 6 (target at most 6) [make test, top_release_flood_%s]",
        entry_samples, entry_worst, entry_late, build);
    for (int l = 0; l < 16; l++)
      if (entry_histogram[l] != 0)
        $display("  %2d%s cycles: %0d", l, l == 15 ? "+" : " ", entry_histogram[l]);
    $display(
        "MEASURED release flood backlog: released frames %0d appends, %0d behind another frame, peak %0d in one queue; unshaped frames %0d appends, %0d behind another frame, peak %0d in one queue; peak frames in flight %0d (pool %0d); %0d discards (target 0) [make test, top_release_flood_%s]",
        flood_appends[1], flood_linked[1], flood_peak[1], flood_appends[0], flood_linked[0],
        flood_peak[0], held_peak, cfg.descriptors, discarded_count, build);

    check(flood_intake_lost == 0, $sformatf(
          "descriptor intake lost %0d slots with the pool not exhausted", flood_intake_lost));
    // The staging set holds 16 heads. A backlog beyond it means that pops
    // and releases did not keep one per slot.
    check(flood_backlog_peak <= 16, $sformatf(
          "%0d reached frames waited for release at once", flood_backlog_peak));
    check(flood_early == 0, $sformatf("%0d frames released before their key", flood_early));
    check(discarded_count == 0, $sformatf(
          "%0d frames dropped with room in the pool", discarded_count));
    check(held_peak < cfg.descriptors, "the pool ran out");
    check(flood_keys.size() == 0 && flood_released == flood_reached,
          "held frames left without a release");

    // The stimulus must have backlogged both kinds of queue beyond the
    // 8-entry append FIFO in front of each link RAM
    check(
        flood_peak[0] >= 16 && flood_peak[1] >= 16 && flood_linked[0] != 0 && flood_linked[1] != 0,
        "the flood did not backlog both kinds of transmission queue");
    check_counters();
    report_traffic();

    // Entry latency last, so that a miss is reported after every other check
    // and the model's final check have run
    sb.final_check();
    check(entry_late == 0, $sformatf(
          "%0d entries into an empty transmission queue later than 6 cycles, worst %0d",
          entry_late,
          entry_worst
          ));
  endtask

  // ===========================================================================
  // One stream back to back, and enqueues meeting a head release
  // ===========================================================================

  longint unsigned meet_accepts[int unsigned] [$];
  longint unsigned meet_releases[int unsigned][$];
  bit              meet_active;
  longint unsigned meet_cycle;

  function int unsigned desc_sq(cht_desc_t d);
    return (32'(d.egress_port) * P + 32'(d.ingress_port)) * 4 + stream_latency_class(d.stream);
  endfunction

  task meet_monitor();
    while (meet_active) begin
      @(negedge vif.clk);
      meet_cycle++;
      if (vif.desc_valid && vif.desc_ready && vif.desc.stream_valid && stream_is_shaped(
              vif.desc.stream
          ))
        meet_accepts[desc_sq(vif.desc)].push_back(meet_cycle);
      if (vif.release_valid && vif.release_ready)
        meet_releases[32'(vif.release_entry.sq)].push_back(meet_cycle);
    end
  endtask

  task same_stream_burst(route_e route, int unsigned stream, int unsigned ingress,
                         int unsigned egress, int unsigned count, int lead);
    for (int i = 0; i < count; i++) begin
      frame_spec_t spec = spec_route(route, ingress, egress);
      spec.stream        = stream;
      spec.length_max    = 128;
      spec.pcp           = 1;
      spec.expect_reason = 0;
      spec.proc_lead     = lead;
      queue_frame(make_frame(spec));
    end
  endtask

  task test_same_stream();
    int unsigned     burst = P == 16 ? 200 : 120;
    int              offset_first = -40;
    int              offset_last = 10;
    int              cover_first = -30;
    int              cover_last = 6;
    int unsigned     cases;
    int unsigned     hits                        [int];
    int unsigned     missing;
    int              seen_first;
    int              seen_last;
    longint unsigned base;
    cht_tb_frame     first;
    cht_tb_frame     last;
    real             per_descriptor;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);

    // Back to back at one per slot: one shaped stream due at once, then held,
    // one unshaped stream and best effort into the same transmission queue,
    // then both routes alternating on one ingress port. Every ingress port
    // keeps its t5 non-decreasing.
    same_stream_burst(ROUTE_SHAPED, 5, 3, 2, burst, 0);
    first = send_queue[0];
    same_stream_burst(ROUTE_SHAPED, 5, 3, 2, burst, 600);
    same_stream_burst(ROUTE_UNSHAPED, SHAPED_STREAMS + 2, 6, 2, burst, 0);
    same_stream_burst(ROUTE_BEST_EFFORT, 0, 4, 2, burst, 0);
    for (int i = 0; i < burst; i++) begin
      same_stream_burst(ROUTE_SHAPED, 6, 5, 1, 1, 40);
      same_stream_burst(ROUTE_UNSHAPED, SHAPED_STREAMS + 3, 5, 1, 1, 40);
    end
    last = send_queue[$];
    while (send_queue.size() != 0 || presenting != null) @(posedge vif.clk);
    wait_cycles(4);
    per_descriptor = real'(last.accept_cycle - first.accept_cycle) / real'(6 * burst - 1);
    $display(
        "MEASURED one stream back to back: %0d descriptors, %.3f cycles each (target 2.0) [make test, top_same_stream_%s]",
        6 * burst, per_descriptor, build);
    check(per_descriptor <= 2.0, $sformatf(
          "back-to-back descriptors of one stream took %.3f cycles each", per_descriptor));
    drain(1_000_000);

    // Frame A waits alone in its shaper queue, and frame B of the same queue
    // is accepted at every cycle offset around A's release. Each case has its
    // own shaper queue, so the probes pair up per queue.
    meet_active = 1;
    meet_cycle  = cycle;
    fork
      meet_monitor();
    join_none
    base  = cycle + 200;
    cases = 0;
    for (int variant = 0; variant < 2; variant++) begin
      for (int offset = offset_first; offset <= offset_last; offset++) begin
        int unsigned ingress = cases % P;
        int unsigned egress = (cases / P) % P;
        int unsigned stream = (cases / (P * P)) % 4;
        for (int k = 0; k < 2; k++) begin
          frame_spec_t spec = spec_route(ROUTE_SHAPED, ingress, egress);
          cht_tb_frame frame;
          spec.stream        = stream;
          spec.length_max    = 128;
          spec.expect_reason = 0;
          frame              = make_frame(spec);
          frame.proc_lead    = k == 0 ? 100 : 40 * variant;
          frame.not_before   = k == 0 ? base : longint'(base) + 100 + longint'(offset);
          queue_frame(frame);
        end
        cases++;
        base += 163;
      end
    end
    drain(1_000_000);
    meet_active = 0;
    wait_cycles(2);

    foreach (meet_accepts[sq]) begin
      check(meet_accepts[sq].size() == 2 && meet_releases.exists(sq
            ) && meet_releases[sq].size() == 2, $sformatf(
            "shaper queue %0d: %0d accepted, %0d released",
            sq,
            meet_accepts[sq].size(),
            meet_releases.exists(
                sq
            ) ? meet_releases[sq].size() : 0
            ));
      hits[int'(meet_accepts[sq][1]-meet_releases[sq][0])]++;
    end
    missing = 0;
    for (int offset = cover_first; offset <= cover_last; offset++)
      if (!hits.exists(offset)) missing++;
    seen_first = offset_last;
    seen_last  = offset_first;
    foreach (hits[offset]) begin
      if (offset < seen_first) seen_first = offset;
      if (offset > seen_last) seen_last = offset;
    end
    $display(
        "MEASURED enqueue against a head release: %0d cases, B accepted from %0d to %0d cycles after A's release, %0d offsets of %0d to %0d not hit (target 0) [make test, top_same_stream_%s]",
        cases, seen_first, seen_last, missing, cover_first, cover_last, build);
    check(missing == 0, $sformatf("%0d offsets around the release were not hit", missing));
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Largest frame at the MAX_FRAME edge
  // ===========================================================================
  // Section 4.2: a frame is malformed above MAX_FRAME, and on an insert port
  // without a tag when its length plus the 8-byte tag is above MAX_FRAME.

  localparam int STREAM_LARGE_SHAPED = 52;  // shaped, largest SDU
  localparam int STREAM_LARGE_SDU_100 = 53;  // unshaped, largest SDU 100 bytes
  localparam int LENGTH_LARGEST = 16383;

  int unsigned largest_cases;

  function int largest_reason(int unsigned length, int unsigned mode, bit tag, int unsigned limit,
                              int sdu);
    if (length < MIN_FRAME || length > limit) return DROP_MALFORMED;
    if (mode == EDIT_INSERT && !tag && length + 8 > limit) return DROP_MALFORMED;
    if (sdu >= 0 && length > sdu) return DROP_OVERSIZE;
    return 0;
  endfunction

  task largest_round(int unsigned limit, bit with_streams);
    int          edges  [4] = '{-8, -7, 0, 1};
    int unsigned lengths[$];
    int unsigned data;
    drain(2_000_000);
    apb_write("MAX_FRAME", 0, limit);
    apb_read("MAX_FRAME", 0, data);
    check(data == limit, $sformatf("MAX_FRAME reads %0d after writing %0d", data, limit));
    max_frame = limit;
    wait_cycles(100);

    foreach (edges[i]) begin
      int length = int'(limit) + edges[i];
      if (length >= MIN_FRAME && length <= LENGTH_LARGEST) lengths.push_back(length);
    end
    for (int port = 0; port < 3; port++) begin
      for (int tag = 0; tag < 2; tag++) begin
        foreach (lengths[i]) begin
          for (int route = 0; route < (with_streams ? 3 : 1); route++) begin
            frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, (port + 4) % P, port);
            cht_tb_frame frame;
            int          sdu = -1;
            if (route == 1) begin
              spec.stream_valid = 1;
              spec.stream       = STREAM_LARGE_SHAPED;
              sdu               = LENGTH_LARGEST;
            end else if (route == 2) begin
              spec.stream_valid = 1;
              spec.stream       = STREAM_LARGE_SDU_100;
              sdu               = 100;
            end
            spec.length_max    = 1530;
            spec.tag           = tag;
            spec.pcp           = 0;
            spec.gap           = 2;
            spec.expect_reason = largest_reason(lengths[i], edit_mode[port], tag, limit, sdu);
            frame              = make_frame(spec);
            resize_frame(frame, lengths[i]);
            queue_frame(frame);
            largest_cases++;
          end
        end
      end
    end
  endtask

  task test_largest_frame();
    stream_cfg_t entry;
    default_streams();
    entry                            = stream_plain(1, 0);
    entry.max_sdu                    = LENGTH_LARGEST;
    stream_cfg[STREAM_LARGE_SHAPED]  = entry;
    entry                            = stream_plain(0, 0);
    entry.max_sdu                    = 100;
    stream_cfg[STREAM_LARGE_SDU_100] = entry;
    bring_up();
    set_edit_mode(0, EDIT_TRANSPARENT);
    set_edit_mode(1, EDIT_INSERT);
    set_edit_mode(2, EDIT_STRIP);

    largest_round(cht_tb_const("MAX_FRAME_RESET"), 1);
    largest_round(2000, 1);
    largest_round(72, 1);
    largest_round(LENGTH_LARGEST, 0);
    largest_round(cht_tb_const("MAX_FRAME_RESET"), 0);
    drain(4_000_000);

    $display(
        "MEASURED largest-frame edge: %0d descriptors, %0d malformed, %0d oversize, %0d delivered [make test, top_largest_frame_%s]",
        largest_cases, reason_count[DROP_MALFORMED], reason_count[DROP_OVERSIZE], delivered_count,
        build);
    check(largest_cases == accepted_count, "not every edge case was accepted");
    check_counters();
    report_traffic();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task test_smoke();
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);
    queue_random(4 * P, 300, 20, 100);
    finish_test(200_000);
  endtask

  // ===========================================================================
  // One MAC stalled beside line-rate ports
  // ===========================================================================
  // Port 0 has the largest byte limit and its MAC holds tready low while every
  // port is offered 64-byte frames at line rate. The other ports must keep
  // their line rate and lose nothing, and port 0 must drain once its MAC runs.

  task test_port_stall();
    int unsigned     rounds = P == 16 ? 500 : 160;
    real             interval;
    real             wire_cycles;
    real             worst;
    longint unsigned start;
    longint unsigned stall_end;
    longint unsigned window_start;
    longint unsigned frames_before                [MAX_PORTS];
    longint unsigned stalled_sent;
    int unsigned     worst_port;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    apb_write("PORT_BYTE_LIMIT", 0, 32'h0000_FFFF);
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    wire_cycles = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
                  real'(cfg.line_rate_mbps);
    start = cycle + 200;
    stall_end = start + longint'(0.6 * real'(rounds * P) * interval);
    for (int r = 0; r < rounds; r++) begin
      int unsigned order[$];
      for (int p = 0; p < P; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        route_e      route = $urandom_range(1) ? ROUTE_SHAPED : ROUTE_BEST_EFFORT;
        frame_spec_t spec = spec_route(route, $urandom_range(P - 1), order[k]);
        cht_tb_frame frame;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        if (route == ROUTE_BEST_EFFORT) spec.pcp = $urandom_range(7);
        frame            = make_frame(spec);
        frame.not_before = start + longint'(real'(r * P + k) * interval);
        queue_frame(frame);
      end
    end

    // Port 0 stalls from before its first frame to stall_end
    mac.stall[0] = int'(stall_end - cycle);
    window_start = start + 1000;
    while (cycle < window_start) @(posedge vif.clk);
    for (int p = 0; p < P; p++) frames_before[p] = mac.frames[p][0];
    while (cycle < stall_end - 10) @(posedge vif.clk);
    stalled_sent = mac.frames[0][0];
    worst = 1.0;
    worst_port = 1;
    for (int p = 1; p < P; p++) begin
      real utilization = real'(mac.frames[p][0] - frames_before[p]) * wire_cycles /
                         real'(cycle - window_start);
      if (utilization < worst) begin
        worst      = utilization;
        worst_port = p;
      end
    end
    $display(
        "MEASURED port 0 stalled for %0d cycles: lowest line rate of the other ports %.2f %% (port %0d), port 0 sent %0d frames [make test, top_port_stall_%s]",
        stall_end - start + 200, 100.0 * worst, worst_port, stalled_sent, build);
    check(stalled_sent == 0, "port 0 sent frames while its MAC stalled");
    check(worst >= 0.97, $sformatf(
          "port %0d reaches %.2f %% of line rate beside the stalled port", worst_port, 100.0 * worst
          ));

    // Port 0 resumes and drains its backlog
    while (cycle < stall_end + longint'(4.0 * wire_cycles)) @(posedge vif.clk);
    check(mac.frames[0][0] > stalled_sent, "port 0 did not resume after its MAC did");
    drain(600_000);
    check(discarded_count == 0, $sformatf("%0d frames discarded", discarded_count));
    check_counters();
    report_traffic();
  endtask

  `include "cht_tb_tests_select.svh"
  `include "cht_tb_tests_channels.svh"

  task run_test();
    case (test_name)
      "smoke":             test_smoke();
      "directed":          test_directed();
      "random":            test_random();
      "backpressure":      test_backpressure();
      "drops":             test_drops();
      "exhaustion":        test_exhaustion();
      "time_wrap":         test_time_wrap();
      "frame_errors":      test_frame_errors();
      "core_reset":        test_core_reset();
      "apb_reset":         test_apb_reset();
      "line_rate_latency": test_line_rate_latency();
      "throughput":        test_throughput();
      "release_latency":   test_release_latency();
      "registers":         test_registers();
      "collision":         test_collision();
      "release_flood":     test_release_flood();
      "same_stream":       test_same_stream();
      "largest_frame":     test_largest_frame();
      "port_stall":        test_port_stall();

      "shares":            test_shares();
      "gates":             test_gates();
      "swap_stall":        test_swap_stall();
      "swap_traffic":      test_swap_traffic();
      "throughput_shaped": test_throughput_shaped();
      "preempt_smoke":     test_preempt_smoke();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

endclass
