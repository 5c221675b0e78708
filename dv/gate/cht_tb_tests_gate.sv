// =============================================================================
// cht_tb_tests_gate.sv : short top-level test for the gate-level netlist
// =============================================================================

class cht_tb_tests_gate extends cht_tb_tests_meet;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Streams and sizes
  // ===========================================================================

  localparam int GATE_FRAMES = 320;
  localparam int GATE_LENGTH_MAX = 256;
  localparam int GATE_METERED = 1;
  localparam int GATE_REGULATED = 2;
  localparam int GATE_REGULATOR = 3;
  localparam int GATE_METER = 5;

  bit gate_metering;
  int unsigned metered_accepted;

  // The meter program joins the banked tables of the second commit
  virtual task commit_tables();
    super.commit_tables();
    if (gate_metering)
      for (int part = 0; part < 3; part++)
        write_entry(TBL_METER_CFG, 4 * GATE_METER + part, pack_program(
                    program_leaky(0, 4, 3, 2500), part));
  endtask

  // Every fourth frame goes to the given shaped stream, the rest take any route
  function void queue_gate(int unsigned count, int unsigned stream);
    for (int i = 0; i < count; i++) begin
      route_e      route = i % 4 == 0 ? ROUTE_SHAPED : random_route();
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), $urandom_range(P - 1));
      cht_tb_frame frame;
      if (i % 4 == 0) spec.stream = stream;
      spec.length_max = GATE_LENGTH_MAX;
      spec.gap        = $urandom_range(8);
      if (route == ROUTE_SHAPED) spec.proc_lead = $urandom_range(100);
      frame = make_frame(spec);
      made.push_back(frame);
      queue_frame(frame);
    end
  endfunction

  function void on_clock();
    if (gate_metering && vif.desc_valid && vif.desc_ready && vif.desc.stream_valid &&
        32'(vif.desc.stream) == GATE_METERED)
      metered_accepted++;
    super.on_clock();
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // One regulated and damped shaped stream from the first bank, then a swap
  // that adds a meter on another shaped stream, with shaped, unshaped and
  // best-effort traffic in both halves.

  task test_gate_smoke();
    default_streams();
    regulate_stream(GATE_REGULATED, GATE_REGULATOR, RATE_ONE, 3000, 400_000, 1);
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) set_delta(p, l, 200);
      set_link_delay(p, 40);
    end
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);

    queue_gate(GATE_FRAMES / 2, GATE_REGULATED);
    drain(200_000);

    stream_cfg[GATE_METERED].meter_valid = 1;
    stream_cfg[GATE_METERED].meter       = GATE_METER;
    gate_metering                        = 1;
    commit_config();
    queue_gate(GATE_FRAMES / 2, GATE_METERED);
    finish_test(200_000);

    $display("gate smoke: %0d frames accepted, %0d delivered, %0d on the metered stream, %0d meter drops",
             accepted_count, delivered_count, metered_accepted, reason_count[DROP_METER]);
    check(metered_accepted != 0, "no frame of the metered stream was accepted");
    report_regulation();
  endtask

  task run_test();
    case (test_name)
      "gate_smoke": test_gate_smoke();
      default:      super.run_test();
    endcase
  endtask

endclass
