// =============================================================================
// cht_tb_tests_mode.svh : edit mode changes with frames in flight
// =============================================================================
// Included in the body of cht_tb_tests_resid.

  // ===========================================================================
  // Edit mode changes under traffic
  // ===========================================================================
  // Four ports take tagged and untagged frames in bursts above line rate
  // followed by quiet spells, while PORT_EDIT_MODE of each port is rewritten
  // with frames queued. The model allows each frame the modes in force
  // between its descriptor and its read request, in write order per port.

  localparam int unsigned MODE_PORTS = 4;
  localparam int unsigned MODE_BURST = 32;
  localparam int unsigned MODE_QUIET = 8;
  localparam int unsigned MODE_MEAN_BYTES = 700;

  int unsigned mode_writes[MAX_PORTS];
  int unsigned mode_writes_queued[MAX_PORTS];
  int unsigned mode_refusals;

  function int unsigned frames_waiting(int unsigned port);
    int unsigned count = 0;
    foreach (live[handle])
    if (live[handle].desc.egress_port == port &&
            (live[handle].state == FRAME_ACCEPTED || live[handle].state == FRAME_READ ||
             live[handle].state == FRAME_SENT))
      count++;
    return count;
  endfunction

  task change_mode(int unsigned port);
    int unsigned mode = (edit_mode[port] + ($urandom_range(3) == 0 ? 2 : 1)) % 3;
    if (frames_waiting(port) != 0) mode_writes_queued[port]++;
    mode_writes[port]++;
    set_edit_mode(port, mode);
  endtask

  task test_edit_mode_change();
    bit short_frames = $test$plusargs("mode_short");
    int unsigned mean_bytes = short_frames ? 96 : MODE_MEAN_BYTES;
    real port_bytes_per_cycle = real'(cfg.line_rate_mbps) / (8.0 * 480.0);
    int unsigned frame_cycles = int'(real'(mean_bytes + WIRE_OVERHEAD) / port_bytes_per_cycle);
    int unsigned burst_gap = frame_cycles / (2 * MODE_PORTS);
    int unsigned quiet_gap = 2 * frame_cycles;
    int unsigned frames = P == 16 ? 640 : 480;
    int unsigned actions[MAX_PORTS][5];
    longint unsigned window_frames;
    longint unsigned ambiguous;
    string name = {short_frames ? "top_edit_mode_change_short_" : "top_edit_mode_change_", build};

    bring_up();
    for (int p = 0; p < MODE_PORTS; p++) set_edit_mode(p, p % 3);
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    pbuf.gap_percent  = 10;
    mac.stall_percent = 3;
    keep_delivered    = 1;
    foreach (mode_writes[p]) begin
      mode_writes[p]        = 0;
      mode_writes_queued[p] = 0;
      for (int a = 0; a < 5; a++) actions[p][a] = 0;
    end
    mode_refusals = 0;

    // Bursts above line rate, then quiet spells that let the queues empty
    for (int i = 0; i < frames; i++) begin
      route_e      route = random_route();
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), i % MODE_PORTS);
      spec.length_max = short_frames ? 128 : 1514;
      spec.gap = (i % (MODE_BURST + MODE_QUIET)) < MODE_BURST ? $urandom_range(burst_gap) :
          $urandom_range(quiet_gap, quiet_gap / 2);
      if (route == ROUTE_SHAPED) spec.proc_lead = $urandom_range(400);
      queue_frame(make_frame(spec));
    end

    // Mode writes while the traffic runs, some back to back, with an occasional
    // refused value 3
    while (send_queue.size() != 0 || presenting != null) begin
      int unsigned port = $urandom_range(MODE_PORTS - 1);
      wait_cycles($urandom_range(2 * frame_cycles, frame_cycles / 2));

      // Mostly a port with frames waiting, when there is one
      if ($urandom_range(3) != 0)
        for (int step = 0; step < MODE_PORTS; step++)
          if (frames_waiting((port + step) % MODE_PORTS) != 0) begin
            port = (port + step) % MODE_PORTS;
            break;
          end
      if ($urandom_range(15) == 0) begin
        apb_write("PORT_EDIT_MODE", port, 3, 1);
        mode_refusals++;
      end else begin
        change_mode(port);
        if ($urandom_range(2) == 0) change_mode(port);
      end
    end
    finish_test(2_000_000);
    for (int p = 0; p < MODE_PORTS; p++) apb_expect("PORT_EDIT_MODE", p, edit_mode[p]);

    // Transparent, insert, update, strip and an untagged strip on every port
    foreach (delivered_log[i]) begin
      cht_tb_frame frame = delivered_log[i];
      int unsigned port = frame.desc.egress_port;
      case (frame.edit_mode)
        EDIT_INSERT: actions[port][frame.desc.tag_present?2 : 1]++;
        EDIT_STRIP:  actions[port][frame.desc.tag_present?3 : 4]++;
        default:     actions[port][0]++;
      endcase
    end
    for (int p = 0; p < MODE_PORTS; p++) begin
      $display("%s: port %0d: %0d mode writes, %0d with frames waiting", name, p, mode_writes[p],
               mode_writes_queued[p]);
      $display("%s: port %0d: transparent %0d insert %0d update %0d strip %0d untagged strip %0d",
               name, p, actions[p][0], actions[p][1], actions[p][2], actions[p][3], actions[p][4]);
      $display("%s: %s", name, cht_dpi_mode_summary(sb.model, p));
      check(mode_writes_queued[p] >= 4, $sformatf(
            "port %0d: only %0d mode writes met waiting frames", p, mode_writes_queued[p]));
      for (int a = 0; a < 4; a++)
      check(actions[p][a] != 0, $sformatf("port %0d: no frame took action %0d", p, a));
    end

    ambiguous = cht_dpi_mode_ambiguous(sb.model, window_frames);
    $display("%s: %0d of %0d frames had more than one mode in their window, %0d refused writes",
             name, ambiguous, window_frames, mode_refusals);
    check(delivered_log.size() >= frames / 2, $sformatf(
          "only %0d of %0d frames delivered", delivered_log.size(), frames));
    check(ambiguous != 0, "no frame met a mode write while waiting");
  endtask
