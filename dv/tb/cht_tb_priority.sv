// =============================================================================
// cht_tb_priority.sv : strict-priority check of every dequeue
// =============================================================================

import "DPI-C" function int unsigned cht_dpi_swap_total(chandle model);
import "DPI-C" function int cht_dpi_bank_shaper(
  chandle model,
  int unsigned swap,
  int unsigned port,
  int unsigned traffic_class,
  output int unsigned algorithm,
  output int unsigned idle_slope,
  output int unsigned hi_credit,
  output int unsigned lo_credit
);
import "DPI-C" function int cht_dpi_bank_timing(
  chandle model,
  int unsigned swap,
  int unsigned port,
  output int unsigned lead,
  output int unsigned ns_per_byte
);
import "DPI-C" function int cht_dpi_gate_verdict(
  chandle model,
  int unsigned port,
  int unsigned traffic_class,
  longint unsigned s_view,
  longint unsigned slack,
  real free_high,
  int unsigned wire_low,
  int unsigned wire_high
);

import cht_pkg::*;

class cht_tb_priority;

  localparam int MAX_TQ = MAX_PORTS * NUM_TC;
  localparam int RING = 16;
  localparam int ALGORITHM_CBS = 1;
  localparam int ALGORITHM_DRR = 2;

  // A register write may reach selection up to this many cycles after its
  // APB transfer ends, and the gate view is placed within this many ns
  localparam int SETTLE_CYCLES = 4;
  localparam longint unsigned GATE_SLACK_NS = 32;

  typedef enum int {
    ANSWER_NO,
    ANSWER_YES,
    ANSWER_MAYBE
  } answer_e;

  typedef enum int {
    CAUSE_QUEUE,
    CAUSE_GATE,
    CAUSE_CREDIT,
    CAUSE_BANK
  } cause_e;

  virtual cht_tb_if vif;
  chandle           model;
  int               P;
  string            dut_path;
  bit               enabled;
  string            waiver;
  string            nothing_reason;

  int unsigned      command_address;
  int unsigned      command_swap;
  int unsigned      mode_address    [MAX_PORTS];
  int unsigned      holdover_address[MAX_PORTS];
  int unsigned      holdover_reset;

  // ===========================================================================
  // Cycle history
  // ===========================================================================

  longint unsigned  cycle;
  longint unsigned  time_ring       [     RING];
  longint unsigned  sync_ring       [     RING];
  int unsigned      local_ring      [     RING];

  // ===========================================================================
  // Outstanding bytes, steps of synchronized time and rebases
  // ===========================================================================
  // Each frame in flight on a channel holds the upper bound of its charge E
  // and the bytes that the editor has certainly reported, so the sum of what
  // remains bounds O(p, ch) from above

  typedef struct {
    int unsigned charge;
    int unsigned counted;
    bit          ended;
  } flight_t;

  flight_t         flight          [MAX_PORTS] [CHANNELS][   $];
  int unsigned     beat_ring       [MAX_PORTS] [CHANNELS][RING];
  bit              last_ring       [MAX_PORTS] [CHANNELS][RING];
  longint unsigned owed_ring       [MAX_PORTS] [CHANNELS][RING];
  bit              valid_ring      [     RING];
  bit              accept_ring     [     RING];

  bit              resync;
  bit              rebase_found;
  longint unsigned rebase_cycle;
  bit              invalid_seen;
  longint unsigned invalid_cycle;
  longint unsigned sync_peak;
  bit              stepped_back;
  longint unsigned rebases;
  longint unsigned skipped_by_step;

  // ===========================================================================
  // Transmission queues as appended and dequeued
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    int unsigned     length;
    bit              tag_present;
  } entry_t;

  entry_t          queue           [   MAX_TQ] [$];
  bit              dequeued        [   MAX_TQ];
  longint unsigned dequeue_cycle   [   MAX_TQ];
  int unsigned     charge_low      [   MAX_TQ];
  int unsigned     charge_high     [   MAX_TQ];
  longint unsigned appends;

  bit              valid_before;
  bit              accepted_before;
  longint unsigned request_start;

  // ===========================================================================
  // Banks by swap number, and the cycles in which each swap may land
  // ===========================================================================

  longint unsigned swap_start      [        $];
  longint unsigned swap_end        [        $];
  bit              swap_open;
  longint unsigned swap_open_start;
  bit              banks_lost;
  int unsigned     bank_algorithm  [        $];
  int unsigned     bank_slope      [        $];
  int unsigned     bank_hi         [        $];
  int unsigned     bank_lo         [        $];
  int unsigned     lead_most       [MAX_PORTS];
  int unsigned     rate_most       [MAX_PORTS];

  // ===========================================================================
  // Edit modes, as masks of transparent (bit 0), insert and strip
  // ===========================================================================

  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    bit              open;
    bit              maybe;
    int unsigned     mode;
  } mode_change_t;

  int unsigned     mode_settled  [MAX_PORTS];
  mode_change_t    mode_changes  [MAX_PORTS] [   $];

  // ===========================================================================
  // Credit bounds of CBS classes, in 2^-16 bytes
  // ===========================================================================

  bit              tracked       [   MAX_TQ];
  int unsigned     tracked_count;
  longint          credit_low    [   MAX_TQ] [RING];
  longint          credit_high   [   MAX_TQ] [RING];
  longint unsigned credit_cycle;

  // Inputs of credit updates that wait for a swap's bank to be known
  longint unsigned wait_cycle    [        $];
  bit              wait_advanced [        $];
  answer_e         wait_backlog  [        $];
  bit              wait_charge   [        $];

  // ===========================================================================
  // Upper bounds of the projections Xe(p) and Xa(p), in ns
  // ===========================================================================
  // Xe counts the express frames and Xa every frame, and Xa also advances
  // with s while hold_request is high (interface specification, section
  // 13.4). Until a port sends a preemptable frame or is held, the two are
  // equal and the bounds follow the single projection of section 10.4.

  real             express_free_high[MAX_PORTS];
  real             all_free_high    [MAX_PORTS];
  bit              channels_apart   [MAX_PORTS];
  bit              held_before      [MAX_PORTS];
  int unsigned     holdover_most    [MAX_PORTS];

  // PORT_HOLDOVER as last written, in force from holdover_after on unless a
  // write is open
  int unsigned     holdover_last    [MAX_PORTS];
  int unsigned     holdover_written [MAX_PORTS];
  bit              holdover_open    [MAX_PORTS];
  longint unsigned holdover_after   [MAX_PORTS];

  // Last rise and fall of hold_request as sampled, with synchronized time
  // and its sum of steps at the rise
  longint unsigned rise_cycle       [MAX_PORTS];
  longint unsigned fall_cycle       [MAX_PORTS];
  longint unsigned rise_sync        [MAX_PORTS];
  longint          rise_shift       [MAX_PORTS];

  // ===========================================================================
  // Counts
  // ===========================================================================

  longint unsigned dequeues;
  longint unsigned judged;
  longint unsigned judged_busy;
  longint unsigned judged_waited;
  longint unsigned skipped;
  longint unsigned unopposed;
  longint unsigned skipped_by    [        4];
  longint unsigned settled_bounds;

  function new(virtual cht_tb_if vif, chandle model, int P, int unsigned command_address,
               int unsigned command_swap, int unsigned mode_address[MAX_PORTS],
               int unsigned holdover_address[MAX_PORTS], int unsigned holdover_reset);
    this.vif              = vif;
    this.model            = model;
    this.P                = P;
    this.command_address  = command_address;
    this.command_swap     = command_swap;
    this.mode_address     = mode_address;
    this.holdover_address = holdover_address;
    this.holdover_reset   = holdover_reset;
    dut_path             = "tb_cht_tm.u_dut";
    enabled              = 1;
    waiver               = "";
    nothing_reason       = "";
    clear_state();
  endfunction

  function void waive(string reason);
    enabled = 0;
    waiver  = reason;
  endfunction

  // A test whose every frame leaves from its port's highest class gives the
  // check nothing to judge, which it then states instead of failing
  function void expect_nothing(string reason);
    nothing_reason = reason;
  endfunction

  // Core reset: every queue, register and table back to its reset value
  function void clear_state();
    for (int q = 0; q < MAX_TQ; q++) begin
      queue[q].delete();
      dequeued[q] = 0;
      tracked[q]  = 0;
      for (int r = 0; r < RING; r++) begin
        credit_low[q][r]  = 0;
        credit_high[q][r] = 0;
      end
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      mode_settled[p] = 1;
      mode_changes[p].delete();
      express_free_high[p] = 0.0;
      all_free_high[p]     = 0.0;
      channels_apart[p]    = 0;
      held_before[p]       = 0;
      holdover_most[p]     = holdover_reset;
      holdover_last[p]     = holdover_reset;
      holdover_written[p]  = holdover_reset;
      holdover_open[p]     = 0;
      holdover_after[p]    = 0;
      rise_cycle[p]        = 0;
      fall_cycle[p]        = 0;
      rise_sync[p]         = 0;
      rise_shift[p]        = 0;
      lead_most[p]         = 0;
      rate_most[p]         = 0;
    end
    swap_start.delete();
    swap_end.delete();
    bank_algorithm.delete();
    bank_slope.delete();
    bank_hi.delete();
    bank_lo.delete();
    wait_cycle.delete();
    wait_advanced.delete();
    wait_backlog.delete();
    wait_charge.delete();
    swap_open       = 0;
    banks_lost      = 0;
    valid_before    = 0;
    accepted_before = 0;
    credit_cycle    = 0;
    tracked_count   = 0;
    if (cht_tb_txq_probe_pkg::append_notes.exists(dut_path))
      cht_tb_txq_probe_pkg::append_notes[dut_path].delete();
    load_bank(0);
    clear_flight();
  endfunction

  // The unit leaves reset in resync and rebases every projection
  function void clear_flight();
    for (int p = 0; p < MAX_PORTS; p++)
    for (int ch = 0; ch < CHANNELS; ch++) begin
      flight[p][ch].delete();
      for (int r = 0; r < RING; r++) begin
        beat_ring[p][ch][r] = 0;
        last_ring[p][ch][r] = 0;
        owed_ring[p][ch][r] = 0;
      end
    end
    for (int r = 0; r < RING; r++) begin
      valid_ring[r]  = 1;
      accept_ring[r] = 0;
    end
    resync       = 1;
    rebase_found = 0;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  function void load_bank(int unsigned swap);
    for (int q = 0; q < MAX_TQ; q++) begin
      int unsigned algorithm = 0;
      int unsigned slope = 0;
      int unsigned hi = 0;
      int unsigned lo = 0;
      if (q < P * NUM_TC)
        void'(cht_dpi_bank_shaper(model, swap, q / NUM_TC, q % NUM_TC, algorithm, slope, hi, lo));
      bank_algorithm.push_back(algorithm);
      bank_slope.push_back(slope);
      bank_hi.push_back(hi);
      bank_lo.push_back(lo);

      // A class that turns CBS starts from the C = 0 it held before
      if (algorithm == ALGORITHM_CBS && !tracked[q]) begin
        tracked[q] = 1;
        tracked_count++;
        for (int r = 0; r < RING; r++) begin
          credit_low[q][r]  = 0;
          credit_high[q][r] = 0;
        end
      end
    end
    for (int p = 0; p < P; p++) begin
      int unsigned lead = 0;
      int unsigned rate = 0;
      void'(cht_dpi_bank_timing(model, swap, p, lead, rate));
      if (lead > lead_most[p]) lead_most[p] = lead;
      if (rate > rate_most[p]) rate_most[p] = rate;
    end
  endfunction

  // Swap numbers whose bank may be active in cycle k, -1 when unknown
  function void banks_at(longint unsigned k, output int first, output int last);
    int done = 0;
    while (done < swap_end.size() && swap_end[done] < k) done++;
    first = done;
    last  = done;
    if (done < swap_start.size() && swap_start[done] <= k) last = done + 1;
    if (swap_open && done == swap_end.size() && k >= swap_open_start) last = -1;
    if (banks_lost) last = -1;
  endfunction

  function int unsigned algorithm_of(int swap, int unsigned q);
    int unsigned value = bank_algorithm[swap*MAX_TQ+q];
    return value == 3 ? 0 : value;
  endfunction

  // ===========================================================================
  // APB writes that change selection
  // ===========================================================================

  function int unsigned mode_bit(int unsigned value);
    return value == EDIT_INSERT ? 2 : value == EDIT_STRIP ? 4 : 1;
  endfunction

  function void apb_begin(int unsigned address, int unsigned data, logic [3:0] strobe,
                          longint unsigned now_cycle);
    if (address == command_address && (data & command_swap) != 0 && strobe[0]) begin
      swap_open       = 1;
      swap_open_start = now_cycle - 1;
    end
    for (int p = 0; p < P; p++)
    if (address == mode_address[p] && strobe[0])
      mode_changes[p].push_back('{now_cycle - 1, 0, 1, 0, data & 3});

    // Outside a hold that has lasted it, a larger holdover only delays the
    // express start time, so the largest value ever written bounds it. A
    // partial write may leave any value.
    for (int p = 0; p < P; p++)
    if (address == holdover_address[p] && strobe[1:0] != 2'b00) begin
      int unsigned value = strobe[1:0] == 2'b11 ? data & 16'hFFFF : 16'hFFFF;
      if (value > holdover_most[p]) holdover_most[p] = value;
      holdover_written[p] = value;
      holdover_open[p]    = 1;
    end
  endfunction

  function void apb_end(int unsigned address, bit error, bit aborted, longint unsigned now_cycle);
    for (int p = 0; p < P; p++)
    if (address == holdover_address[p] && holdover_open[p]) begin
      holdover_open[p] = 0;
      if (aborted) begin
        if (holdover_written[p] > holdover_last[p]) holdover_last[p] = holdover_written[p];
      end else if (!error) holdover_last[p] = holdover_written[p];
      holdover_after[p] = now_cycle + SETTLE_CYCLES;
    end
    if (address == command_address && swap_open) begin
      swap_open = 0;
      if (aborted) banks_lost = 1;
      else if (!error) begin
        swap_start.push_back(swap_open_start);
        swap_end.push_back(now_cycle + SETTLE_CYCLES);
        if (cht_dpi_swap_total(model) != swap_end.size() + 1) banks_lost = 1;
        else load_bank(swap_end.size());
      end
    end
    for (int p = 0; p < P; p++)
    if (address == mode_address[p])
      foreach (mode_changes[p][i])
      if (mode_changes[p][i].open) begin
        if (error && !aborted) begin
          mode_changes[p].delete(i);
        end else begin
          mode_changes[p][i].open   = 0;
          mode_changes[p][i].maybe  = aborted;
          mode_changes[p][i].finish = now_cycle + SETTLE_CYCLES;
        end
        break;
      end
  endfunction

  // Modes that csr.port[p].edit_mode may hold in cycle k
  function int unsigned modes_at(int unsigned port, longint unsigned k);
    int unsigned mask = mode_settled[port];
    foreach (mode_changes[port][i]) begin
      mode_change_t change = mode_changes[port][i];
      if (k < change.start) continue;
      if (change.open || change.maybe || k <= change.finish) mask |= mode_bit(change.mode);
      else mask = mode_bit(change.mode);
    end
    return mask;
  endfunction

  function void settle_modes();
    for (int p = 0; p < P; p++)
    while (mode_changes[p].size() != 0 && !mode_changes[p][0].open &&
             mode_changes[p][0].finish + 64 < cycle) begin
      if (mode_changes[p][0].maybe) mode_settled[p] |= mode_bit(mode_changes[p][0].mode);
      else mode_settled[p] = mode_bit(mode_changes[p][0].mode);
      void'(mode_changes[p].pop_front());
    end
  endfunction

  // Wire length W of a frame over a set of edit modes (interface
  // specification, section 10.3)
  function void wire_range(int unsigned length, bit tag_present, int unsigned modes,
                           output int unsigned low, output int unsigned high);
    low  = 32'hFFFF_FFFF;
    high = 0;
    for (int m = 0; m < 3; m++) begin
      int unsigned edited = length;
      if (((modes >> m) & 1) == 0) continue;
      if (m == EDIT_INSERT && !tag_present) edited = length + TAG_BYTES;
      if (m == EDIT_STRIP && tag_present)
        edited = length < MIN_FRAME + TAG_BYTES ? MIN_FRAME : length - TAG_BYTES;
      if (edited + WIRE_OVERHEAD < low) low = edited + WIRE_OVERHEAD;
      if (edited + WIRE_OVERHEAD > high) high = edited + WIRE_OVERHEAD;
    end
  endfunction

  // ===========================================================================
  // Queue state (interface specification, sections 8.3 to 8.5)
  // ===========================================================================
  // tq_nonempty rises the cycle after an append to an empty queue and four
  // cycles after a dequeue when a successor waited. An append made while the
  // dequeued head was its queue's last frame is left undecided until two
  // cycles after the later of the two, because the specification does not
  // say whether such a queue is empty or loading.

  function answer_e nonempty(int unsigned q, longint unsigned k);
    bit present = queue[q].size() != 0 && queue[q][0].cycle + 1 <= k;
    if (dequeued[q] && k == dequeue_cycle[q]) return ANSWER_YES;
    if (dequeued[q] && k < dequeue_cycle[q]) return ANSWER_MAYBE;
    if (!present) return ANSWER_NO;
    if (!dequeued[q] || queue[q][0].cycle > dequeue_cycle[q] + 3) return ANSWER_YES;
    if (queue[q][0].cycle <= dequeue_cycle[q])
      return k >= dequeue_cycle[q] + 4 ? ANSWER_YES : ANSWER_NO;
    return k >= dequeue_cycle[q] + 6 && k >= queue[q][0].cycle + 3 ? ANSWER_YES : ANSWER_MAYBE;
  endfunction

  function void take_notes(output string problem);
    problem = "";
    if (!cht_tb_txq_probe_pkg::append_notes.exists(dut_path)) return;
    while (cht_tb_txq_probe_pkg::append_notes[dut_path].size() != 0) begin
      cht_tb_txq_probe_pkg::append_note_t note = cht_tb_txq_probe_pkg::append_notes[dut_path][0];
      bit found = 0;
      entry_t entry;
      for (int back = 0; back < 8 && back <= cycle; back++)
      if (time_ring[(cycle-back)%RING] == note.stamp) begin
        entry.cycle = cycle - back;
        found       = 1;
        break;
      end
      if (!found) begin
        problem = $sformatf("append to queue %0d at time %0d matches no recent cycle", note.tq,
                            note.stamp);
        return;
      end
      void'(cht_tb_txq_probe_pkg::append_notes[dut_path].pop_front());
      entry.length      = note.length;
      entry.tag_present = note.tag_present;
      queue[note.tq].push_back(entry);
      appends++;
    end
  endfunction

  // ===========================================================================
  // Credits (interface specification, section 10.5)
  // ===========================================================================

  function longint credit_rule(longint credit, longint add, bit charge, longint wire_bytes,
                               bit backlogged, longint hi, longint lo);
    longint value;
    if (charge) begin
      value = credit + add - wire_bytes;
      return value < -lo ? -lo : value;
    end
    if (backlogged) return credit + add > hi ? hi : credit + add;
    if (credit < 0) return credit + add > 0 ? 0 : credit + add;
    return 0;
  endfunction

  function void credit_update(longint unsigned k, bit advanced, answer_e backlog[MAX_TQ],
                              bit charge[MAX_TQ]);
    int first;
    int last;
    banks_at(k, first, last);
    for (int q = 0; q < P * NUM_TC; q++) begin
      longint low = credit_low[q][k%RING];
      longint high = credit_high[q][k%RING];
      longint next_low = 64'sh7FFF_FFFF_FFFF_FFFF;
      longint next_high = -64'sh7FFF_FFFF_FFFF_FFFF;
      if (!tracked[q]) continue;
      for (int swap = first; swap <= last; swap++) begin
        int unsigned index = swap * MAX_TQ + q;
        longint add = advanced ? longint'(bank_slope[index]) : 0;
        longint hi = longint'(bank_hi[index]) <<< 16;
        longint lo = longint'(bank_lo[index]) <<< 16;
        if (algorithm_of(swap, q) != ALGORITHM_CBS) begin
          if (next_low > 0) next_low = 0;
          if (next_high < 0) next_high = 0;
          continue;
        end
        for (int busy = 0; busy < 2; busy++) begin
          longint value;
          if (backlog[q] == ANSWER_NO && busy == 1) continue;
          if (backlog[q] == ANSWER_YES && busy == 0) continue;
          value = credit_rule(low, add, charge[q], longint'(charge_high[q]) <<< 16, busy, hi, lo);
          if (value < next_low) next_low = value;
          value = credit_rule(high, add, charge[q], longint'(charge_low[q]) <<< 16, busy, hi, lo);
          if (value > next_high) next_high = value;
        end
      end
      credit_low[q][(k+1)%RING]  = next_low;
      credit_high[q][(k+1)%RING] = next_high;
    end
    credit_cycle = k + 1;
  endfunction

  // Updates of the cycles whose bank is known, in order
  function void credit_flush();
    int stride = P * NUM_TC;
    while (wait_cycle.size() != 0) begin
      int              first;
      int              last;
      answer_e         backlog           [MAX_TQ];
      bit              charge            [MAX_TQ];
      longint unsigned k = wait_cycle[0];
      banks_at(k, first, last);
      if (last < 0) return;
      for (int q = 0; q < stride; q++) begin
        backlog[q] = wait_backlog[q];
        charge[q]  = wait_charge[q];
      end
      for (int q = 0; q < stride; q++) begin
        void'(wait_backlog.pop_front());
        void'(wait_charge.pop_front());
      end
      credit_update(k, wait_advanced[0], backlog, charge);
      void'(wait_cycle.pop_front());
      void'(wait_advanced.pop_front());
    end
  endfunction

  // Inputs of the update of cycle k, taken before this cycle's dequeue. With
  // no CBS class and no swap in flight every credit stays 0.
  function void credit_step(longint unsigned k);
    if (tracked_count == 0 && !swap_open && wait_cycle.size() == 0) begin
      credit_cycle = k + 1;
      return;
    end
    wait_cycle.push_back(k);
    wait_advanced.push_back(local_ring[(k-1)%RING] != local_ring[(k-2)%RING]);
    for (int q = 0; q < P * NUM_TC; q++) begin
      bit recent = dequeued[q] && dequeue_cycle[q] + 2 <= k && dequeue_cycle[q] + 4 >= k;
      wait_charge.push_back(dequeued[q] && dequeue_cycle[q] + 2 == k);
      if (!tracked[q] && !swap_open) wait_backlog.push_back(ANSWER_NO);
      else wait_backlog.push_back(recent ? ANSWER_YES : nonempty(q, k - 1));
    end
    credit_flush();
  endfunction

  // ===========================================================================
  // Eligibility of one class in the selection of cycle c
  // ===========================================================================

  function answer_e eligible(int unsigned port, int unsigned traffic_class, longint unsigned c,
                             int first, int last, real free_high, output cause_e cause,
                             output bit present, output string text);
    int unsigned q = port * NUM_TC + traffic_class;
    answer_e     queued = nonempty(q, c);
    answer_e     credit = ANSWER_YES;
    answer_e     gate;
    int unsigned wire_low;
    int unsigned wire_high;
    int          verdict;

    present = queue[q].size() != 0 && queue[q][0].cycle + 1 <= c;
    cause   = CAUSE_QUEUE;
    text    = "";
    if (queued == ANSWER_NO || queue[q].size() == 0) return ANSWER_NO;

    // Credit held in c
    if (tracked[q]) begin
      bit all_met = 1;
      bit all_short = 1;
      longint low = credit_low[q][c%RING];
      longint high = credit_high[q][c%RING];
      if (c > credit_cycle || c + RING <= credit_cycle) begin
        all_met   = 0;
        all_short = 0;
      end
      for (int swap = first; swap <= last; swap++) begin
        bit cbs = algorithm_of(swap, q) == ALGORITHM_CBS;
        if (cbs && low < 0) all_met = 0;
        if (!cbs || high >= 0) all_short = 0;
      end
      credit = all_met ? ANSWER_YES : all_short ? ANSWER_NO : ANSWER_MAYBE;
      text = $sformatf("credit %0.2f to %0.2f bytes", real'(low) / 65536.0, real'(high) / 65536.0);
    end
    if (credit == ANSWER_NO) return ANSWER_NO;

    // Gate view of c: engine state and s of cycle c - 4, projections of
    // c - 3, head W formed with the edit mode of c - 1
    wire_range(queue[q][0].length, queue[q][0].tag_present, modes_at(port, c - 1), wire_low,
               wire_high);
    verdict = cht_dpi_gate_verdict(
        model,
        port,
        traffic_class,
        sync_ring[(c-5)%RING],
        GATE_SLACK_NS,
        free_high,
        wire_low,
        wire_high
    );
    case (verdict)
      0:       gate = ANSWER_NO;
      1:       gate = ANSWER_YES;
      2:       gate = nonempty(q, c - 1);
      default: gate = ANSWER_MAYBE;
    endcase
    if (step_unsure(port, c)) gate = ANSWER_MAYBE;
    if (gate == ANSWER_NO) return ANSWER_NO;
    begin
      string credit_text = text;
      text = $sformatf(
          "%0d frames queued, head appended in cycle %0d, W %0d to %0d, gate verdict %0d",
          queue[q].size(),
          queue[q][0].cycle,
          wire_low,
          wire_high,
          verdict
      );
      if (credit_text != "") text = {text, ", ", credit_text};
    end

    if (queued == ANSWER_YES && gate == ANSWER_YES && credit == ANSWER_YES) return ANSWER_YES;
    cause = queued != ANSWER_YES ? CAUSE_QUEUE : gate != ANSWER_YES ? CAUSE_GATE : CAUSE_CREDIT;
    return ANSWER_MAYBE;
  endfunction

  // Whether class u takes precedence over class t in every bank that may be
  // active: strict and CBS classes share one order by class number, and the
  // DRR level lies below all of them (interface specification, section 10.2)
  function answer_e competes(int unsigned port, int unsigned t, int unsigned u, int first,
                             int last);
    bit some = 0;
    bit all = 1;
    for (int swap = first; swap <= last; swap++) begin
      int unsigned mine = algorithm_of(swap, port * NUM_TC + t);
      int unsigned theirs = algorithm_of(swap, port * NUM_TC + u);
      bit above = theirs != ALGORITHM_DRR && (mine == ALGORITHM_DRR || u > t);
      some |= above;
      all &= above;
    end
    return all ? ANSWER_YES : some ? ANSWER_MAYBE : ANSWER_NO;
  endfunction

  // Classes of the other channel are chosen apart (interface specification,
  // section 13.4), so only a class that is on the dequeue's channel in every
  // bank that may be active competes with it
  function answer_e same_channel(int unsigned port, int unsigned u, int unsigned channel,
                                 longint unsigned c);
    int unsigned allowed = cht_dpi_class_channels(model, port, u, c, c);
    if (allowed == 1 << channel) return ANSWER_YES;
    return allowed[channel] ? ANSWER_MAYBE : ANSWER_NO;
  endfunction

  function real larger(real a, real b);
    return a > b ? a : b;
  endfunction

  function real smaller(real a, real b);
    return a < b ? a : b;
  endfunction

  // Whether the express start time of the check of cycle c certainly leaves
  // Ga out, because hold_request has been high from its last rise through
  // cycle c - 4 and s of c - 4 lies at least h after s of the rise
  // (interface specification, section 13.4). The level is sampled within a
  // cycle either side and s within GATE_SLACK_NS, so the samples must hold
  // from the rise through c - 3 with the rise by c - 5, and a step of
  // synchronized time since the rise leaves the answer open.
  function bit hold_settled(int unsigned port, longint unsigned c);
    longint      held_for;
    int unsigned holdover = holdover_last[port];
    if (c < 6 || !held_before[port] && fall_cycle[port] <= c - 3) return 0;
    if (rise_cycle[port] > c - 5 || rise_shift[port] != vif.sync_shift) return 0;
    if (holdover_open[port] || c - 5 <= holdover_after[port]) holdover = holdover_most[port];
    held_for = longint'(sync_ring[(c-5)%RING] - rise_sync[port]) - 2 * longint'(GATE_SLACK_NS);
    return held_for >= longint'(holdover);
  endfunction

  // Bound of the start time of the gate check of cycle c without s + lead,
  // which the model adds (interface specification, section 13.4). Express
  // is max(Ge, s + lead, min(Ga, s + lead + h)), or max(Ge, s + lead) once
  // a hold has lasted h, and preempt max(Ga, s + lead), and 1 ns covers the
  // rounding up of G. The table's value is never earlier than that of a
  // settled hold, so it bounds the start time whenever the rule is unsure.
  function real start_bound(int unsigned port, int unsigned channel, longint unsigned c);
    real now = real'(sync_ring[(c-3)%RING]);
    real express = larger(express_free_high[port], now) + 1.0;
    real all = larger(all_free_high[port], now) + 1.0;
    real held = real'(sync_ring[(c-5)%RING] + GATE_SLACK_NS) + real'(lead_most[port]) +
        real'(holdover_most[port]);
    if (channel == 1) return all;
    if (hold_settled(port, c)) return express;
    return larger(express, smaller(all, held));
  endfunction

  function void judge(int unsigned port, int unsigned t, int unsigned channel, longint unsigned c,
                      output string problem);
    int first;
    int last;
    bit opposed = 0;
    bit open = 0;
    bit busy = 0;
    bit waited = 0;
    longint unsigned appended = queue[port*NUM_TC+t][0].cycle;
    cause_e reason = CAUSE_QUEUE;
    real free_express = start_bound(port, 0, c);
    real free_preempt = start_bound(port, 1, c);

    problem = "";
    dequeues++;
    if (hold_settled(port, c)) settled_bounds++;
    banks_at(c, first, last);
    if (last < 0) begin
      skipped++;
      skipped_by[CAUSE_BANK]++;
      return;
    end
    for (int u = 0; u < NUM_TC; u++) begin
      answer_e rank;
      answer_e sharing;
      answer_e ready;
      cause_e  cause;
      bit      present;
      string   text;
      if (u == t) continue;
      rank    = competes(port, t, u, first, last);
      sharing = same_channel(port, u, channel, c);
      if (sharing == ANSWER_NO) rank = ANSWER_NO;
      else if (sharing == ANSWER_MAYBE && rank == ANSWER_YES) rank = ANSWER_MAYBE;
      if (rank == ANSWER_NO) continue;
      opposed = 1;

      // A class that may be on either channel takes the later bound, which
      // can only turn a yes into undecided
      begin
        real free_high = channel == 1 ? free_preempt : free_express;
        if (sharing == ANSWER_MAYBE) free_high = larger(free_express, free_preempt);
        ready = eligible(port, u, c, first, last, free_high, cause, present, text);
      end
      if (present) busy = 1;
      if (dequeued[port*NUM_TC+u] && dequeue_cycle[port*NUM_TC+u] > appended) waited = 1;
      if (rank == ANSWER_YES && ready == ANSWER_YES) begin
        string taken = "strict";
        string above = "strict";
        if (algorithm_of(first, port * NUM_TC + t) == ALGORITHM_DRR) taken = "DRR";
        if (algorithm_of(first, port * NUM_TC + t) == ALGORITHM_CBS) taken = "CBS";
        if (algorithm_of(first, port * NUM_TC + u) == ALGORITHM_CBS) above = "CBS";
        problem = $sformatf(
            "port %0d dequeued class %0d (%s), selected in cycle %0d, while class %0d (%s) was eligible: %s",
            port,
            t,
            taken,
            c,
            u,
            above,
            text
        );
        return;
      end
      if (ready != ANSWER_NO && !open) begin
        open   = 1;
        reason = rank == ANSWER_MAYBE && ready == ANSWER_YES ? CAUSE_BANK : cause;
      end
    end
    if (!opposed) unopposed++;
    else if (open) begin
      skipped++;
      skipped_by[reason]++;
      if (reason == CAUSE_GATE && step_unsure(port, c)) skipped_by_step++;
    end else begin
      judged++;
      if (busy) judged_busy++;
      if (waited) judged_waited++;
    end
  endfunction

  // ===========================================================================
  // Steps of synchronized time (interface specification, sections 10.4 and
  // 10.11)
  // ===========================================================================

  // Whether the gate verdict of the selection of cycle c is left open. After
  // a cycle whose valid bit is low the engine goes back to idle, waits for a
  // fetch in flight and fetches entry 0 again, two fetches of 2P + 6 cycles
  // that the model does not time, so views up to 4P + 20 cycles later are
  // open. A backward step can also take s to before the place of the newest
  // swap in the model's timeline, which dates swaps by synchronized time.
  function bit step_unsure(int unsigned port, longint unsigned c);
    longint unsigned first = sync_ring[(c-5)%RING] - GATE_SLACK_NS;
    if (invalid_seen && c <= invalid_cycle + 4 * P + 24) return 1;
    return stepped_back && first < cht_dpi_new_cycle_start(model, port, 1);
  endfunction

  // Wire time in ns that the rebase adds for O bytes outstanding
  function real rebase_span(int unsigned port, longint unsigned bytes);
    return real'(bytes + 20 * (bytes / 64) + 20) * real'(rate_most[port]) / 65536.0;
  endfunction

  function longint unsigned owed(int unsigned port, int unsigned channel);
    longint unsigned total = 0;
    foreach (flight[port][channel][i])
    if (flight[port][channel][i].counted < flight[port][channel][i].charge)
      total += flight[port][channel][i].charge - flight[port][channel][i].counted;
    return total;
  endfunction

  // Reports of the beats accepted in cycle k - 3, which O(p, ch) of cycle k
  // no longer holds. A frame that ends short of its charge is reported 8
  // bytes a cycle after its last beat (section 11.7). Counting whole beats
  // and whole shortfall cycles against the charge's upper bound keeps the
  // remainder at or above the true one.
  function void count_reports(int unsigned port, int unsigned channel);
    int unsigned slot = (cycle - 3) % RING;
    bit          taken = beat_ring[port][channel][slot] != 0;

    foreach (flight[port][channel][i]) begin
      if (flight[port][channel][i].ended) begin
        flight[port][channel][i].counted += 8;
      end else if (taken) begin
        flight[port][channel][i].counted += beat_ring[port][channel][slot];
        flight[port][channel][i].ended = last_ring[port][channel][slot];
        taken = 0;
      end
    end

    while (flight[port][channel].size() != 0 && flight[port][channel][0].ended &&
           flight[port][channel][0].counted >= flight[port][channel][0].charge) begin
      void'(flight[port][channel].pop_front());
    end
  endfunction

  // Port p holds s + lead + (O + 20 * floor(O / 64) + 20) * ns_per_byte /
  // 2^16 from cycle r + 6 + p, with the values of r + 1 + p, and is held
  // until resync ends, so the bounds are replaced in r + 3 + p. The bounds
  // of O are taken from r - 1 + p to r + 3 + p and s from r + 3 + p, which
  // leaves two cycles for the placement of r.
  function void rebase_port(int unsigned port);
    longint unsigned express = 0;
    longint unsigned all = 0;
    real             start = real'(sync_ring[cycle%RING]) + real'(lead_most[port]);

    for (int back = 0; back <= 4; back++) begin
      int unsigned     slot = (cycle - back) % RING;
      longint unsigned both = owed_ring[port][0][slot] + owed_ring[port][1][slot];
      if (owed_ring[port][0][slot] > express) express = owed_ring[port][0][slot];
      if (both > all) all = both;
    end
    express_free_high[port] = start + rebase_span(port, express);
    all_free_high[port]     = start + rebase_span(port, all);
    if (all > express) channels_apart[port] = 1;
    rebases++;
  endfunction

  // Byte reports, resync and the rebase cycle r: the first cycle in resync
  // whose valid bit is high, with no request shown and no dequeue accepted
  // in the five cycles before
  function void follow_steps();
    bit valid = vif.sync_time_valid === 1'b1;
    bit shown = vif.dequeue_valid === 1'b1;
    bit accepted = shown && vif.dequeue_ready === 1'b1;
    bit unit_valid = valid_ring[(cycle-1)%RING];
    bit quiet = !shown;

    for (int p = 0; p < P; p++)
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [AXIS_KEEP_W-1:0] keep = ch == 0 ? vif.m_axis_tkeep[p] : vif.m_axis_pre_tkeep[p];
      bit taken = (ch == 0 ? vif.m_axis_tvalid[p] && vif.m_axis_tready[p] :
          vif.m_axis_pre_tvalid[p] && vif.m_axis_pre_tready[p]) === 1'b1;
      bit last = (ch == 0 ? vif.m_axis_tlast[p] : vif.m_axis_pre_tlast[p]) === 1'b1;
      beat_ring[p][ch][cycle%RING] = taken ? $countones(keep) : 0;
      last_ring[p][ch][cycle%RING] = taken && last;
      count_reports(p, ch);
      owed_ring[p][ch][cycle%RING] = owed(p, ch);
    end

    if (vif.sync_time < sync_peak) stepped_back = 1;
    else sync_peak = vif.sync_time;

    for (int back = 1; back <= 5; back++) if (accept_ring[(cycle-back)%RING]) quiet = 0;
    if (resync && !rebase_found && unit_valid && quiet) begin
      rebase_found = 1;
      rebase_cycle = cycle;
    end
    if (rebase_found) begin
      for (int p = 0; p < P; p++) if (cycle == rebase_cycle + 3 + p) rebase_port(p);
      if (cycle >= rebase_cycle + P + 8) begin
        resync       = 0;
        rebase_found = 0;
      end
    end
    if (!unit_valid) begin
      resync        = 1;
      rebase_found  = 0;
      invalid_seen  = 1;
      invalid_cycle = cycle;
    end
    valid_ring[cycle%RING]  = valid;
    accept_ring[cycle%RING] = accepted;
  endfunction

  function string step_summary();
    return $sformatf(
        "%0d port rebases followed, %0d skipped as ambiguous for a gate view in the restart of a list or before the newest swap after a step of synchronized time",
        rebases,
        skipped_by_step
    );
  endfunction

  // ===========================================================================
  // Every core cycle, with the values of the ending cycle
  // ===========================================================================

  // Xa of cycle k + 1 gains s(k + 1) - s(k) when hold_request was high in
  // cycle k. The previous cycle's level is taken as well, so a sampling
  // offset of one cycle can only raise the bound.
  function void hold_advance();
    longint unsigned now = sync_ring[cycle%RING];
    longint unsigned previous = sync_ring[(cycle-1)%RING];
    for (int p = 0; p < P; p++) begin
      bit held = vif.hold_request[p] === 1'b1;
      if ((held || held_before[p]) && now > previous) begin
        all_free_high[p] += real'(now - previous);
        channels_apart[p] = 1;
      end

      // Edges of the level
      if (held && !held_before[p]) begin
        rise_cycle[p] = cycle;
        rise_sync[p]  = now;
        rise_shift[p] = vif.sync_shift;
      end
      if (!held && held_before[p]) fall_cycle[p] = cycle;
      held_before[p] = held;
    end
  endfunction

  // A dequeue of channel ch accepted now and selected in cycle c. Its base
  // is the projection, or the start time A when A lies after the
  // projection's whole nanosecond.
  function void project(int unsigned port, int unsigned channel, int unsigned wire_high,
                        longint unsigned c);
    real duration = real'(wire_high) * real'(rate_most[port]) / 65536.0;
    real start = real'(vif.sync_time) + real'(lead_most[port]);
    real held = start + real'(holdover_most[port]);
    real express_base = larger(express_free_high[port], start);
    real all_base = larger(all_free_high[port], start);
    if (channel == 1) begin
      all_free_high[port] = all_base + duration;
      channels_apart[port] = 1;
      return;
    end
    if (channels_apart[port] && !hold_settled(port, c)) begin
      express_base = larger(express_base, smaller($ceil(all_free_high[port]), held));
      all_base = larger(all_base, $ceil(express_free_high[port]));
    end
    express_free_high[port] = express_base + duration;
    all_free_high[port] = all_base + duration;
  endfunction

  function void step(longint unsigned now_cycle, output string problem);
    cycle                  = now_cycle;
    time_ring[cycle%RING]  = $time;
    sync_ring[cycle%RING]  = vif.sync_time;
    local_ring[cycle%RING] = vif.local_time;
    problem                = "";
    if (!enabled) return;

    hold_advance();
    follow_steps();

    settle_modes();
    take_notes(problem);
    if (problem != "") return;

    credit_step(cycle);

    if (vif.dequeue_valid && (!valid_before || accepted_before)) request_start = cycle;
    if (vif.dequeue_valid && vif.dequeue_ready) begin
      int unsigned port = 32'(vif.dequeue.port);
      int unsigned t = 32'(vif.dequeue.traffic_class);
      int unsigned q = port * NUM_TC + t;
      longint unsigned c = request_start - 1;
      int unsigned modes = modes_at(port, c);
      int unsigned wire_low;
      int unsigned wire_high;

      if (!cht_tb_txq_probe_pkg::append_notes.exists(dut_path)) begin
        problem = $sformatf("no transmission queue probe reports for %s", dut_path);
        return;
      end
      if (queue[q].size() == 0 || queue[q][0].cycle >= cycle) begin
        problem = $sformatf(
            "dequeue of port %0d class %0d in cycle %0d, but no frame was appended to it before",
            port,
            t,
            cycle
        );
        return;
      end
      if (enabled) judge(port, t, 32'(vif.dequeue.channel), c, problem);

      // The frame leaves its queue, and its charge and projection follow
      wire_range(queue[q][0].length, queue[q][0].tag_present, modes, wire_low, wire_high);
      flight[port][32'(vif.dequeue.channel)].push_back('{wire_high - WIRE_OVERHEAD, 0, 0});
      void'(queue[q].pop_front());
      dequeued[q] = 1;
      dequeue_cycle[q] = cycle;
      charge_low[q] = wire_low;
      charge_high[q] = wire_high;
      project(port, 32'(vif.dequeue.channel), wire_high, c);
    end
    accepted_before = vif.dequeue_valid && vif.dequeue_ready;
    valid_before    = vif.dequeue_valid;
  endfunction

  function string summary();
    return $sformatf(
        "%0d dequeues, %0d judged (%0d of frames that waited while a higher class was dequeued, %0d with a higher class holding frames), %0d skipped as ambiguous (queue %0d, gate %0d, credit %0d, bank %0d), %0d without a higher class, %0d appends, %0d dequeues of a port whose hold had lasted the holdover",
        dequeues,
        judged,
        judged_waited,
        judged_busy,
        skipped,
        skipped_by[CAUSE_QUEUE],
        skipped_by[CAUSE_GATE],
        skipped_by[CAUSE_CREDIT],
        skipped_by[CAUSE_BANK],
        unopposed,
        appends,
        settled_bounds
    );
  endfunction

endclass
