// =============================================================================
// cht_tb_tests_meet.sv : table reads and swaps that meet traffic
// =============================================================================

class cht_tb_tests_meet extends cht_tb_tests_resid;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Occupancy read meeting admissions and frees
  // ===========================================================================
  // One unshaped stream without a share check sends bursts of short frames
  // to every port while its occupancy is read through the table window, one
  // read after another. Admissions are applied two cycles after the queue
  // manager accepts the enqueue and frees one cycle after the read request
  // is first offered, both taken from the queue manager's ports. A read done
  // in cycle D must return the occupancy after every update up to some cycle
  // from D - 2 to D.

  localparam int unsigned OCCUPANCY_STREAM = SHAPED_STREAMS + 3;

  typedef struct {
    longint unsigned cycle;
    int              delta;
  } occupancy_step_t;

  function int occupancy_at(ref occupancy_step_t steps[$], input longint unsigned when);
    int level = 0;
    foreach (steps[i]) begin
      if (steps[i].cycle > when) break;
      level += steps[i].delta;
    end
    return level;
  endfunction

  task test_occupancy_meet();
    int unsigned     bursts = P == 16 ? 160 : 120;
    int unsigned     read_values                           [$];
    bit              traffic_done = 0;
    occupancy_step_t steps                                 [$];
    int unsigned     admitted = 0;
    int unsigned     freed = 0;
    int unsigned     inexact_frees = 0;
    int unsigned     reads_met = 0;
    int unsigned     reads_busy = 0;
    int unsigned     reads_discerning = 0;
    int unsigned     outside = 0;
    int unsigned     peak = 0;
    int unsigned     enq_index = 0;
    string           name = {"top_occupancy_meet_", build};

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);

    // Bursts at one descriptor per slot, then a pause that lets the ports drain
    for (int b = 0; b < bursts; b++) begin
      int unsigned count = 1 + $urandom_range(2 * P);
      for (int i = 0; i < count; i++) begin
        frame_spec_t spec = spec_route(
            ROUTE_UNSHAPED, $urandom_range(P - 1), $urandom_range(P - 1)
        );
        spec.stream        = OCCUPANCY_STREAM;
        spec.length_max    = 200;
        spec.expect_reason = 0;
        spec.gap           = i == 0 ? $urandom_range(40, 400) : $urandom_range(3);
        queue_frame(make_frame(spec));
      end
    end

    cht_tb_probe_pkg::clear();
    cht_tb_probe_pkg::recording = 1;
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_OCCUPANCY"));
    apb_write("TBL_INDEX", 0, OCCUPANCY_STREAM);
    fork
      begin
        drain(1_000_000);
        traffic_done = 1;
      end
      while (!traffic_done) begin
        int unsigned value;
        apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
        apb_read("TBL_DATA", 0, value);
        read_values.push_back(value);
      end
    join
    cht_tb_probe_pkg::recording = 0;

    // Admissions of the stream, each with its event two cycles after the enqueue
    foreach (cht_tb_probe_pkg::enq_notes[n]) begin
      cht_tb_probe_pkg::enq_note_t   enq = cht_tb_probe_pkg::enq_notes[n];
      cht_tb_probe_pkg::admit_note_t admit;
      if (n >= cht_tb_probe_pkg::admit_notes.size()) begin
        fail($sformatf("enqueue of handle 0x%04h has no admission event", enq.handle));
        break;
      end
      admit = cht_tb_probe_pkg::admit_notes[n];
      check(
          admit.cycle == enq.cycle + 3 && admit.stream_valid == enq.stream_valid &&
                admit.stream == enq.stream,
          $sformatf(
          "admission event in cycle %0d for stream %0d, enqueue of stream %0d in cycle %0d",
          admit.cycle,
          admit.stream,
          enq.stream,
          enq.cycle
          ));
      if (!enq.stream_valid || enq.stream != OCCUPANCY_STREAM) continue;
      check(admit.admitted, $sformatf("handle 0x%04h refused", enq.handle));
      if (!admit.admitted) continue;
      steps.push_back('{enq.cycle + 2, 1});
      admitted++;
    end

    // Frees of the stream, one cycle after the first offer of the read
    // request. A handle is matched to its latest enqueue before the offer.
    foreach (cht_tb_probe_pkg::rdreq_notes[n]) begin
      cht_tb_probe_pkg::rdreq_note_t request = cht_tb_probe_pkg::rdreq_notes[n];
      longint unsigned               entered = 0;
      bit                            ours = 0;
      foreach (cht_tb_probe_pkg::enq_notes[k]) begin
        if (cht_tb_probe_pkg::enq_notes[k].cycle >= request.cycle) break;
        if (cht_tb_probe_pkg::enq_notes[k].handle != request.handle) continue;
        entered = cht_tb_probe_pkg::enq_notes[k].cycle;
        ours    = cht_tb_probe_pkg::enq_notes[k].stream_valid &&
            cht_tb_probe_pkg::enq_notes[k].stream == OCCUPANCY_STREAM;
      end
      if (!ours) continue;
      if (request.stalled) inexact_frees++;
      steps.push_back('{request.cycle + 1, -1});
      freed++;
    end
    check(inexact_frees == 0, $sformatf(
          "%0d read requests were offered right after another, so their free cycle is not known",
          inexact_frees
          ));
    check(admitted == freed && admitted != 0, $sformatf(
          "%0d admissions and %0d frees of stream %0d", admitted, freed, OCCUPANCY_STREAM));
    steps.sort with (item.cycle);

    // Every read against the occupancy from D - 2 to D
    check(cht_tb_probe_pkg::table_notes.size() == read_values.size(), $sformatf(
          "%0d occupancy reads on the table bus, %0d through the window",
          cht_tb_probe_pkg::table_notes.size(),
          read_values.size()
          ));
    foreach (cht_tb_probe_pkg::table_notes[n]) begin
      cht_tb_probe_pkg::table_note_t read = cht_tb_probe_pkg::table_notes[n];
      int                            early = occupancy_at(steps, read.done - 2);
      int                            middle = occupancy_at(steps, read.done - 1);
      int                            late = occupancy_at(steps, read.done);
      bit                            allowed;
      if (n >= read_values.size()) break;
      check(!read.write && read.index == OCCUPANCY_STREAM, $sformatf(
            "table request %0d: write %0d index %0d", n, read.write, read.index));
      check(read_values[n] == read.value, $sformatf(
            "TBL_DATA[0] reads %0d, the table bus answered %0d", read_values[n], read.value));
      if (early != middle || middle != late) reads_met++;
      begin
        int stale = occupancy_at(steps, read.done - 3);
        if (stale != early && stale != middle && stale != late) reads_discerning++;
      end
      if (early != 0) reads_busy++;
      if (late > int'(peak)) peak = late;
      allowed = read.value == early || read.value == middle || read.value == late;
      if (!allowed) begin
        string older = "";
        for (longint unsigned t = read.request; t < read.done - 2; t++)
        if (occupancy_at(steps, t) == int'(read.value)) begin
          older = $sformatf(", the value of cycle %0d", t);
          break;
        end
        outside++;
        fail($sformatf(
             "occupancy read %0d (request %0d, done %0d) returns %0d, permitted %0d, %0d or %0d%s",
             n,
             read.request,
             read.done,
             read.value,
             early,
             middle,
             late,
             older
             ));
      end
      tb_checks++;
    end

    $display(
        "MEASURED occupancy reads of stream %0d: %0d reads, %0d with an update from done - 2 to done, %0d where the value of done - 3 is not permitted, %0d with a non-zero occupancy, %0d outside the permitted values, %0d admissions, peak occupancy %0d [make test, %s]",
        OCCUPANCY_STREAM, read_values.size(), reads_met, reads_discerning, reads_busy, outside,
        admitted, peak, name);
    check(reads_met != 0, "no read met an update of its stream");
    finish_test(100_000);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "occupancy_meet": test_occupancy_meet();
      default:          super.run_test();
    endcase
  endtask

endclass
