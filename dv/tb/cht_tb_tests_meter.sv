// =============================================================================
// cht_tb_tests_meter.sv : top-level profile meter tests
// =============================================================================

import "DPI-C" function chandle cht_dpi_meter_create();
import "DPI-C" function void cht_dpi_meter_destroy(chandle meter);
import "DPI-C" function void cht_dpi_meter_config(
  chandle meter,
  bit frames,
  int unsigned granule_shift,
  bit hold
);
import "DPI-C" function void cht_dpi_meter_window(
  chandle meter,
  int unsigned window,
  bit enable,
  int unsigned near_offset,
  int unsigned far_offset,
  bit jumping,
  int unsigned period_shift,
  longint unsigned threshold
);
import "DPI-C" function void cht_dpi_meter_admit(
  chandle meter,
  int unsigned index,
  int unsigned verdict
);
import "DPI-C" function int unsigned cht_dpi_meter_check(
  chandle meter,
  longint time_value,
  int unsigned length,
  output longint unsigned count0,
  output longint unsigned count1,
  output longint unsigned count2,
  output longint unsigned count3,
  output longint granule,
  output int unsigned next_key
);

class cht_tb_tests_meter extends cht_tb_tests_regulator;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  localparam longint SUM_MOD = 64'd1 << SUM_W;
  localparam longint SUM_MASK = SUM_MOD - 1;

  // ===========================================================================
  // Meter programs
  // ===========================================================================

  typedef struct {
    longint unsigned threshold;
    int unsigned     near_offset;
    int unsigned     far_offset;
    bit              enable;
    bit              jumping;
    int unsigned     period;
  } window_t;

  typedef struct {
    bit          frames;
    bit          hold;
    int unsigned shift;
    int unsigned hold_limit;
    bit [1:0]    admit[16];
    window_t     window[4];
  } program_t;

  program_t programs[int unsigned];
  int unsigned stream_meter[int unsigned];

  function program_t program_base(bit frames, int unsigned shift);
    program_t entry;
    entry.frames     = frames;
    entry.hold       = 0;
    entry.shift      = shift;
    entry.hold_limit = 0;
    for (int x = 0; x < 16; x++) entry.admit[x] = x == 0 ? 2'd0 : 2'd2;
    for (int w = 0; w < 4; w++) entry.window[w] = '{0, 0, 0, 0, 0, 0};
    return entry;
  endfunction

  function window_t sliding(int unsigned a, int unsigned b, longint unsigned threshold);
    return '{threshold, a, b, 1, 0, 0};
  endfunction

  function program_t program_leaky(bit frames, int unsigned shift, int unsigned m,
                                   longint unsigned depth);
    program_t entry = program_base(frames, shift);
    entry.window[0] = sliding(0, 1 << m, depth);
    return entry;
  endfunction

  function program_t program_jumping(bit frames, int unsigned shift, int unsigned j,
                                     longint unsigned limit);
    program_t entry = program_base(frames, shift);
    entry.window[0] = '{limit, 0, 0, 1, 1, j};
    return entry;
  endfunction

  // Nested windows, mark above the shortest and drop above any longer one
  function program_t program_srts(bit frames, int unsigned shift, longint unsigned unit);
    program_t entry = program_base(frames, shift);
    entry.window[0] = sliding(0, 2, 2 * unit);
    entry.window[1] = sliding(0, 8, 5 * unit);
    entry.window[2] = sliding(0, 16, 8 * unit);
    entry.window[3] = sliding(0, 32, 12 * unit);
    entry.admit[1]  = 2'd1;
    return entry;
  endfunction

  function logic [127:0] pack_program(program_t entry, int unsigned part);
    logic [127:0] data = '0;
    if (part == 0) begin
      data[0]    = entry.frames;
      data[1]    = entry.hold;
      data[6:2]  = 5'(entry.shift);
      data[36:7] = 30'(entry.hold_limit);
      for (int x = 0; x < 16; x++) data[64+2*x+:2] = entry.admit[x];
    end else if (part < 3) begin
      for (int half = 0; half < 2; half++) begin
        window_t w = entry.window[2*(part-1)+half];
        data[64*half+:44]   = w.threshold[43:0];
        data[64*half+44+:6] = 6'(w.near_offset);
        data[64*half+50+:6] = 6'(w.far_offset);
        data[64*half+56]    = w.enable;
        data[64*half+57]    = w.jumping;
        data[64*half+58+:3] = 3'(w.period);
      end
    end
    return data;
  endfunction

  // ===========================================================================
  // Table window
  // ===========================================================================

  task write_entry(table_e table_id, int unsigned index, logic [127:0] data);
    apb_write("TBL_SELECT", 0, int'(table_id));
    apb_write("TBL_INDEX", 0, index);
    for (int word = 0; word < 4; word++) apb_write("TBL_DATA", word, data[32*word+:32]);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
  endtask

  task read_entry(table_e table_id, int unsigned index, output logic [127:0] data);
    int unsigned word_data;
    apb_write("TBL_SELECT", 0, int'(table_id));
    apb_write("TBL_INDEX", 0, index);
    apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_READ"));
    for (int word = 0; word < 4; word++) begin
      apb_read("TBL_DATA", word, word_data);
      data[32*word+:32] = word_data;
    end
  endtask

  // Streams get their meters and the meters their programs in the shadow
  // bank, which one swap makes active
  task commit_meters();
    int unsigned data;
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_meter[stream]) begin
      stream_cfg_t entry = stream_cfg[stream];
      apb_write("TBL_INDEX", 0, stream);
      for (int word = 0; word < 2; word++)
      apb_write("TBL_DATA", word, cht_tb_stream_word(
                word,
                entry.enable,
                entry.pcp_check,
                entry.pcp,
                entry.max_sdu,
                1,
                stream_meter[stream],
                0,
                0,
                entry.shaped,
                entry.latency_class,
                0,
                entry.share
                ));
      apb_write("TBL_COMMAND", 0, cht_tb_const("TBL_COMMAND_WRITE"));
    end
    foreach (programs[meter])
      for (int part = 0; part < 3; part++)
        write_entry(TBL_METER_CFG, 4 * meter + part, pack_program(programs[meter], part));
    foreach (programs[meter]) begin
      logic [127:0] data_read;
      for (int part = 0; part < 4; part++) begin
        read_entry(TBL_METER_CFG, 4 * meter + part, data_read);
        check(data_read == pack_program(programs[meter], part), $sformatf(
              "meter %0d index %0d reads %h, written %h",
              meter,
              4 * meter + part,
              data_read,
              pack_program(
                  programs[meter], part
              )
              ));
      end
      break;
    end
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
    shadow_bank = 1 - shadow_bank;
    apb_read("STATUS", 0, data);
  endtask

  // ===========================================================================
  // Admitted-frame ledger and ring recount
  // ===========================================================================
  // Frames of a metered stream that neither the filter nor the meter drops
  // were admitted by the meter. They are kept per meter in acceptance order,
  // and their evaluation granule follows from the order alone.

  typedef struct {
    int unsigned handle;
    time_t       t5;
    int unsigned length;
  } metered_t;

  metered_t    ledger[int unsigned]        [$];

  time_t       hold_deadline[int unsigned];
  int unsigned expiries_checked;

  function void note_descriptor(cht_desc_t desc);
    hold_deadline.delete(desc.handle);
    if (!desc.stream_valid || !stream_meter.exists(desc.stream)) return;
    ledger[stream_meter[desc.stream]].push_back('{desc.handle, desc.proc_time, desc.length});
    if (programs[stream_meter[desc.stream]].hold)
      hold_deadline[desc.handle] = desc.proc_time + programs[stream_meter[desc.stream]].hold_limit;
  endfunction

  // Admitted amount per evaluation granule, from frames with a known fate
  function bit recount_ready(int unsigned meter, ref longint unsigned amount[longint],
                             output longint unsigned sum, output longint last_e,
                             input longint reference);
    program_t entry = programs[meter];
    int unsigned k = entry.shift;
    longint e;
    bit started = 0;
    sum = 0;
    last_e = 0;
    amount.delete();
    foreach (ledger[meter][i]) begin
      metered_t item = ledger[meter][i];
      longint   t_wide = reference + longint'($signed(32'(item.t5 - 32'(reference))));
      longint   g = t_wide >>> k;
      if (!fate_known(item.handle)) return 0;
      e = started && g < last_e ? last_e : g;
      started = 1;
      last_e = e;
      if (admitted_by_meter(item.handle)) begin
        longint unsigned c = entry.frames ? 1 : item.length;
        if (amount.exists(e)) amount[e] += c;
        else amount[e] = c;
        sum = (sum + c) & SUM_MASK;
      end
    end
    return 1;
  endfunction

  int unsigned fates[int unsigned];  // handle: 1 read, 2 meter drop, 3 other discard

  function bit fate_known(int unsigned handle);
    return fates.exists(handle);
  endfunction

  function bit admitted_by_meter(int unsigned handle);
    return fates[handle] != 2;
  endfunction

  // Reads every index of a quiet meter's ring and compares each slot with
  // the recount, across the sum wrap
  task check_ring(int unsigned meter);
    longint unsigned amount                                               [longint];
    longint unsigned sum;
    longint          last_e;
    longint          reference = longint'(vif.local_time) + (64'd1 << 32);

    check(recount_ready(meter, amount, sum, last_e, reference), $sformatf(
          "meter %0d has frames in flight at its ring read", meter));
    // G is not compared, because sweeper visits move it unseen from the ports
    compare_ring(meter, amount, sum, last_e, 0);
  endtask

  // State word and every slot of one ring against admitted amounts per
  // evaluation granule. With check_granule set, G must be last_e.
  task compare_ring(int unsigned meter, ref longint unsigned amount[longint],
                    input longint unsigned sum, input longint last_e, input bit check_granule);
    logic        [127:0] state;
    logic        [127:0] data;
    longint              e;
    int unsigned         k = programs[meter].shift;
    longint              mask = (64'd1 << (32 - k)) - 1;

    read_entry(TBL_METER_RING, 32 * meter + 16, state);
    check(state[43:0] == sum[43:0], $sformatf(
          "meter %0d running sum %0d, recount %0d", meter, state[43:0], sum));
    if (check_granule)
      check(longint'(state[75:44]) == (last_e & mask), $sformatf(
            "meter %0d last granule %0d, recount %0d", meter, state[75:44], last_e & mask));
    for (int p = 0; p < 16; p++) begin
      read_entry(TBL_METER_RING, 32 * meter + p, data);
      e = longint'(data[119:88]);
      e = last_e + ((e - last_e) & mask);
      for (int half = 0; half < 2; half++) begin
        int              j = 2 * p + half;
        int unsigned     i = int'(((e - 1 - j) % 32 + 32) % 32) + 1;
        longint unsigned wanted = sum;
        foreach (amount[granule])
        if (granule > e - i && granule <= e) wanted = (wanted - amount[granule]) & SUM_MASK;
        check(data[44*half+:44] == wanted[43:0], $sformatf(
              "meter %0d slot %0d reads %0d at e %0d, recount %0d",
              meter,
              j,
              data[44*half+:44],
              e,
              wanted
              ));
      end
    end
    ring_checks++;
  endtask

  int unsigned ring_checks;

  // ===========================================================================
  // Shaper-queue trace
  // ===========================================================================
  // A traced queue is the only source of its egress port, so the n-th read
  // request of that port belongs to the n-th release of the queue. Cycles
  // count like the testbench's own cycle counter, and at PRESCALE 1 local
  // time advances by one tick per cycle.

  typedef struct {
    time_t           key;
    time_t           now;
    longint unsigned cycle;
  } release_note_t;

  typedef struct {
    int unsigned   handle;
    int unsigned   stream;
    time_t         t5;
    time_t         accepted;
    int unsigned   length;
    time_t         eligibility;
    bit            read;
    bit            expired;
    release_note_t left;
    // Fate from the model's meter, for frames of a hold-mode meter
    bit            predicted;
    bit            expect_read;
    time_t         expect_key;
    int unsigned   holds;
  } traced_t;

  bit              tracing;
  bit              trace_timed;
  int unsigned     traced_sq;
  int unsigned     traced_port;
  longint unsigned trace_cycle;
  time_t           trace_time;
  traced_t         traced                     [$];
  int unsigned     traced_index[int unsigned];
  release_note_t   traced_releases            [$];
  int unsigned     traced_reads               [$];

  function void trace_queue(int unsigned egress, int unsigned ingress, int unsigned latency_class);
    tracing     = 1;
    trace_timed = 0;
    traced_sq   = shaper_queue(egress, ingress, latency_class);
    traced_port = egress;
  endfunction

  // First cycle in which local time has reached t
  function longint cycle_reaching(time_t t);
    return longint'(trace_cycle) + longint'($signed(32'(t - trace_time)));
  endfunction

  function time_t model_eligibility(int unsigned handle);
    int    known;
    time_t value = cht_dpi_eligibility(sb.model, handle, known);
    check(known != 0, $sformatf("model has no eligibility for handle 0x%04h", handle));
    return value;
  endfunction

  function int traced_position(int unsigned handle);
    return traced_index.exists(handle) ? int'(traced_index[handle]) : -1;
  endfunction

  function void trace_clock();
    int position;
    if (!tracing || vif.rst_n !== 1'b1) return;

    if (!trace_timed) begin
      trace_timed = 1;
      trace_cycle = cycle + 1;
      trace_time  = vif.local_time;
    end

    if (vif.release_valid && vif.release_ready && 32'(vif.release_entry.sq) == traced_sq) begin
      check(longint'(cycle + 1) == cycle_reaching(vif.local_time), $sformatf(
            "local time %0d in cycle %0d, not one tick per cycle", vif.local_time, cycle + 1));
      traced_releases.push_back('{vif.release_entry.head.key, vif.local_time, cycle + 1});
    end

    if (vif.desc_valid && vif.desc_ready && vif.desc.stream_valid && stream_is_shaped(
            vif.desc.stream
        ) && shaper_queue(
            vif.desc.egress_port, vif.desc.ingress_port, stream_latency_class(vif.desc.stream)
        ) == traced_sq) begin
      traced_t item;
      check(!traced_index.exists(vif.desc.handle), $sformatf(
            "handle 0x%04h used twice in shaper queue %0d", vif.desc.handle, traced_sq));
      item.handle                   = vif.desc.handle;
      item.stream                   = vif.desc.stream;
      item.t5                       = vif.desc.proc_time;
      item.accepted                 = vif.local_time;
      item.length                   = vif.desc.length;
      traced_index[vif.desc.handle] = traced.size();
      traced.push_back(item);
    end

    if (vif.rdreq_valid && vif.rdreq_ready && 32'(vif.rdreq.port) == traced_port) begin
      int unsigned handle = vif.rdreq.handle;
      position = traced_position(handle);
      check(position >= 0, $sformatf(
            "port %0d read handle 0x%04h, which is not in shaper queue %0d",
            traced_port,
            handle,
            traced_sq
            ));
      check(traced_releases.size() != 0, $sformatf(
            "handle 0x%04h read before any release of shaper queue %0d", handle, traced_sq));
      check(!traced[position].read, $sformatf("handle 0x%04h read twice", handle));
      traced[position].read        = 1;
      traced[position].left        = traced_releases.pop_front();
      traced[position].eligibility = model_eligibility(handle);
      traced_reads.push_back(position);
    end

    if (vif.discard_valid && vif.discard_ready) begin
      position = traced_position(vif.discard.handle);
      if (position >= 0) begin
        traced[position].expired     = vif.discard.reason == DROP_HEAD_EXPIRY;
        traced[position].eligibility = model_eligibility(vif.discard.handle);
      end
    end
  endfunction

  // Every frame of the queue has one fate, and the read ones left in
  // acceptance order
  function void check_trace_order();
    int last = -1;
    check(traced.size() != 0, $sformatf("no frame entered shaper queue %0d", traced_sq));
    check(
        traced_releases.size() == 0, $sformatf(
        "%0d releases of shaper queue %0d without a read request", traced_releases.size(), traced_sq
        ));
    foreach (traced_reads[i]) begin
      if (int'(traced_reads[i]) <= last)
        fail($sformatf(
             "handle 0x%04h read after handle 0x%04h, which entered the queue later",
             traced[traced_reads[i]].handle,
             traced[last].handle
             ));
      tb_checks++;
      last = traced_reads[i];
    end
    foreach (traced[i]) begin
      int unsigned fate = fates.exists(traced[i].handle) ? fates[traced[i].handle] : 0;
      check(fate != 0 && traced[i].read == (fate == 1), $sformatf(
            "handle 0x%04h read %0d, fate %0d", traced[i].handle, traced[i].read, fate));
    end
  endfunction

  // ===========================================================================
  // Hold-mode expectations
  // ===========================================================================

  function chandle meter_sandbox(int unsigned meter);
    program_t entry = programs[meter];
    chandle   sandbox = cht_dpi_meter_create();
    cht_dpi_meter_config(sandbox, entry.frames, entry.shift, entry.hold);
    for (int w = 0; w < 4; w++)
    cht_dpi_meter_window(sandbox, w, entry.window[w].enable, entry.window[w].near_offset,
                         entry.window[w].far_offset, entry.window[w].jumping,
                         entry.window[w].period, entry.window[w].threshold);
    for (int x = 0; x < 16; x++) cht_dpi_meter_admit(sandbox, x, entry.admit[x]);
    return sandbox;
  endfunction

  // Fate of every head of a hold-mode meter whose checks all come from the
  // traced queue, from the model's meter in queue order. A head is checked
  // at its eligibility and at each next_key while that key is before its
  // deadline, and leaves with the first key that passes. A head whose key
  // reaches its deadline first expires with that key. A key less than one
  // look-ahead past the deadline is checked only when its routing comes
  // before the deadline, so the tests keep every key out of that window.
  function void predict_hold_fates(int unsigned meter, longint reference);
    chandle          sandbox = meter_sandbox(meter);
    longint unsigned count                          [4];
    longint          granule;
    int unsigned     next_key;
    foreach (traced[n]) begin
      time_t key;
      time_t deadline;
      if (!stream_meter.exists(traced[n].stream) || stream_meter[traced[n].stream] != meter)
        continue;
      check(traced[n].read || traced[n].expired || fates.exists(traced[n].handle), $sformatf(
            "handle 0x%04h has no fate at the prediction", traced[n].handle));
      key                   = traced[n].eligibility;
      deadline              = traced[n].t5 + programs[meter].hold_limit;
      traced[n].predicted   = 1;
      traced[n].expect_read = 0;
      traced[n].holds       = 0;
      forever begin
        longint      wide;
        int unsigned verdict;
        if (time_reached(key, deadline)) break;
        wide = reference + longint'($signed(32'(key - 32'(reference))));
        verdict = cht_dpi_meter_check(
            sandbox,
            wide,
            traced[n].length,
            count[0],
            count[1],
            count[2],
            count[3],
            granule,
            next_key
        );
        // A pass within a look-ahead of the deadline can be popped after
        // local time has reached it, and the head then expires with its
        // length kept in the sum. Either outcome is taken there.
        if (verdict != 2) begin
          traced[n].expect_read = !(traced[n].expired && !time_before(
              key + LOOKAHEAD_TICKS, deadline
          ));
          break;
        end
        traced[n].holds++;
        key = next_key;
      end
      traced[n].expect_key = key;
    end
    cht_dpi_meter_destroy(sandbox);
  endfunction

  // Observed fates and release keys against the prediction
  function void check_hold_fates();
    foreach (traced[n]) begin
      if (!traced[n].predicted) continue;
      if (traced[n].expect_read)
        check(traced[n].read && traced[n].left.key == traced[n].expect_key, $sformatf(
              "held handle 0x%04h (eligible %0d) read %0d with key %0d, model passes it at key %0d after %0d holds",
              traced[n].handle,
              traced[n].eligibility,
              traced[n].read,
              traced[n].left.key,
              traced[n].expect_key,
              traced[n].holds
              ));
      else
        check(traced[n].expired, $sformatf(
              "held handle 0x%04h (eligible %0d, deadline %0d) read %0d with key %0d, model expires it after %0d holds",
              traced[n].handle,
              traced[n].eligibility,
              traced[n].t5 + programs[stream_meter[traced[n].stream]].hold_limit,
              traced[n].read,
              traced[n].left.key,
              traced[n].holds
              ));
    end
  endfunction

  // Evaluation granule of every released frame of a meter, from its release
  // key in release order. A check dated before G counts in granule G.
  function void recount_released(int unsigned meter, longint reference,
                                 ref longint unsigned amount[longint], output longint unsigned sum,
                                 output longint last_e);
    int unsigned k = programs[meter].shift;
    bit          started = 0;
    amount.delete();
    sum    = 0;
    last_e = 0;
    foreach (traced_reads[n]) begin
      traced_t         item = traced[traced_reads[n]];
      longint          wide = reference + longint'($signed(32'(item.left.key - 32'(reference))));
      longint          e = wide >>> k;
      longint unsigned c = programs[meter].frames ? 1 : item.length;
      if (!stream_meter.exists(item.stream) || stream_meter[item.stream] != meter) continue;
      if (started && e < last_e) e = last_e;
      started = 1;
      last_e  = e;
      if (amount.exists(e)) amount[e] += c;
      else amount[e] = c;
      sum = (sum + c) & SUM_MASK;
    end
  endfunction

  // Release deadline of a frame with check = 0 behind held heads (5.5.1).
  // The chain starts after the last frame released ahead of it, whose
  // release cycle bounds the update that made its successor the head. A
  // frame that entered an empty queue was updated before lookahead reached
  // its key, because keys lie 1,000 ticks past acceptance.
  function longint queue_mate_bound(int unsigned position, output int unsigned held_ahead);
    int     first = 0;
    longint head_update;
    longint own_key;
    for (int j = int'(position) - 1; j >= 0; j--)
    if (traced[j].read) begin
      first = j + 1;
      break;
    end
    head_update = cycle_reaching(traced[first].eligibility) - LOOKAHEAD_TICKS;
    if (first > 0 && longint'(traced[first-1].left.cycle) > head_update)
      head_update = traced[first-1].left.cycle;
    held_ahead = position - first;
    for (int j = first; j < int'(position); j++) begin
      longint reached = cycle_reaching(traced[j].expect_key) - LOOKAHEAD_TICKS;
      check(traced[j].predicted && !traced[j].expect_read, $sformatf(
            "handle 0x%04h ahead of handle 0x%04h neither left nor expired in the model",
            traced[j].handle,
            traced[position].handle
            ));
      head_update = (head_update + 2 > reached + 8 ? head_update + 2 : reached + 8) +
          64 * longint'(traced[j].holds) + 9;
    end
    own_key = cycle_reaching(traced[position].eligibility) + 1;
    return head_update + 10 > own_key ? head_update + 10 : own_key;
  endfunction

  localparam int unsigned LOOKAHEAD_TICKS = 64;

  // ===========================================================================
  // Hooks on the ports
  // ===========================================================================

  function void on_clock();
    trace_clock();
    if (vif.desc_valid && vif.desc_ready) begin
      fates.delete(vif.desc.handle);
      note_descriptor(vif.desc);
    end
    if (vif.rdreq_valid && vif.rdreq_ready) begin
      fates[vif.rdreq.handle] = 1;
      if (swap_cycle != 0 && cycle > swap_cycle + 200 && hold_deadline.exists(vif.rdreq.handle))
        reads_after_swap++;
    end
    if (vif.discard_valid && vif.discard_ready) begin
      fates[vif.discard.handle] = vif.discard.reason == DROP_METER ? 2 : 3;
      if (vif.discard.reason == DROP_HEAD_EXPIRY) begin
        check(hold_deadline.exists(vif.discard.handle), $sformatf(
              "head expiry of handle 0x%04h, which had no hold-mode meter", vif.discard.handle));
        // A head whose key has reached its deadline is discarded once the
        // key is due, up to one look-ahead before the deadline. The
        // scoreboard decides which of the two applies.
        check($signed(vif.local_time - hold_deadline[vif.discard.handle]) >= -int'(LOOKAHEAD_TICKS),
              $sformatf(
              "handle 0x%04h expired at time %0d, more than one look-ahead before its deadline %0d",
              vif.discard.handle,
              vif.local_time,
              hold_deadline[vif.discard.handle]
              ));
        expiries_checked++;
      end
    end
    super.on_clock();
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Programs on the sixteen shaped streams, traffic above them, verdicts
  // from the model and rings recounted while their streams pause
  task test_meter_programs(string kind);
    int unsigned drops_before;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    for (int s = 0; s < SHAPED_STREAMS; s++) begin
      int unsigned meter = (s * 37 + 5) % cfg.meters;
      bit          frames = s % 2;
      int unsigned shift = 4 + s % 4;
      stream_meter[s] = meter;
      case (kind)
        "leaky":   programs[meter] = program_leaky(frames, shift, 3, frames ? 3 : 2500);
        "jumping": programs[meter] = program_jumping(frames, shift, 3, frames ? 3 : 2500);
        default:   programs[meter] = program_srts(frames, shift, frames ? 1 : 900);
      endcase
    end
    commit_meters();

    for (int round = 0; round < 4; round++) begin
      int unsigned quiet = $urandom_range(0, SHAPED_STREAMS - 1);
      for (int n = 0; n < 600; n++) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), $urandom_range(P - 1));
        if (spec.stream == quiet) spec.stream = (quiet + 1) % SHAPED_STREAMS;
        spec.length_max = 600;
        spec.tag        = 0;
        spec.gap        = $urandom_range(0, 6);
        queue_frame(make_frame(spec));
      end
      // The quiet stream's ring is read while the others run
      wait_cycles(2000);
      check_ring(stream_meter[quiet]);
      drain(400_000);
    end
    foreach (stream_meter[s]) check_ring(stream_meter[s]);
    $display("meter programs %s: %0d meter drops, %0d rings recounted", kind,
             reason_count[DROP_METER], ring_checks);
    check(reason_count[DROP_METER] > 0, "no frame was dropped by a meter");
    check(accepted_count > reason_count[DROP_METER] + 100, "meters dropped nearly everything");
    finish_test(400_000);
  endtask

  // Line-rate 64-byte traffic with a meter on every shaped stream, programs
  // that every conforming frame passes
  task test_meter_throughput();
    real             interval;
    longint unsigned start;
    longint unsigned enqueues;
    longint unsigned window;
    longint unsigned lag_worst = 0;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    for (int s = 0; s < SHAPED_STREAMS; s++) begin
      stream_meter[s] = s;
      programs[s]     = program_srts(s % 2, 6, s % 2 ? 64'd1 << 20 : 64'd1 << 30);
    end
    commit_meters();
    interval = real'(MIN_FRAME + WIRE_OVERHEAD) * real'(cht_tb_mac::BYTE_COST) /
               real'(cfg.line_rate_mbps) / real'(P);
    start = cycle + 200;
    for (int r = 0; r < 1000; r++) begin
      int unsigned order[$];
      for (int p = 0; p < P; p++) order.push_back(p);
      order.shuffle();
      foreach (order[k]) begin
        frame_spec_t spec = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), order[k]);
        cht_tb_frame frame;
        spec.length_max    = MIN_FRAME;
        spec.tag           = 0;
        spec.expect_reason = 0;
        frame              = make_frame(spec);
        frame.not_before   = start + longint'(real'(r * P + k) * interval);
        queue_frame(frame);
      end
    end
    enqueues = accepted_count;
    while (send_queue.size() != 0) begin
      @(posedge vif.clk);
      if (presenting != null && cycle > presenting.not_before &&
          cycle - presenting.not_before > lag_worst)
        lag_worst = cycle - presenting.not_before;
    end
    window   = cycle - start;
    enqueues = accepted_count - enqueues;
    drain(400_000);
    $display(
        "MEASURED 64-byte line rate with meters on every shaped stream, %0d ports: %0d descriptors in %0d cycles (%.3f per cycle offered %.3f), largest lag %0d cycles, %0d discards [make test, top_meter_throughput_%s]",
        P, enqueues, window, real'(enqueues) / real'(window), 1.0 / interval, lag_worst,
        discarded_count, build);
    check(discarded_count == 0, $sformatf(
          "%0d conforming frames dropped at line rate", discarded_count));
    check(lag_worst < 64, $sformatf(
          "descriptor intake fell %0d cycles behind the line rate", lag_worst));
    finish_test(400_000);
  endtask

  longint unsigned swap_cycle;
  int unsigned     reads_after_swap;

  // One hold-mode stream alone in its shaper queue at several times its
  // profile: held heads wait at their queue head, later frames never pass
  // them, and heads that reach their deadline are discarded. The wrap
  // variant runs across the wrap of local time, and the swap variant makes
  // every check drop halfway through.
  task test_meter_hold(string variant);
    int unsigned meter = 7;
    int unsigned stream = 3;
    int unsigned ingress = 1;
    int unsigned egress = 2;
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    if (variant == "wrap") load_time(32'hFFFF_FFFF - 4000);
    stream_meter[stream]       = meter;
    programs[meter]            = program_leaky(1, 6, 2, 2);
    programs[meter].hold       = 1;
    programs[meter].hold_limit = 1500;
    commit_meters();
    for (int n = 0; n < 300; n++) begin
      frame_spec_t spec;
      if (variant == "swap" && n == 150) begin
        while (send_queue.size() != 0) @(posedge vif.clk);
        programs[meter].window[0].threshold = 0;
        commit_meters();
        swap_cycle = cycle;
      end
      spec              = spec_default(ingress, egress);
      spec.stream_valid = 1;
      spec.stream       = stream;
      spec.length_max   = 200;
      spec.tag          = 0;
      spec.gap          = $urandom_range(0, 40);
      queue_frame(make_frame(spec));
    end
    drain(400_000);
    $display(
        "meter hold: %0d read, %0d head expiries (%0d checked against their deadline), %0d releases",
        read_count, reason_count[DROP_HEAD_EXPIRY], expiries_checked, release_count);
    check(expiries_checked == reason_count[DROP_HEAD_EXPIRY], "head expiries missed by the check");
    check(reason_count[DROP_HEAD_EXPIRY] > 0, "no held head reached its deadline");
    // The profile passes two frames per 256 ticks, at most about 47 in the
    // run and 23 before the swap, and a head that reaches the front after
    // its deadline expires, so ten releases show that hold mode passes
    // frames at all
    check(read_count >= 10, $sformatf("hold mode released only %0d frames", read_count));
    if (variant == "wrap")
      check(vif.local_time < 32'h8000_0000, "local time did not wrap during the test");
    if (variant == "swap")
      check(reads_after_swap == 0, $sformatf(
            "%0d held frames left more than 200 cycles after a swap to a program that drops all",
            reads_after_swap
            ));
    finish_test(400_000);
  endtask

  // Seven frames of one hold-mode frame meter, 3 frames per 32 granules, all
  // keyed in granule 62 and alone in their shaper queue. F4 is held to
  // granule 94, so F5 to F7 are checked with keys dated before G.
  task test_meter_dated_before();
    int unsigned     meter = 11;
    int unsigned     stream = 3;
    int unsigned     ingress = 1;
    int unsigned     egress = 2;
    int unsigned     k = 7;
    int unsigned     window = 32;
    int unsigned     limit = 3;
    time_t           first = 62 << k;
    longint unsigned amount          [longint];
    longint unsigned sum;
    longint          last_e;
    longint          reference;
    longint          low;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    stream_meter[stream]       = meter;
    programs[meter]            = program_leaky(1, k, 5, limit);
    programs[meter].hold       = 1;
    programs[meter].hold_limit = 12000;
    commit_meters();

    // The time load restarts the meter before its first check. Intake stays
    // closed while the regulator stage refills its times, one stream per
    // cycle, so the keys lie that much further ahead.
    load_time(first - 1200 - cfg.streams);
    trace_queue(egress, ingress, stream_latency_class(stream));
    for (int n = 0; n < 7; n++) begin
      cht_tb_frame frame = shaped_frame(stream, ingress, egress, 64 + 16 * n);
      frame.fixed_times     = 1;
      frame.fixed_proc_time = first + 8 * n;
      frame.fixed_rx_time   = frame.fixed_proc_time - 40;
      frame.expect_reason   = 0;
      frame.gap             = 2;
      queue_frame(frame);
    end
    drain(400_000);
    check_trace_order();
    check(traced.size() == 7 && traced_reads.size() == 7, $sformatf(
          "%0d of 7 frames entered the queue, %0d read", traced.size(), traced_reads.size()));
    check(time_before(traced[6].accepted, first - LOOKAHEAD_TICKS), $sformatf(
          "F7 accepted at %0d, when F1 could already be picked", traced[6].accepted));

    // Release keys against the model's meter
    reference = longint'(vif.local_time) + (64'd1 << 32);
    foreach (traced[n])
      check((traced[n].eligibility >> k) == 62, $sformatf(
            "F%0d eligible at %0d, outside granule 62", n + 1, traced[n].eligibility));
    predict_hold_fates(meter, reference);
    foreach (traced[n])
      check(traced[n].expect_read && !time_reached(
            traced[n].expect_key + LOOKAHEAD_TICKS, traced[n].t5 + programs[meter].hold_limit),
            $sformatf("model lets F%0d come within a look-ahead of its deadline", n + 1));
    check((traced[3].expect_key >> k) == 94 && traced[3].holds == 32, $sformatf(
          "model holds F4 %0d times to key %0d, granule 94 expected",
          traced[3].holds,
          traced[3].expect_key
          ));
    foreach (traced[n])
      $display(
          "F%0d handle 0x%04h eligible %0d: released with key %0d at %0d, model %0d after %0d holds",
          n + 1,
          traced[n].handle,
          traced[n].eligibility,
          traced[n].left.key,
          traced[n].left.now,
          traced[n].expect_key,
          traced[n].holds
      );
    check_hold_fates();

    // No window of the meter holds more than its limit
    recount_released(meter, reference, amount, sum, last_e);
    check(sum == 7, $sformatf("recount finds %0d admitted frames", sum));
    low = last_e;
    foreach (amount[granule]) if (granule < low) low = granule;
    for (longint end_granule = low; end_granule <= last_e + window; end_granule++) begin
      longint unsigned in_window = 0;
      foreach (amount[granule])
      if (granule > end_granule - window && granule <= end_granule) in_window += amount[granule];
      check(in_window <= limit, $sformatf(
            "%0d frames of meter %0d in the %0d granules up to granule %0d",
            in_window,
            meter,
            window,
            end_granule
            ));
    end
    foreach (amount[granule])
      $display(
          "recount: granule %0d holds %0d frames",
          granule & ((64'd1 << (32 - k)) - 1),
          amount[granule]
      );

    compare_ring(meter, amount, sum, last_e, 1);
    finish_test(400_000);
  endtask

  // A hold-mode stream at ten times its profile shares its shaper queue with
  // two conforming streams, one of them policed by a drop-mode meter. Every
  // queue-mate is read in queue order, leaves with its own key and meets the
  // release bound of a frame behind held heads.
  task test_meter_hold_shared();
    int unsigned     ingress = 1;
    int unsigned     egress = 2;
    int unsigned     held_stream = 3;
    int unsigned     mates                                        [2] = '{7, 11};
    int unsigned     held_meter = 13;
    int unsigned     mate_meter = 14;
    int unsigned     k = 8;
    int unsigned     profile = 4;
    int unsigned     hold_limit = 1500;
    int unsigned     mate_period = 1024;
    int unsigned     lead = 1000;
    longint unsigned start;
    time_t           offset;
    longint          reference;
    int              worst_delay = 0;
    longint          least_margin = 64'sh7FFF_FFFF_FFFF_FFFF;
    longint          least_margin_held = 64'sh7FFF_FFFF_FFFF_FFFF;
    int unsigned     most_held_ahead = 0;
    int unsigned     mate_reads = 0;
    int unsigned     mates_delayed = 0;
    int unsigned     held_reads = 0;
    int unsigned     held_expired = 0;

    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_TRANSPARENT);
    apb_expect("PRESCALE", 0, 1);
    stream_meter[held_stream]       = held_meter;
    programs[held_meter]            = program_leaky(1, k, 5, profile);
    programs[held_meter].hold       = 1;
    programs[held_meter].hold_limit = hold_limit;
    stream_meter[mates[0]]          = mate_meter;
    programs[mate_meter]            = program_leaky(1, k, 5, 3 * profile);

    // The swap to the meters' bank must keep the unmetered queue-mate
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    write_stream(mates[1], stream_cfg[mates[1]]);
    commit_meters();
    foreach (mates[m])
      check(stream_latency_class(mates[m]) == stream_latency_class(held_stream),
            "queue-mates are in another latency class");
    trace_queue(egress, ingress, stream_latency_class(held_stream));

    // Ten times the profile of 4 frames per 32 granules. Each t5 is moved so
    // that no granule start lies less than a look-ahead after its deadline.
    start  = cycle + 200;
    offset = vif.local_time - time_t'(cycle);
    for (int n = 0; n < 240; n++) begin
      cht_tb_frame     frame = shaped_frame(held_stream, ingress, egress, $urandom_range(80, 64));
      longint unsigned when = start + longint'(n) * (32 << k) / (10 * profile);
      time_t           t5 = time_t'(when) + offset + lead;
      while (((t5 + hold_limit) & ((1 << k) - 1)) == 0 ||
             ((t5 + hold_limit) & ((1 << k) - 1)) > (1 << k) - LOOKAHEAD_TICKS)
      t5++;
      frame.fixed_times     = 1;
      frame.fixed_proc_time = t5;
      frame.fixed_rx_time   = t5 - 40;
      schedule_frame(when, frame);
    end
    for (int n = 0; n < 48; n++)
      foreach (mates[m]) begin
        cht_tb_frame frame = shaped_frame(mates[m], ingress, egress, $urandom_range(96, 64));
        frame.proc_lead     = lead;
        frame.expect_reason = 0;
        schedule_frame(start + 100 + m * mate_period / 2 + n * mate_period + $urandom_range(60),
                       frame);
      end
    queue_schedule();
    drain(400_000);
    check_trace_order();

    // Held heads against the model's meter
    reference = longint'(vif.local_time) + (64'd1 << 32);
    predict_hold_fates(held_meter, reference);
    check_hold_fates();

    // Queue-mates leave with their own key, no later than the bound
    foreach (traced[n]) begin
      int          delay;
      longint      bound;
      longint      margin;
      int unsigned held_ahead;
      if (traced[n].stream == held_stream) begin
        if (traced[n].read) held_reads++;
        if (traced[n].expired) held_expired++;
        continue;
      end
      check(traced[n].read, $sformatf("queue-mate handle 0x%04h not read", traced[n].handle));
      check(traced[n].left.key == traced[n].eligibility, $sformatf(
            "queue-mate handle 0x%04h released with key %0d, eligible at %0d",
            traced[n].handle,
            traced[n].left.key,
            traced[n].eligibility
            ));
      delay  = int'(traced[n].left.now - traced[n].eligibility);
      bound  = queue_mate_bound(n, held_ahead);
      margin = bound - longint'(traced[n].left.cycle);
      mate_reads++;
      if (delay > worst_delay) worst_delay = delay;
      if (delay > 1) mates_delayed++;
      if (margin < least_margin) least_margin = margin;
      if (held_ahead > 0 && margin < least_margin_held) least_margin_held = margin;
      if (held_ahead > most_held_ahead) most_held_ahead = held_ahead;
      check(longint'(traced[n].left.cycle) <= bound, $sformatf(
            "queue-mate handle 0x%04h (stream %0d, key %0d) released in cycle %0d, bound %0d",
            traced[n].handle,
            traced[n].stream,
            traced[n].eligibility,
            traced[n].left.cycle,
            bound
            ));
    end
    $display(
        "MEASURED queue-mates of a held stream: %0d released, %0d later than 1 tick after their key, worst delay %0d ticks, up to %0d expired heads ahead, least margin to the bound %0d cycles (%0d behind expired heads) [make test, top_meter_hold_shared_%s]",
        mate_reads, mates_delayed, worst_delay, most_held_ahead, least_margin, least_margin_held,
        build);
    $display("held stream: %0d read, %0d expired (%0d checked against their deadline)", held_reads,
             held_expired, expiries_checked);
    check(mate_reads == 96, $sformatf("%0d of 96 queue-mate frames read", mate_reads));
    check(mates_delayed > 0, "no queue-mate waited behind a held head");
    check(held_expired > 0, "no held head reached its deadline");
    check(held_reads > 0, "the held stream released nothing");
    check(expiries_checked == reason_count[DROP_HEAD_EXPIRY], "head expiries missed by the check");
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Swaps of rates, deltas and meter thresholds under traffic
  // ===========================================================================
  // Each round writes new regulator rates and bursts, damper deltas and link
  // delays, meter thresholds and buffer thresholds into the shadow bank and
  // swaps while frames wait in regulated and damped shaper queues. A disabled
  // descriptor held at the filter by a stalled discard port keeps a few
  // descriptors of the old bank inside the pipeline across the swap. Every
  // eligibility the model predicted before the swap, for those descriptors
  // and for every frame then waiting, must come back in the frame's tag.

  localparam int SWAP_ROUNDS = 4;
  localparam int SWAP_BLOCKERS = 16;
  localparam int SWAP_STABLE_CYCLES = 400;
  localparam int SWAP_CLEAR_CYCLES = 200_000;
  localparam int SWAP_RELEASE_CYCLES = 2_000;
  localparam int SWAP_METERED_UNSHAPED = 4;  // streams 16 to 19, drop programs
  localparam int unsigned SWAP_POISON = 32'h0BAD_0000;

  regulator_cfg_t  round_regulator[SWAP_ROUNDS+1][SHAPED_STREAMS];
  int unsigned     round_damper   [SWAP_ROUNDS+1][DAMPER_LINK_BASE+MAX_PORTS];
  longint unsigned round_threshold[SWAP_ROUNDS+1];
  int unsigned     round_class_min[SWAP_ROUNDS+1];
  int unsigned     round_alpha    [SWAP_ROUNDS+1];

  typedef struct {
    cht_tb_frame frame;
    int unsigned predicted;
    int unsigned round;
    bit          in_filter;
  } kept_t;

  kept_t kept[$];

  function int unsigned rate_regulator(int unsigned stream);
    return (stream * 37) % cfg.streams;
  endfunction

  function bit rate_metered(int unsigned stream);
    return stream < SHAPED_STREAMS ? stream % 4 == 1 :
        stream < SHAPED_STREAMS + SWAP_METERED_UNSHAPED;
  endfunction

  // Shaped streams only mark, so no meter drop reaches the regulator
  function program_t rate_program(int unsigned round, bit drop);
    program_t entry = program_base(0, 8);
    longint unsigned threshold = drop ? round_threshold[round] / 2 : round_threshold[round];
    entry.window[0] = sliding(0, 32, threshold);
    entry.window[1] = sliding(0, 8, threshold / 2);
    for (int x = 1; x < 16; x++) entry.admit[x] = drop && x[0] ? 2'd2 : 2'd1;
    return entry;
  endfunction

  function void rate_config(int unsigned round);
    int unsigned rates_large[5] = '{32'h4000, 32'h8000, RATE_ONE, 32'h2_0000, 32'h4_0000};
    int unsigned rates_small[5] = '{32'h8000, RATE_ONE, 32'h2_0000, 32'h4_0000, 32'h8_0000};
    for (int s = 0; s < SHAPED_STREAMS; s++)
      round_regulator[round][s] = '{
          P == 16 ? rates_large[(s+round)%5] : rates_small[(s+round)%5],
          $urandom_range(8000, 1600),
          $urandom_range(400_000, 50_000)
      };
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) round_damper[round][4*p+l] = $urandom_range(30_000, 2_000);
      round_damper[round][DAMPER_LINK_BASE+p] = $urandom_range(100);
    end
    round_threshold[round] = (P == 16 ? 1500 : 500) * (1 + (round * 3) % 4);
    round_class_min[round] = round % 2 ? 2 : 8;
    round_alpha[round]     = round % 2 ? 32'hEEEE_EEEE : 32'h1111_1111 * (round / 2);
  endfunction

  task write_rate_bank(int unsigned round);
    for (int c = 0; c < NUM_TC; c++) apb_write("CLASS_MIN", c, round_class_min[round]);
    apb_write("ALPHA", 0, round_alpha[round]);
    regulator_cfg.delete();
    damper_cfg.delete();
    for (int s = 0; s < SHAPED_STREAMS; s++)
      regulator_cfg[rate_regulator(s)] = round_regulator[round][s];
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) set_delta(p, l, round_damper[round][4*p+l]);
      set_link_delay(p, round_damper[round][DAMPER_LINK_BASE+p]);
    end
    commit_tables();
    foreach (stream_cfg[s])
    if (stream_cfg[s].meter_valid)
      for (int part = 0; part < 3; part++)
        write_entry(TBL_METER_CFG, 4 * s + part, pack_program(
                    rate_program(round, s >= SHAPED_STREAMS), part));
  endtask

  // The old bank must still hold the previous round after refused rewrites
  task check_old_bank(int unsigned round, int unsigned pick);
    int unsigned    data[4];
    logic   [127:0] entry;
    int unsigned    stream = (4 * pick + 1) % SHAPED_STREAMS;
    int unsigned    port = pick % P;
    int unsigned    latency_class = pick % 4;
    table_read(TBL_REGULATOR, rate_regulator(stream), data);
    check(
        data[0] == round_regulator[round][stream].rate &&
          data[1] == round_regulator[round][stream].burst &&
          data[2] == round_regulator[round][stream].residence && data[3] == 0,
        $sformatf(
        "old bank regulator %0d reads %0h %0h %0h %0h, round %0d wrote %0h %0h %0h",
        rate_regulator(stream),
        data[0],
        data[1],
        data[2],
        data[3],
        round,
        round_regulator[round][stream].rate,
        round_regulator[round][stream].burst,
        round_regulator[round][stream].residence
        ));
    table_read(TBL_DAMPER, 4 * port + latency_class, data);
    check(data[0] == round_damper[round][4*port+latency_class], $sformatf(
          "old bank delta of port %0d class %0d reads %0d, round %0d wrote %0d",
          port,
          latency_class,
          data[0],
          round,
          round_damper[round][4*port+latency_class]
          ));
    table_read(TBL_DAMPER, DAMPER_LINK_BASE + port, data);
    check(data[0] == round_damper[round][DAMPER_LINK_BASE+port], $sformatf(
          "old bank link delay of port %0d reads %0d, round %0d wrote %0d",
          port,
          data[0],
          round,
          round_damper[round][DAMPER_LINK_BASE+port]
          ));
    read_entry(TBL_METER_CFG, 4 * stream + 1, entry);
    check(entry == pack_program(rate_program(round, 0), 1), $sformatf(
          "old bank meter %0d windows read %h, round %0d wrote %h",
          stream,
          entry,
          round,
          pack_program(rate_program(round, 0), 1)
          ));
    apb_read("CLASS_MIN", 0, data[0]);
    apb_read("ALPHA", 0, data[1]);
    check(data[0] == round_class_min[round] && data[1] == round_alpha[round], $sformatf(
          "old bank CLASS_MIN[0] %0d ALPHA 0x%08h, round %0d wrote %0d 0x%08h",
          data[0],
          data[1],
          round,
          round_class_min[round],
          round_alpha[round]
          ));
  endtask

  // Every access to the old bank is refused while the swap is pending
  task refuse_old_bank();
    int unsigned write_command = cht_tb_const("TBL_COMMAND_WRITE");
    int unsigned read_command = cht_tb_const("TBL_COMMAND_READ");
    apb_write("TBL_SELECT", 0, 32'(TBL_REGULATOR));
    apb_write("TBL_INDEX", 0, rate_regulator(1));
    for (int word = 0; word < 4; word++) apb_write("TBL_DATA", word, SWAP_POISON + word);
    apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), write_command,
                "regulator table write while the swap is pending");
    apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), read_command,
                "regulator table read while the swap is pending");
    apb_write("TBL_SELECT", 0, 32'(TBL_DAMPER));
    for (int port = 0; port < 2; port++) begin
      apb_write("TBL_INDEX", 0, port == 0 ? 0 : DAMPER_LINK_BASE);
      apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), write_command,
                  "damper table write while the swap is pending");
    end
    apb_write("TBL_SELECT", 0, 32'(TBL_METER_CFG));
    apb_write("TBL_INDEX", 0, 4 * 1 + 1);
    apb_refused(1, cht_tb_reg("TBL_COMMAND", 0), write_command,
                "meter configuration write while the swap is pending");
    apb_refused(1, cht_tb_reg("CLASS_MIN", 0), 1, "CLASS_MIN write while the swap is pending");
    apb_refused(1, cht_tb_reg("ALPHA", 0), 32'h7777_7777, "ALPHA write while the swap is pending");
    apb_refused(0, cht_tb_reg("PORT_MIN", 0), 0, "PORT_MIN read while the swap is pending");
    apb_refused(1, cht_tb_reg("COMMAND", 0), cht_tb_const("COMMAND_SWAP"),
                "second swap while the swap is pending");

    for (int word = 0; word < 4; word++) apb_write("TBL_DATA", word, 0);

    // A table without banks is still served
    apb_write("TBL_SELECT", 0, 32'(TBL_REG_STATE));
    apb_write("TBL_INDEX", 0, 0);
    apb_write("TBL_COMMAND", 0, read_command);
  endtask

  function void queue_rate_traffic(int unsigned count, int unsigned mean_gap);
    for (int i = 0; i < count; i++) begin
      int unsigned pick = $urandom_range(99);
      route_e      route = pick < 70 ? ROUTE_SHAPED : pick < 85 ? ROUTE_UNSHAPED : ROUTE_BEST_EFFORT;
      frame_spec_t spec = spec_route(route, $urandom_range(P - 1), $urandom_range(P - 1));
      cht_tb_frame frame;
      if (route == ROUTE_UNSHAPED) spec.stream = SHAPED_STREAMS + $urandom_range(UNSHAPED_STREAMS / 2);
      spec.gap = $urandom_range(2 * mean_gap);
      if (route == ROUTE_SHAPED) spec.proc_lead = $urandom_range(200);
      frame = make_frame(spec);
      made.push_back(frame);
      queue_frame(frame);
    end
  endfunction

  // Disabled descriptors, one before every two shaped ones, fill the discard
  // path while discards are stalled. Once it is full the filter takes no
  // lookup, so the last two descriptors taken wait in its intake buffer and
  // read every banked table after the swap. The shaped ones are metered,
  // damped or both.
  task hold_pipeline(output cht_tb_frame held[$], output cht_tb_frame stuck[$]);
    longint unsigned accepted_before;
    frame_spec_t     spec;
    cht_tb_frame     inserted        [$];
    cht_tb_frame     last            [2];
    int unsigned     held_streams    [6] = '{9, 1, 0, 5, 3, 13};
    driver_enable = 0;
    while (presenting != null) @(posedge vif.clk);
    pbuf.discard_stall_percent = 100;
    for (int i = 0; i < 3 * SWAP_BLOCKERS; i++) begin
      cht_tb_frame frame;
      if (i % 3 == 0) begin
        spec               = spec_route(ROUTE_BEST_EFFORT, 0, 0);
        spec.stream_valid  = 1;
        spec.stream        = STREAM_DISABLED;
        spec.expect_reason = DROP_STREAM;
        spec.length_max    = 256;
        frame              = make_frame(spec);
      end else begin
        spec           = spec_route(ROUTE_SHAPED, $urandom_range(P - 1), $urandom_range(P - 1));
        spec.stream    = held_streams[held.size()%6];
        spec.proc_lead = $urandom_range(200);
        frame          = make_frame(spec);
        made.push_back(frame);
        held.push_back(frame);
      end
      inserted.push_back(frame);
    end
    for (int i = inserted.size() - 1; i >= 0; i--) send_queue.push_front(inserted[i]);
    driver_enable = 1;
    do begin
      accepted_before = accepted_count;
      wait_cycles(SWAP_STABLE_CYCLES);
    end while (accepted_count != accepted_before);

    // The inserted descriptors are taken in order
    foreach (inserted[i]) begin
      if (inserted[i].state == FRAME_QUEUED) break;
      last[0] = last[1];
      last[1] = inserted[i];
    end
    foreach (last[i])
    if (last[i] != null && is_held(last[i], held)) stuck.push_back(last[i]);
  endtask

  function bit is_held(cht_tb_frame frame, const ref cht_tb_frame held[$]);
    foreach (held[i]) if (held[i] == frame) return 1;
    return 0;
  endfunction

  // Eligibility of every shaped frame past intake that is due later than the
  // swap can take effect, as the model predicts it under the old bank
  function int unsigned note_waiting(int unsigned round, const ref cht_tb_frame stuck[$]);
    int unsigned count = 0;
    foreach (live[handle]) begin
      cht_tb_frame frame = live[handle];
      int unsigned predicted;
      if (frame.state != FRAME_ACCEPTED || !frame.route_known || !frame.route_shaped) continue;
      predicted = sb.eligibility(handle);
      if ($signed(predicted - vif.local_time) <= 64 && !is_held(frame, stuck)) continue;
      kept.push_back('{frame, predicted, round, is_held(frame, stuck)});
      count++;
    end
    return count;
  endfunction

  task test_swap_rates();
    longint unsigned swapped_at;
    longint unsigned release_cycle;
    longint unsigned pending_cycles;
    int unsigned     status;
    int unsigned     irq;
    int unsigned     waiting;
    int unsigned     held_old;
    int unsigned     held_old_total = 0;
    int unsigned     checked = 0;
    int unsigned     round_checked[SWAP_ROUNDS+1];
    int unsigned     stuck_total = 0;
    int unsigned     filter_checked = 0;
    cht_tb_frame     held[$];
    cht_tb_frame     stuck[$];

    // Shaped streams regulated, every third one damped, eight streams metered
    default_streams();
    for (int round = 0; round <= SWAP_ROUNDS; round++) rate_config(round);
    for (int s = 0; s < SHAPED_STREAMS; s++) begin
      stream_cfg[s].regulator_valid = 1;
      stream_cfg[s].regulator       = rate_regulator(s);
      stream_cfg[s].damp            = s % 3 == 0;
    end
    foreach (stream_cfg[s])
    if (rate_metered(s)) begin
      stream_cfg[s].meter_valid = 1;
      stream_cfg[s].meter       = s;
    end
    for (int s = 0; s < SHAPED_STREAMS; s++)
      regulator_cfg[rate_regulator(s)] = round_regulator[0][s];
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < 4; l++) set_delta(p, l, round_damper[0][4*p+l]);
      set_link_delay(p, round_damper[0][DAMPER_LINK_BASE+p]);
    end
    bring_up();
    for (int p = 0; p < P; p++) set_edit_mode(p, EDIT_INSERT);
    pbuf.latency_min  = 2;
    pbuf.latency_max  = 24;
    mac.stall_percent = 2;

    // Round 0 fills the other bank completely before any traffic
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    foreach (stream_cfg[index]) write_stream(index, stream_cfg[index]);
    write_rate_bank(0);
    swap_banks(pending_cycles);
    apb_write("IRQ_STATUS", 0, IRQ_SWAP_DONE);

    for (int round = 1; round <= SWAP_ROUNDS; round++) begin
      queue_rate_traffic(P == 16 ? 2000 : 320, gap_for_load(400, 50));
      wait_cycles(10_000);
      write_rate_bank(round);

      held.delete();
      stuck.delete();
      hold_pipeline(held, stuck);
      check(stuck.size() != 0, $sformatf(
            "round %0d: no shaped descriptor waits in the filter at the swap", round));
      stuck_total += stuck.size();
      waiting = note_waiting(round, stuck);
      check(waiting > stuck.size(), $sformatf(
            "round %0d: no shaped frame waits in a shaper queue at the swap", round));

      apb_write("COMMAND", 0, cht_tb_const("COMMAND_SWAP"));
      shadow_bank = 1 - shadow_bank;
      swapped_at  = cycle;
      apb_read("STATUS", 0, status);
      check(swap_pending_now(status) &&
                ((status & cht_tb_const("STATUS_ACTIVE_BANK")) != 0) == (shadow_bank == 0),
            $sformatf("round %0d: STATUS 0x%08h right after the swap", round, status));
      refuse_old_bank();
      wait_cycles(2000);
      apb_read("STATUS", 0, status);
      check(swap_pending_now(status), $sformatf(
            "round %0d: STATUS 0x%08h while old-bank descriptors are held", round, status));
      apb_read("IRQ_STATUS", 0, irq);
      check((irq & IRQ_SWAP_DONE) == 0, "SWAP_DONE set while the swap is pending");

      // Release the pipeline and wait for the old bank
      held_old = 0;
      foreach (held[i]) if (held[i].state != FRAME_QUEUED) held_old++;
      held_old_total += held_old;
      pbuf.discard_stall_percent = 0;
      release_cycle              = cycle;
      forever begin
        longint unsigned executed = cycle;
        apb_read("STATUS", 0, status);
        if (!swap_pending_now(status)) begin
          // Descriptors of the new bank queue right behind the stalled ones,
          // and the swap ends within 6 cycles of the first one's admission
          check(executed - release_cycle < SWAP_RELEASE_CYCLES, $sformatf(
                "round %0d: swap_pending cleared %0d cycles after the pipeline was released",
                round,
                executed - release_cycle
                ));
          break;
        end
        if (cycle - swapped_at > SWAP_CLEAR_CYCLES)
          fail($sformatf("round %0d: swap_pending still set %0d cycles after the swap", round,
                         cycle - swapped_at));
        wait_cycles(32);
      end
      apb_read("IRQ_STATUS", 0, irq);
      check((irq & IRQ_SWAP_DONE) != 0, "SWAP_DONE not set when swap_pending cleared");
      apb_write("IRQ_STATUS", 0, IRQ_SWAP_DONE);
      $display(
          "round %0d: %0d frames waiting at the swap (%0d in the filter), %0d of %0d shaped descriptors of the stall taken before it, swap_pending for %0d cycles, %0d after the release",
          round, waiting, stuck.size(), held_old, held.size(), cycle - swapped_at,
          cycle - release_cycle);
      check_old_bank(round - 1, round);
    end
    finish_test(3_000_000);

    // Waiting frames and held descriptors kept their old-bank eligibility
    for (int round = 0; round <= SWAP_ROUNDS; round++) round_checked[round] = 0;
    foreach (kept[i]) begin
      cht_tb_frame frame = kept[i].frame;
      if (frame.state != FRAME_DELIVERED || !frame.tag_seen) continue;
      check(frame.tag_t1 == kept[i].predicted, $sformatf(
            "handle 0x%04h waiting at swap %0d: tag gives t1 = %0d, old-bank eligibility %0d",
            frame.handle,
            kept[i].round,
            frame.tag_t1,
            kept[i].predicted
            ));
      round_checked[kept[i].round]++;
      checked++;
      if (kept[i].in_filter) filter_checked++;
    end
    for (int round = 1; round <= SWAP_ROUNDS; round++)
      check(round_checked[round] != 0, $sformatf(
            "round %0d: no frame waiting at the swap reached the MAC", round));
    check(filter_checked != 0, "no descriptor that waited in the filter across a swap was sent");
    check(held_old_total < SWAP_ROUNDS * 2 * SWAP_BLOCKERS,
          "every shaped descriptor of the stalls was taken before its swap");
    check(reason_count[DROP_METER] != 0, "no meter drop on the metered unshaped streams");
    $display(
        "swap rates: %0d frames that waited across a swap kept their eligibility, %0d of them taken from the filter intake (%0d waited there)",
        checked, filter_checked, stuck_total);
    report_regulation();
  endtask

  task run_test();
    case (test_name)
      "meter_leaky":        test_meter_programs("leaky");
      "meter_jumping":      test_meter_programs("jumping");
      "meter_srts":         test_meter_programs("srts");
      "meter_throughput":   test_meter_throughput();
      "meter_hold":         test_meter_hold("plain");
      "meter_hold_wrap":    test_meter_hold("wrap");
      "meter_hold_swap":    test_meter_hold("swap");
      "meter_dated_before": test_meter_dated_before();
      "meter_hold_shared":  test_meter_hold_shared();
      "swap_rates":         test_swap_rates();
      default:              super.run_test();
    endcase
  endtask

endclass
