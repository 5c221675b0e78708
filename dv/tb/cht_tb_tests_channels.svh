// =============================================================================
// cht_tb_tests_channels.svh : preemptable classes, holds and their smoke test
// =============================================================================
// Included in the body of cht_tb_tests.

  // ===========================================================================
  // Set-up
  // ===========================================================================

  // Preemptable classes by port, written by bring_up before its swap
  int unsigned preemptable_cfg[MAX_PORTS];

  function int unsigned holdover_reset();
    return cht_tb_const(P == 16 ? "HOLDOVER_LARGE_RESET" : "HOLDOVER_SMALL_RESET");
  endfunction

  // Preemptable bits of a port's classes in the shadow bank. The other fields
  // of each entry are read back and kept.
  task set_preemptable(int unsigned port, int unsigned mask);
    for (int c = 0; c < NUM_TC; c++) begin
      int unsigned data[4];
      table_read(TBL_SHAPER, port * NUM_TC + c, data);
      data[0] = data[0] & ~32'h4 | 32'(mask[c]) << 2;
      table_write(TBL_SHAPER, port * NUM_TC + c, data);
    end
  endtask

  task commit_preemptable();
    for (int p = 0; p < P; p++) if (preemptable_cfg[p] != 0) set_preemptable(p, preemptable_cfg[p]);
  endtask

  task set_holdover(int unsigned port, int unsigned holdover_ns);
    apb_write("PORT_HOLDOVER", port, holdover_ns);
  endtask

  function void set_partner(int unsigned port, bit preempting);
    mac.preempting[port] = preempting;
  endfunction

  // ===========================================================================
  // Smoke test of both channels
  // ===========================================================================
  // Ports 0 to 2 take best-effort frames of every priority under the reset
  // maps, so PCP 2n and 2n + 1 go to class n. Class 0 is preemptable on all
  // three ports and class 1 also on port 1, and their frames are long. The
  // express classes carry short frames, so express frames arrive while
  // preemptable ones are on the wire. The link partner of port 2 does not
  // preempt. The bank does not change while frames flow, so the channel of
  // every frame follows from its class. With +smoke_hold every gate of
  // port 1 stays open and its list holds the preemptable MAC for the last
  // 3 us of each 10 us (12 us of 40 us in the small build), and traffic
  // starts once the list runs. The start lies past the bring-up swap (about
  // 33 us after the schedule write), so the first cycle runs on time.

  localparam int SMOKE_PORTS = 3;
  localparam int SMOKE_HOLD_PORT = 1;

  longint unsigned smoke_list_base;

  task program_preempt_smoke();
    int unsigned     scale = P == 16 ? 1 : 4;
    longint unsigned base = vif.sync_time + 60_000;
    if (!$test$plusargs("smoke_hold")) return;
    smoke_list_base = base;
    $display("port %0d: list from %0d ns, cycle %0d ns", SMOKE_HOLD_PORT, base, 10_000 * scale);
    gate_entry_write(SMOKE_HOLD_PORT, 0, 8'hFF, 7_000 * scale);
    gate_entry_write(SMOKE_HOLD_PORT, 1, 8'hFF, 3_000 * scale, 1);
    gate_schedule_write(SMOKE_HOLD_PORT, base, 10_000 * scale, 1, 1);
    gate_timing_write(SMOKE_HOLD_PORT, 8'hFF, 150);
  endtask

  task test_preempt_smoke();
    int unsigned     frames[MAX_PORTS][CHANNELS];
    longint unsigned express_wait[MAX_PORTS];

    preemptable_cfg[0] = 8'h01;
    preemptable_cfg[1] = 8'h03;
    preemptable_cfg[2] = 8'h01;
    bring_up();
    set_partner(2, 0);
    for (int p = 0; p < SMOKE_PORTS; p++) set_edit_mode(p, p);
    keep_wire_records = 1;
    keep_delivered    = 1;
    if ($test$plusargs("smoke_hold"))
      while (vif.sync_time < smoke_list_base + 1_000) @(posedge vif.clk);

    for (int i = 0; i < 40 * SMOKE_PORTS; i++) begin
      int unsigned egress = i % SMOKE_PORTS;
      int unsigned pcp = $urandom_range(7);
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, $urandom_range(P - 1), egress);
      bit preemptable = preemptable_cfg[egress][pcp/2];
      spec.pcp        = pcp;
      spec.length_min = preemptable ? 1_000 : MIN_FRAME;
      spec.length_max = preemptable ? 1_514 : 200;
      spec.gap        = $urandom_range(60);
      queue_frame(make_frame(spec));
    end
    finish_test(400_000);

    foreach (delivered_log[i]) begin
      cht_tb_frame       frame = delivered_log[i];
      cht_tb_wire_record record = frame.on_wire;
      int unsigned       port = frame.desc.egress_port;
      int unsigned       traffic_class = frame.desc.pcp / 2;
      check(frame.channel == preemptable_cfg[port][traffic_class], $sformatf(
            "port %0d class %0d handle 0x%04h left on channel %0d", port, traffic_class,
            frame.handle, frame.channel));
      check(record.channel == frame.channel, $sformatf(
            "handle 0x%04h read on channel %0d reached the MAC on channel %0d", frame.handle,
            frame.channel, record.channel));
      frames[port][frame.channel]++;
      if (frame.channel == 0 && record.first.cycle - record.offered_cycle > express_wait[port])
        express_wait[port] = record.first.cycle - record.offered_cycle;
    end
    check(wire_log.size() == delivered_log.size(), $sformatf(
          "%0d wire records for %0d delivered frames", wire_log.size(), delivered_log.size()));

    for (int p = 0; p < SMOKE_PORTS; p++) begin
      $display("port %0d: %0d express and %0d preemptable frames, %0d pauses (%0d for a hold)", p,
               frames[p][0], frames[p][1], mac.pauses[p], mac.hold_pauses[p]);
      $display("port %0d: longest express wait at the MAC %0d cycles", p, express_wait[p]);
      check(frames[p][0] != 0 && frames[p][1] != 0, $sformatf(
            "port %0d did not send on both channels", p));
    end
    check(mac.pauses[0] + mac.pauses[1] != 0, "no preemptable frame was paused on ports 0 and 1");
    check(mac.pauses[2] == 0, "a frame was paused on port 2, whose partner does not preempt");
    if ($test$plusargs("smoke_hold"))
      check(cht_dpi_hold_count(sb.model, 2) != 0, "hold_request was never high");
  endtask
