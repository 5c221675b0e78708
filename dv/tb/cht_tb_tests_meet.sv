// =============================================================================
// cht_tb_tests_meet.sv : table reads and swaps that meet traffic
// =============================================================================

import "DPI-C" function int cht_dpi_filter_bank(
  chandle model,
  bit stream_valid,
  int unsigned stream,
  int unsigned ingress_port,
  int unsigned egress_port,
  int unsigned pcp,
  int unsigned length,
  bit tag_present,
  int unsigned bank
);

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
  // Swap with intake running
  // ===========================================================================
  // Five unshaped streams have entries that give a different filter verdict
  // in the two banks (enable, maximum SDU and priority check, in both
  // directions). Four shaped streams check a priority that differs between
  // the banks, so every frame of them passes in exactly one bank, and the
  // banks differ in what decides their fate: the rate of one regulator, the
  // burst of another with the latency class and so the shaper queue, the
  // damper deltas and link delays, and the meter thresholds. Each round
  // sends a burst at one descriptor per slot and swaps in its middle without
  // holding intake, then waits for swap_pending to clear. The core executes
  // the swap between the setup phase of the COMMAND write and its PREADY, and
  // a descriptor takes the bank of its acceptance cycle. So a descriptor
  // accepted before the setup phase must have the old verdict, one accepted
  // after the transfer ended must have the new one, and in between the
  // verdicts switch once, in intake order. The scoreboard is told of the
  // write, and it predicts the eligibility time, shaper queue, meter verdict
  // and tag of a descriptor taken in between from the bank that the
  // descriptor's own verdict shows.

  localparam int unsigned SWAP_FIRST_STREAM = SHAPED_STREAMS;
  localparam int unsigned SWAP_STREAMS = 5;
  localparam int unsigned SWAP_SHAPED_FIRST = SHAPED_STREAMS + UNSHAPED_STREAMS;
  localparam int unsigned SWAP_SHAPED_STREAMS = 4;
  localparam int unsigned SWAP_BURST = 48;
  localparam int unsigned SWAP_SHORT_SDU = 100;
  localparam int unsigned SWAP_CHECKED_PCP = 3;
  localparam int unsigned SWAP_PCP[2] = '{2, 4};
  localparam int unsigned SWAP_REGULATOR = 100;
  localparam int unsigned SWAP_METER = 6;
  localparam int unsigned SWAP_DAMPED_CLASS = 2;

  // Scoreboard counts of descriptors taken during a swap write, in the order
  // of the model's cht_window_count
  localparam int unsigned WINDOW_TAKEN = 0;
  localparam int unsigned WINDOW_SHOWN = 1;
  localparam int unsigned WINDOW_ORDERED = 2;
  localparam int unsigned WINDOW_ASSUMED = 3;
  localparam int unsigned WINDOW_SAME = 4;
  localparam int unsigned WINDOW_READ_OLD = 5;
  localparam int unsigned WINDOW_READ_NEW = 6;
  localparam int unsigned WINDOW_RELEASED = 7;
  localparam int unsigned WINDOW_METERED = 8;
  localparam int unsigned WINDOW_LATER_DISCARD = 9;

  typedef struct {
    longint unsigned setup;
    longint unsigned last;
    int unsigned     old_bank;
  } swap_note_t;

  function stream_cfg_t swap_entry(int unsigned index, bit second);
    stream_cfg_t entry = stream_plain(0, 0);
    case (index)
      0: entry.enable = !second;
      1: entry.enable = second;
      2: entry.max_sdu = second ? SWAP_SHORT_SDU : 1522;
      3: begin
        entry.pcp_check = second;
        entry.pcp       = 7;
      end
      default: begin
        entry.pcp_check = !second;
        entry.pcp       = SWAP_CHECKED_PCP;
      end
    endcase
    return entry;
  endfunction

  function stream_cfg_t swap_shaped_entry(int unsigned index, bit second);
    stream_cfg_t entry = stream_plain(1, 0);
    entry.pcp_check = 1;
    entry.pcp       = SWAP_PCP[second];
    case (index)
      0: begin
        entry.regulator_valid = 1;
        entry.regulator       = SWAP_REGULATOR;
      end
      1: begin
        entry.latency_class   = second ? 3 : 1;
        entry.regulator_valid = 1;
        entry.regulator       = SWAP_REGULATOR + 1;
      end
      2: begin
        entry.latency_class = SWAP_DAMPED_CLASS;
        entry.damp          = 1;
      end
      default: begin
        entry.meter_valid = 1;
        entry.meter       = SWAP_METER;
      end
    endcase
    return entry;
  endfunction

  // Rate and burst of the two regulators in each bank
  function regulator_cfg_t swap_regulator(int unsigned index, bit second);
    regulator_cfg_t entry;
    entry.residence = 400_000;
    if (index == 0) begin
      entry.rate  = second ? 32'h2_0000 : 32'h8000;
      entry.burst = second ? 1500 : 300;
    end else begin
      entry.rate  = RATE_ONE;
      entry.burst = second ? 3000 : 200;
    end
    return entry;
  endfunction

  // Marks above the first window and drops above the second, with limits
  // eight times higher in the second bank
  function program_t swap_program(bit second);
    program_t entry = program_base(0, 6);
    entry.window[0] = sliding(0, 4, second ? 2400 : 300);
    entry.window[1] = sliding(0, 4, second ? 5600 : 700);
    entry.admit[1]  = 2'd1;
    return entry;
  endfunction

  // Regulators, dampers and the meter of one bank, written to the shadow bank
  task write_swap_tables(bit second);
    apb_write("TBL_SELECT", 0, 32'(TBL_REGULATOR));
    for (int r = 0; r < 2; r++) begin
      regulator_cfg_t entry = swap_regulator(r, second);
      apb_write("TBL_INDEX", 0, SWAP_REGULATOR + r);
      apb_write("TBL_DATA", 0, entry.rate);
      apb_write("TBL_DATA", 1, entry.burst);
      apb_write("TBL_DATA", 2, entry.residence);
      apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
    end
    apb_write("TBL_SELECT", 0, 32'(TBL_DAMPER));
    for (int p = 0; p < P; p++) begin
      apb_write("TBL_INDEX", 0, 4 * p + SWAP_DAMPED_CLASS);
      apb_write("TBL_DATA", 0, second ? 1200 : 400);
      apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
      apb_write("TBL_INDEX", 0, DAMPER_LINK_BASE + p);
      apb_write("TBL_DATA", 0, second ? 150 : 10);
      apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
    end
    for (int part = 0; part < 3; part++)
      write_entry(TBL_METER_CFG, 4 * SWAP_METER + part, pack_program(swap_program(second), part));
  endtask

  function int filter_in_bank(cht_tb_frame frame, int unsigned bank);
    return cht_dpi_filter_bank(
        sb.model,
        frame.desc.stream_valid,
        frame.desc.stream,
        frame.desc.ingress_port,
        frame.desc.egress_port,
        frame.desc.pcp,
        frame.desc.length,
        frame.desc.tag_present,
        bank
    );
  endfunction

  function bit swap_shaped(cht_tb_frame frame);
    return frame.desc.stream_valid && frame.desc.stream >= SWAP_SHAPED_FIRST &&
        frame.desc.stream < SWAP_SHAPED_FIRST + SWAP_SHAPED_STREAMS;
  endfunction

  task test_swap_intake();
    int unsigned     rounds = P == 16 ? 16 : 24;
    cht_tb_frame     sent                               [$];
    swap_note_t      swaps                              [$];
    longint unsigned base;
    int unsigned     window_total = 0;
    int unsigned     window_told = 0;
    int unsigned     window_new = 0;
    int unsigned     fixed_told = 0;
    int unsigned     fixed_same = 0;
    int unsigned     unmatched = 0;
    int unsigned     reversals = 0;
    int unsigned     pending_worst = 0;
    int unsigned     shaped_read          [2] = '{0, 0};
    int unsigned     shaped_held          [2] = '{0, 0};
    int unsigned     shaped_later         [2] = '{0, 0};
    int unsigned     class_mismatch = 0;
    int unsigned     first_bank;
    longint          last_old = -1;
    longint          first_new = -1;
    longint          write_shortest = -1;
    longint          write_longest = 0;
    string           name = {"top_swap_intake_", build};

    // First entries active, second entries in the shadow bank
    default_streams();
    for (int i = 0; i < SWAP_STREAMS; i++) stream_cfg[SWAP_FIRST_STREAM+i] = swap_entry(i, 0);
    for (int i = 0; i < SWAP_SHAPED_STREAMS; i++)
      stream_cfg[SWAP_SHAPED_FIRST+i] = swap_shaped_entry(i, 0);
    for (int r = 0; r < 2; r++) regulator_cfg[SWAP_REGULATOR+r] = swap_regulator(r, 0);
    for (int p = 0; p < P; p++) begin
      set_delta(p, SWAP_DAMPED_CLASS, 400);
      set_link_delay(p, 10);
    end
    programs[SWAP_METER]  = swap_program(0);
    programs_with_streams = 1;
    bring_up();
    first_bank = 1 - shadow_bank;
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    for (int i = 0; i < SWAP_STREAMS; i++) write_stream(SWAP_FIRST_STREAM + i, swap_entry(i, 1));
    for (int i = 0; i < SWAP_SHAPED_STREAMS; i++)
      write_stream(SWAP_SHAPED_FIRST + i, swap_shaped_entry(i, 1));
    write_swap_tables(1);

    // Bursts at one descriptor per slot, half of them shaped, with room to
    // drain between them
    base = accepted_count;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int i = 0; i < int'(SWAP_BURST); i++) begin
        frame_spec_t spec = spec_route(
            ROUTE_UNSHAPED, $urandom_range(P - 1), $urandom_range(P - 1)
        );
        cht_tb_frame frame;
        if ($urandom_range(1)) begin
          spec.stream = SWAP_SHAPED_FIRST + $urandom_range(SWAP_SHAPED_STREAMS - 1);
          spec.pcp    = SWAP_PCP[$urandom_range(1)];
          spec.tag    = -1;
        end else begin
          spec.stream = SWAP_FIRST_STREAM + $urandom_range(SWAP_STREAMS - 1);
          spec.pcp    = $urandom_range(6);
          spec.tag    = 0;
        end
        spec.length_min = SWAP_SHORT_SDU + 1;
        spec.length_max = 200;
        spec.gap        = i == 0 ? 2_500 : 0;
        frame           = make_frame(spec);
        sent.push_back(frame);
        queue_frame(frame);
      end
    end

    // One swap inside each burst
    for (int r = 0; r < int'(rounds); r++) begin
      swap_note_t      note;
      int unsigned     rdata;
      int unsigned     status;
      bit              error;
      bit              aborted;
      longint unsigned swapped;
      longint unsigned trigger = base + r * SWAP_BURST + $urandom_range(8, 20);
      while (accepted_count < trigger) @(posedge vif.clk);
      @(posedge vif.pclk);
      note.setup    = cycle;
      note.old_bank = 1 - shadow_bank;
      sb.swap_open(cycle);
      apb_transfer(1, cht_tb_reg("COMMAND", 0), cht_tb_const("COMMAND_SWAP"), rdata, error, aborted,
                   1);
      note.last = cycle;
      sb.swap_close(cycle, !error && !aborted);
      check(!error && !aborted, $sformatf("swap %0d: PSLVERR %0d, aborted %0d", r, error, aborted));
      shadow_bank = 1 - shadow_bank;
      swaps.push_back(note);
      if (write_shortest < 0 || note.last - note.setup < write_shortest)
        write_shortest = note.last - note.setup;
      if (note.last - note.setup > write_longest) write_longest = note.last - note.setup;
      swapped = cycle;
      do begin
        apb_read("STATUS", 0, status);
        check(((status & cht_tb_const("STATUS_ACTIVE_BANK")) != 0) == (shadow_bank == 0), $sformatf(
              "STATUS 0x%08h after swap %0d, shadow bank %0d", status, r, shadow_bank));
        if (cycle - swapped > SWAP_WAIT_CYCLES) begin
          fail($sformatf("swap_pending still set %0d cycles after swap %0d", cycle - swapped, r));
          break;
        end
      end while (swap_pending_now(
          status
      ));
      if (cycle - swapped > pending_worst) pending_worst = cycle - swapped;
    end
    finish_test(200_000);

    // Verdict of every descriptor against the bank of its acceptance. Only
    // the reasons of the filter are verdicts, and a later discard passed it.
    sent.sort with (item.accept_cycle);
    begin
      int next = 0;
      bit seen_new = 0;
      foreach (sent[n]) begin
        cht_tb_frame frame = sent[n];
        int          seen = frame.state == FRAME_DELIVERED ? 0 : int'(frame.reason);
        int          old_verdict;
        int          new_verdict;
        bit          in_write;
        longint      setup;
        if (seen > int'(DROP_CLASS_MAP)) seen = 0;
        while (next < swaps.size() && frame.accept_cycle > swaps[next].last) begin
          next++;
          seen_new = 0;
        end
        check(frame.state == FRAME_DELIVERED || frame.state == FRAME_DISCARDED, $sformatf(
              "handle 0x%04h ends in state %s", frame.handle, frame.state.name()));
        if (next < swaps.size()) begin
          old_verdict = filter_in_bank(frame, swaps[next].old_bank);
          new_verdict = filter_in_bank(frame, 1 - swaps[next].old_bank);
          in_write    = frame.accept_cycle > swaps[next].setup;
          setup       = swaps[next].setup;
        end else begin
          old_verdict = filter_in_bank(frame, 1 - swaps[$].old_bank);
          new_verdict = filter_in_bank(frame, swaps[$].old_bank);
          in_write    = 0;
          setup       = 0;
        end

        // Outside the write one bank is in force
        if (!in_write) begin
          if (old_verdict != new_verdict) fixed_told++;
          else fixed_same++;
          if (seen != old_verdict) unmatched++;
          check(seen == old_verdict, $sformatf(
                "handle 0x%04h accepted in cycle %0d, outside swap write %0d (setup in cycle %0d): reason %0d, bank in force %0d, other bank %0d",
                frame.handle,
                frame.accept_cycle,
                next,
                setup,
                seen,
                old_verdict,
                new_verdict
                ));
          continue;
        end

        // During the write either bank, switching once
        window_total++;
        if (seen != old_verdict && seen != new_verdict) unmatched++;
        check(seen == old_verdict || seen == new_verdict, $sformatf(
              "handle 0x%04h accepted in cycle %0d during swap %0d (cycles %0d to %0d): reason %0d, old bank %0d, new bank %0d",
              frame.handle,
              frame.accept_cycle,
              next,
              swaps[next].setup,
              swaps[next].last,
              seen,
              old_verdict,
              new_verdict
              ));
        if (old_verdict == new_verdict) continue;
        window_told++;
        if (seen == new_verdict) begin
          seen_new = 1;
          window_new++;
          if (first_new < 0 || longint'(frame.accept_cycle) - setup < first_new)
            first_new = longint'(frame.accept_cycle) - setup;
        end else begin
          if (longint'(frame.accept_cycle) - setup > last_old)
            last_old = longint'(frame.accept_cycle) - setup;
        end
        if (seen != new_verdict && seen_new) begin
          reversals++;
          fail($sformatf(
               "handle 0x%04h accepted in cycle %0d during swap %0d has the old verdict after a descriptor with the new one",
               frame.handle,
               frame.accept_cycle,
               next
               ));
        end

        // A shaped frame that passed takes the latency class of the bank
        // that passes it, and the model has checked its eligibility, meter
        // verdict and tag against that bank
        if (swap_shaped(frame) && seen == 0) begin
          int unsigned shown = seen == new_verdict ? 1 : 0;
          int unsigned bank = shown ? 1 - swaps[next].old_bank : swaps[next].old_bank;
          stream_cfg_t entry = swap_shaped_entry(frame.desc.stream - SWAP_SHAPED_FIRST,
                                                 bank != first_bank);
          if (frame.state == FRAME_DISCARDED) begin
            shaped_later[shown]++;
            continue;
          end
          shaped_read[shown]++;
          if (frame.eligibility != frame.desc.proc_time) shaped_held[shown]++;
          if (!frame.route_known || frame.route_latency_class != entry.latency_class) begin
            class_mismatch++;
            fail($sformatf(
                 "handle 0x%04h of stream %0d shows the %s bank, route known %0d with latency class %0d, entry class %0d",
                 frame.handle,
                 frame.desc.stream,
                 shown ? "new" : "old",
                 frame.route_known,
                 frame.route_latency_class,
                 entry.latency_class
                 ));
          end
        end
      end
    end

    $display(
        "MEASURED swaps with intake running: %0d swaps, %0d descriptors, %0d accepted during a COMMAND write (%0d of them with distinct verdicts, %0d of those under the new bank), %0d outside the writes with distinct verdicts and %0d with equal ones, %0d verdicts matching neither bank, %0d reversals, longest swap_pending %0d cycles [make test, %s]",
        swaps.size(), sent.size(), window_total, window_told, window_new, fixed_told, fixed_same,
        unmatched, reversals, pending_worst, name);
    $display(
        "MEASURED swap cycle within the COMMAND write: writes of %0d to %0d cycles from the setup edge, old verdicts up to %0d cycles and new verdicts from %0d cycles after it [make test, %s]",
        write_shortest, write_longest, last_old, first_new, name);
    $display(
        "MEASURED shaped frames taken during a COMMAND write: %0d read under the old bank (%0d held past arrival) and %0d under the new bank (%0d held), %0d and %0d discarded after the filter, %0d with the wrong latency class [make test, %s]",
        shaped_read[0], shaped_held[0], shaped_read[1], shaped_held[1], shaped_later[0], shaped_later[1], class_mismatch, name);
    $display(
        "MEASURED scoreboard on descriptors taken during a COMMAND write: %0d taken, %0d with the bank shown by their own verdict, %0d from intake order, %0d taken as passing before their filter result, %0d with equal fates in both banks, %0d metered, %0d shaped reads under the old bank and %0d under the new, %0d released, %0d discarded after the filter [make test, %s]",
        sb.window_count(WINDOW_TAKEN), sb.window_count(WINDOW_SHOWN),
        sb.window_count(WINDOW_ORDERED), sb.window_count(WINDOW_ASSUMED),
        sb.window_count(WINDOW_SAME), sb.window_count(WINDOW_METERED),
        sb.window_count(WINDOW_READ_OLD), sb.window_count(WINDOW_READ_NEW),
        sb.window_count(WINDOW_RELEASED), sb.window_count(WINDOW_LATER_DISCARD), name);
    check(window_told != 0,
          "no descriptor with distinct verdicts was accepted during a swap write");
    check(fixed_told > sent.size() / 2, $sformatf(
          "only %0d of %0d descriptors have distinct verdicts in the two banks",
          fixed_told,
          sent.size()
          ));
    check(shaped_read[0] != 0 && shaped_read[1] != 0, $sformatf(
          "shaped frames read from a COMMAND write: %0d under the old bank, %0d under the new",
          shaped_read[0],
          shaped_read[1]
          ));
    check(shaped_held[0] != 0 && shaped_held[1] != 0,
          "no shaped frame of a COMMAND write was held past its arrival under one of the banks");
    check(sb.window_count(WINDOW_READ_OLD) == shaped_read[0] &&
              sb.window_count(WINDOW_READ_NEW) == shaped_read[1],
          "the scoreboard placed the shaped frames of the COMMAND writes in other banks");
    check(sb.window_count(WINDOW_RELEASED) == shaped_read[0] + shaped_read[1], $sformatf(
          "%0d releases matched for %0d shaped frames read from the COMMAND writes",
          sb.window_count(WINDOW_RELEASED),
          shaped_read[0] + shaped_read[1]
          ));
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "occupancy_meet": test_occupancy_meet();
      "swap_intake":    test_swap_intake();
      default:          super.run_test();
    endcase
  endtask

endclass
