// =============================================================================
// cht_tb_tests_gate.sv : short top-level test for the gate-level netlist
// =============================================================================

class cht_tb_tests_gate extends cht_tb_tests_meet;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
    priority_check.waive(
        "the netlist replay that this test records for has no transmission queue to probe");
  endfunction

  // ===========================================================================
  // Streams and sizes
  // ===========================================================================
  // Few streams, damper entries and ingress ports keep the table writes of the
  // bring-up and the statistics read at the end short, because the gate-level
  // simulator pays for every cycle.

  localparam int GATE_FRAMES = 256;
  localparam int GATE_LENGTH_MAX = 256;
  localparam int GATE_INGRESS = 2;
  localparam int GATE_SHAPED = 4;
  localparam int GATE_UNSHAPED = 2;
  localparam int GATE_METERED = 1;
  localparam int GATE_REGULATED = 2;
  localparam int GATE_REGULATOR = 3;
  localparam int GATE_METER = 5;
  localparam int GATE_PREEMPT_PORTS = 4;
  localparam int GATE_PREEMPTABLE = 8'h11;
  localparam int GATE_PREEMPT_LENGTH_MIN = 1000;
  localparam int GATE_PREEMPT_LENGTH_MAX = 1514;

  int unsigned metered_accepted;
  int unsigned regulated_accepted;

  // The meter program joins the banked tables of the commit
  virtual task commit_tables();
    program_t entry = program_leaky(1, 4, 3, 3);
    super.commit_tables();
    for (int part = 0; part < 3; part++)
      write_entry(TBL_METER_CFG, 4 * GATE_METER + part, pack_program(entry, part));
  endtask

  // Shaped, unshaped and best-effort frames in turn, half of the shaped ones
  // on the metered and the regulated stream. Unshaped class 0 frames to the
  // preemptable ports are long, so short express frames can interrupt them.
  function void queue_gate(int unsigned count);
    for (int i = 0; i < count; i++) begin
      route_e route = route_e'((i + 2) % 3);
      frame_spec_t spec = spec_route(
          route, $urandom_range(GATE_INGRESS - 1), $urandom_range(P - 1)
      );
      cht_tb_frame frame;
      case (route)
        ROUTE_SHAPED: begin
          spec.stream = i % 2 ?
              $urandom_range(GATE_SHAPED - 1) : (i % 4 ? GATE_METERED : GATE_REGULATED);
          spec.proc_lead = $urandom_range(100);
        end
        ROUTE_UNSHAPED: spec.stream = SHAPED_STREAMS + $urandom_range(GATE_UNSHAPED - 1);
        default: ;
      endcase
      spec.length_max = GATE_LENGTH_MAX;
      if (route != ROUTE_SHAPED) begin
        spec.pcp = $urandom_range(7);
        if (spec.egress < GATE_PREEMPT_PORTS && spec.pcp < 2) begin
          spec.length_min = GATE_PREEMPT_LENGTH_MIN;
          spec.length_max = GATE_PREEMPT_LENGTH_MAX;
        end
      end
      spec.gap = $urandom_range(8);
      frame    = make_frame(spec);
      made.push_back(frame);
      queue_frame(frame);
    end
  endfunction

  function void on_clock();
    if (vif.desc_valid && vif.desc_ready && vif.desc.stream_valid) begin
      if (32'(vif.desc.stream) == GATE_METERED) metered_accepted++;
      if (32'(vif.desc.stream) == GATE_REGULATED) regulated_accepted++;
    end
    super.on_clock();
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // One bank holds the streams, a regulated and damped stream, a metered
  // stream and its meter program, and the bring-up's swap makes it active.
  // Ports 0 to 3 send unshaped class 0 and shaped class 4 on the preemptable
  // channel. No gate list runs, so hold_request stays low.

  task test_gate_smoke();
    longint unsigned pauses = 0;

    stream_cfg.delete();
    for (int s = 0; s < GATE_SHAPED; s++) stream_cfg[s] = stream_plain(1, s % 4);
    for (int s = 0; s < GATE_UNSHAPED; s++) stream_cfg[SHAPED_STREAMS+s] = stream_plain(0, 0);
    regulate_stream(GATE_REGULATED, GATE_REGULATOR, RATE_ONE, 3000, 400_000, 1);
    for (int p = 0; p < P; p++) set_delta(p, GATE_REGULATED % 4, 200);
    stream_cfg[GATE_METERED].meter_valid = 1;
    stream_cfg[GATE_METERED].meter       = GATE_METER;
    for (int p = 0; p < GATE_PREEMPT_PORTS; p++) preemptable_cfg[p] = GATE_PREEMPTABLE;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);

    queue_gate(GATE_FRAMES);
    finish_test(200_000);

    $display(
        "gate smoke: %0d frames accepted, %0d delivered, %0d on the metered stream, %0d meter drops, %0d on the regulated stream",
        accepted_count, delivered_count, metered_accepted, reason_count[DROP_METER],
        regulated_accepted);
    check(metered_accepted != 0 && regulated_accepted != 0,
          "no frame of the metered or the regulated stream was accepted");
    for (int p = 0; p < GATE_PREEMPT_PORTS; p++)
      check(mac.frames[p][0] != 0 && mac.frames[p][1] != 0, $sformatf(
            "port %0d sent %0d express and %0d preemptable frames",
            p,
            mac.frames[p][0],
            mac.frames[p][1]
            ));
    for (int p = 0; p < GATE_PREEMPT_PORTS; p++) pauses += mac.pauses[p];
    check(pauses != 0, "no preemptable frame was paused");
    report_regulation();
  endtask

  task run_test();
    case (test_name)
      "gate_smoke": test_gate_smoke();
      default:      super.run_test();
    endcase
  endtask

endclass
