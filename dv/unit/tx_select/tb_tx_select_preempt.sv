// =============================================================================
// tb_tx_select_preempt.sv : transmission selection with two channels per port
// =============================================================================

module tb_tx_select_preempt;
  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int NUM_TQ = tx_queues(CFG);
  localparam int PORTS = CFG.ports;
  localparam logic FAST_LINE = CFG.line_rate_mbps >= 10000;
  localparam int WATCHDOG = 500000;
  localparam int HISTORY = 16;
  localparam int NS_PER_CYCLE = 2;
  localparam int FETCH_BOUND = 2 * PORTS + 6;
  localparam int ENTRIES = 16;
  localparam int MAYBE_LIMIT = 6;

  // Gate engine states
  localparam int IDLE = 0;
  localparam int WAIT = 1;
  localparam int RUN = 2;

  // Answers of the reference where the specification leaves a range
  localparam int NO = 0;
  localparam int YES = 1;
  localparam int MAYBE = 2;

  localparam int ALGORITHM_CBS = 1;
  localparam int ALGORITHM_DRR = 2;

  localparam longint MASK_32 = 64'hFFFF_FFFF;
  localparam longint MASK_48 = 64'hFFFF_FFFF_FFFF;
  localparam longint HALF_32 = 64'h8000_0000;
  localparam longint STALE_32 = 64'h4000_0000;
  localparam longint DEFICIT_MAX = (longint'(1) << 17) - 1;
  localparam longint DEFICIT_MIN = -(longint'(1) << 17);

  localparam longint RESET_NS_PER_BYTE = FAST_LINE ? 64'h00_CCCC : 64'h03_3333;
  localparam longint RESET_BYTES_PER_NS = FAST_LINE ? 64'h1400 : 64'h0500;
  localparam int RESET_HOLDOVER = FAST_LINE ? 1234 : 4935;

  // Scenario times are four times longer at 2.5 Gb/s
  localparam int SCALE = FAST_LINE ? 1 : 4;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                          clk;
  logic                                          rst_n;
  logic                                          enable;
  cht_csr_t                                      csr;
  time_t                                         now;
  logic         [NUM_TQ-1:0]                     tq_nonempty;
  cht_tx_rec_t  [NUM_TQ-1:0]                     tq_head;
  logic                                          dequeue_valid;
  logic                                          dequeue_ready;
  cht_dequeue_t                                  dequeue;
  logic         [ PORTS-1:0][CHANNELS-1:0][3:0] mac_bytes;
  logic         [ PORTS-1:0][CHANNELS-1:0]      port_allow;
  logic         [ PORTS-1:0][CHANNELS-1:0]      frame_sent;
  logic         [ PORTS-1:0]                     hold_request;
  logic         [SYNC_W-1:0]                     sync_time;
  logic                                          sync_time_valid;
  cht_tbl_req_t                                  tbl_req;
  cht_tbl_rsp_t                                  tbl_rsp;
  logic         [ PORTS-1:0]                     gate_bank;

  cht_tx_select #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .csr            (csr),
      .now            (now),
      .sync_time      (sync_time),
      .sync_time_valid(sync_time_valid),
      .tq_nonempty    (tq_nonempty),
      .tq_head        (tq_head),
      .dequeue_valid  (dequeue_valid),
      .dequeue_ready  (dequeue_ready),
      .dequeue        (dequeue),
      .mac_bytes      (mac_bytes),
      .port_allow     (port_allow),
      .frame_sent     (frame_sent),
      .hold_request   (hold_request),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .gate_bank      (gate_bank)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Queue manager and MAC models
  // ===========================================================================
  // Each queue is a FIFO whose head hides for 1 to 4 cycles after a dequeue.
  // Each channel of a port has its own MAC, which takes a frame after a loop
  // delay and accepts up to 8 bytes a beat. The preemptable MAC stops while
  // hold_request is high, and for express frames when interleaving is on.

  typedef struct {
    int bytes_left;
    int ready_cycle;
  } mac_frame_t;

  cht_tx_rec_t queue_model      [NUM_TQ]           [$];
  int          hide_until       [NUM_TQ];
  int          arrival_per_mille[NUM_TQ];
  int          queue_depth      [NUM_TQ];
  int          length_low       [NUM_TQ];
  int          length_high      [NUM_TQ];
  int          tagged_percent;
  int          next_id;

  mac_frame_t  mac_queue        [ PORTS] [CHANNELS][$];
  int          beat_percent     [ PORTS] [CHANNELS];
  logic        [PORTS-1:0][CHANNELS-1:0][3:0] beats_shown;
  int          loop_min;
  int          loop_max;
  logic        mac_interleave;

  int          allow_percent    [CHANNELS];
  int          allow_hold       [ PORTS] [CHANNELS];
  logic        allow_open       [ PORTS] [CHANNELS];
  int          ready_percent;
  int          mode_change_percent;
  int          now_stall_percent;
  longint      sync_jump;
  int          sync_drop;
  int          sync_extra_percent;
  int          extra_steps;

  // Loop bounds set at run time, so that Verilator does not unroll the
  // loops of step() at every caller
  int          port_count;
  int          queue_count;
  int          class_count;
  int          channel_count;
  int          history_count;
  int          entry_count;
  int          max_port_count;

  // ===========================================================================
  // Reference tables
  // ===========================================================================

  int          shaper_algorithm [2][NUM_TQ];
  bit          shaper_preempt   [2][NUM_TQ];
  longint      shaper_slope     [2][NUM_TQ];
  longint      shaper_hi        [2][NUM_TQ];
  longint      shaper_lo        [2][NUM_TQ];
  longint      shaper_quantum   [2][NUM_TQ];

  int          entry_mask       [2][PORTS][ENTRIES];
  bit          entry_hold       [2][PORTS][ENTRIES];
  longint      entry_interval   [2][PORTS][ENTRIES];
  bit          entry_written    [2][PORTS][ENTRIES];
  longint      schedule_base    [2][PORTS];
  longint      schedule_cycle   [2][PORTS];
  int          schedule_last    [2][PORTS];
  bit          schedule_enable  [2][PORTS];
  int          timing_hold_mask [2][PORTS];
  longint      timing_lead      [2][PORTS];
  longint      timing_npb       [2][PORTS];
  longint      timing_bpn       [2][PORTS];

  int          table_taken;
  int          table_answers;
  cht_tbl_req_t table_request;
  logic        [TBL_DATA_W-1:0] table_expected;
  logic        table_expected_known;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // Every value below is the one held in the cycle that step() closes.
  // step() checks the outputs of that cycle and then forms the next one.

  // Inputs as the unit registers them
  logic        enable_held;
  logic        bank_held;
  longint      sync_held;
  logic        valid_held;
  longint      s_before;
  longint      now_before;
  longint      now_before_2;
  logic        [PORTS-1:0] hold_before;
  longint      hold_rise        [PORTS];

  // Gate engines
  int          engine_state     [PORTS];
  int          engine_bank      [PORTS];
  longint      engine_start     [PORTS];
  int          engine_entry     [PORTS];
  int          engine_mask      [PORTS];
  bit          engine_hold      [PORTS];
  longint      engine_end       [PORTS];
  longint      engine_cycle_end [PORTS];
  int          engine_last      [PORTS];
  int          engine_next_bank [PORTS];
  int          engine_entered   [PORTS];
  bit          engine_catching  [PORTS];
  int          engine_settled   [PORTS];

  // Counts, credits, deficits and projections
  longint      outstanding      [PORTS][CHANNELS];
  longint      credit           [NUM_TQ];
  longint      deficit          [NUM_TQ];
  int          pointer          [PORTS][CHANNELS];
  longint      express_free     [PORTS];
  longint      all_free         [PORTS];
  int          in_flight        [NUM_TQ][CHANNELS];
  int          last_sent        [NUM_TQ][CHANNELS];
  int          sent_class       [PORTS][CHANNELS][$];
  int          last_accept_port [PORTS];
  int          last_accept_queue[NUM_TQ];
  int          last_wire_queue  [NUM_TQ];
  int          last_accept_any;

  // Resync and rebase
  int          resync_state;
  int          rebase_cycle;
  longint      rebase_express   [PORTS];
  longint      rebase_all       [PORTS];

  // Selection
  logic        pending;
  cht_dequeue_t request_model;
  longint      request_start;
  logic        request_visit;
  int          last_winner;

  typedef struct {
    bit     valid;
    int     port;
    int     channel;
    int     traffic_class;
    bit     visit;
    longint start;
    int     mode;
  } outcome_t;

  outcome_t    candidates[$];
  logic        deciding;

  typedef struct {
    int     port;
    int     channel;
    int     queue;
    int     accept_cycle;
    int     edited;
    int     wire_bytes;
    longint start;
    longint npb;
  } flight_t;

  flight_t     flights[$];

  // History of the values that later checks read back
  int          ring_state       [HISTORY][PORTS];
  bit          ring_uncertain   [HISTORY][PORTS];
  int          ring_mask        [HISTORY][PORTS];
  bit          ring_hold        [HISTORY][PORTS];
  longint      ring_end         [HISTORY][PORTS];
  int          ring_next_mask   [HISTORY][PORTS];
  longint      ring_next_end    [HISTORY][PORTS];
  bit          ring_next_idle   [HISTORY][PORTS];
  int          ring_age         [HISTORY][PORTS];
  int          ring_hold_mask   [HISTORY][PORTS];
  longint      ring_lead        [HISTORY][PORTS];
  longint      ring_npb         [HISTORY][PORTS];
  longint      ring_bpn         [HISTORY][PORTS];
  longint      ring_express     [HISTORY][PORTS];
  longint      ring_all         [HISTORY][PORTS];
  longint      ring_outstanding [HISTORY][PORTS][CHANNELS];
  int          ring_limit       [HISTORY][PORTS];
  int          ring_holdover    [HISTORY][PORTS];
  bit          ring_nonempty    [HISTORY][NUM_TQ];
  int          ring_wire        [HISTORY][NUM_TQ];
  longint      ring_s           [HISTORY];
  int          ring_active      [HISTORY];
  bit          ring_held        [HISTORY][PORTS];
  longint      ring_rise        [HISTORY][PORTS];

  // Per-cycle view of the selection
  int          eligible_state   [PORTS][NUM_TC];
  int          class_channel    [PORTS][NUM_TC];
  bit          gap_open         [PORTS];
  bit          view_running     [PORTS];
  bit          channel_room     [PORTS][CHANNELS];
  longint      start_of         [PORTS][CHANNELS];
  int          maybe_port       [$];
  int          maybe_class      [$];

  int unsigned checks;
  int          cycle;
  string       test_name;
  logic        debug;

  // ===========================================================================
  // Records and coverage
  // ===========================================================================

  typedef struct {
    int     port;
    int     channel;
    int     traffic_class;
    int     select_cycle;
    int     accept_cycle;
    longint sync_ns;
  } record_t;

  record_t     records[$];
  int          select_cycle_of_request;

  int          selections;
  int          channel_selections[CHANNELS];
  int          express_first;
  int          limit_blocks     [CHANNELS];
  int          allow_blocks     [CHANNELS];
  int          drr_visits       [CHANNELS];
  int          drr_wraps        [CHANNELS];
  int          ambiguous_selections;
  int          crowded_selections;
  int          withdrawals;
  int          hold_cycles;
  int          hold_advances;
  int          rebases_with_preempt;
  int          uncertain_hold_cycles;
  // Gate checks decided by the guard band, by the term that set A:
  // 0 Ge, 1 s + lead, 2 Ga through the holdover term, 3 s + lead + h,
  // 4 Ga of a preemptable class, 5 s + lead of a preemptable class
  int          term_admitted    [6];
  int          term_refused     [6];
  // Express gate checks that the holdover of c - 4 would have decided the
  // other way
  int          holdover_decisive;
  // Express gate checks while held, those after the hold has lasted the
  // holdover, and those that only leaving Ga out admitted
  int          held_checks;
  int          settled_checks;
  int          settled_decisive;
  // Preemptable gate checks started at Ga on ports with room, those that Ga
  // one nanosecond earlier or later would have turned, and those of them
  // whose turn would have changed the selection
  int          ga_decisions;
  int          ga_close;
  int          ga_close_decisive;

  // Heads of classes 1 and 2 of one port loaded by the reference, during a
  // hold to fill the channel and after it at the budget of their first check
  logic        tailoring;
  int          tailored_port;
  int          fill_heads;
  int          bracket_heads;
  int          bracket_low_bytes;
  int          bracket_high_bytes;

  function automatic void show_coverage();
    $display("coverage: selections %0d, express %0d, preemptable %0d, express first %0d",
             selections, channel_selections[0], channel_selections[1], express_first);
    $display("coverage: limit blocks %0d %0d, allow blocks %0d %0d, DRR visits %0d %0d",
             limit_blocks[0], limit_blocks[1], allow_blocks[0], allow_blocks[1], drr_visits[0],
             drr_visits[1]);
    $display("coverage: DRR visits past class 7 %0d %0d", drr_wraps[0], drr_wraps[1]);
    $display("coverage: undecided selections %0d, crowded %0d, withdrawals %0d, held cycles %0d",
             ambiguous_selections, crowded_selections, withdrawals, hold_cycles);
    $display("coverage: guard band terms admitted %0d %0d %0d %0d %0d %0d refused %0d %0d %0d %0d %0d %0d",
             term_admitted[0], term_admitted[1], term_admitted[2], term_admitted[3],
             term_admitted[4], term_admitted[5], term_refused[0], term_refused[1],
             term_refused[2], term_refused[3], term_refused[4], term_refused[5]);
    $display("coverage: express checks while held %0d, after the holdover %0d, admitted only without Ga %0d",
             held_checks, settled_checks, settled_decisive);
    $display("coverage: preemptable checks at Ga %0d, turned by one nanosecond %0d, deciding %0d",
             ga_decisions, ga_close, ga_close_decisive);
  endfunction

  function automatic void fail(input string message);
    show_coverage();
    $display("TEST FAILED cycle=%0d %s", cycle, message);
    $fatal(1, "tb_tx_select_preempt: %s", message);
  endfunction

  task automatic check(input logic condition, input string message);
    if (!condition) fail(message);
    checks++;
  endtask

  // ===========================================================================
  // Arithmetic of the specification
  // ===========================================================================

  function automatic int ring(input int at);
    return ((at % HISTORY) + HISTORY) % HISTORY;
  endfunction

  // Largest advance of synchronized time in one cycle without a step
  function automatic int fastest_step();
    return NS_PER_CYCLE + int'(sync_extra_percent > 0);
  endfunction

  // a at or before b, modulo 2^32
  function automatic logic not_after(input longint a, input longint b);
    return ((b - a) & MASK_32) < HALF_32;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return not_after(a, b) ? (b & MASK_32) : (a & MASK_32);
  endfunction

  function automatic longint earlier(input longint a, input longint b);
    return not_after(a, b) ? (a & MASK_32) : (b & MASK_32);
  endfunction

  function automatic logic reached(input longint time_now, input longint end_time);
    return ((time_now - end_time) & MASK_32) < HALF_32;
  endfunction

  // Whole nanosecond at or after a projection with 16 fraction bits
  function automatic longint ceiling(input longint projection);
    return ((projection >> 16) + longint'((projection & 64'hFFFF) != 0)) & MASK_32;
  endfunction

  function automatic logic stale(input longint whole, input longint reference);
    return ((whole - reference) & MASK_32) >= STALE_32;
  endfunction

  function automatic int edited_length(input edit_mode_t mode, input int length,
                                       input logic tag_present);
    case (mode)
      EDIT_INSERT: return tag_present ? length : length + 8;
      EDIT_STRIP: begin
        if (!tag_present) return length;
        return (length - 8 < 64) ? 64 : length - 8;
      end
      default: return length;
    endcase
  endfunction

  function automatic longint saturate(input longint value);
    if (value > DEFICIT_MAX) return DEFICIT_MAX;
    if (value < DEFICIT_MIN) return DEFICIT_MIN;
    return value;
  endfunction

  function automatic longint budget(input longint close_time, input longint start,
                                    input longint bytes_per_ns);
    longint remaining;
    longint bytes;
    remaining = (close_time - start) & MASK_32;
    if (remaining >= HALF_32) remaining = 0;
    if (remaining > 65535) remaining = 65535;
    bytes = (remaining * bytes_per_ns) >> 12;
    return (bytes > 65535) ? 65535 : bytes;
  endfunction

  function automatic longint rebased(input longint s, input longint lead, input longint bytes,
                                     input longint npb);
    return ((((s + lead) & MASK_32) << 16) + (bytes + 20 * (bytes / 64) + 20) * npb) & MASK_48;
  endfunction

  // ===========================================================================
  // Table model
  // ===========================================================================

  task automatic table_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int queue = 0; queue < queue_count; queue++) begin
        shaper_algorithm[bank][queue] = 0;
        shaper_preempt[bank][queue]   = 1'b0;
        shaper_slope[bank][queue]     = 0;
        shaper_hi[bank][queue]        = 0;
        shaper_lo[bank][queue]        = 0;
        shaper_quantum[bank][queue]   = 0;
      end
      for (int port = 0; port < port_count; port++) begin
        for (int entry = 0; entry < entry_count; entry++) entry_written[bank][port][entry] = 1'b0;
        schedule_base[bank][port]    = 0;
        schedule_cycle[bank][port]   = 0;
        schedule_last[bank][port]    = 0;
        schedule_enable[bank][port]  = 1'b0;
        timing_hold_mask[bank][port] = 8'hFF;
        timing_lead[bank][port]      = 0;
        timing_npb[bank][port]       = RESET_NS_PER_BYTE;
        timing_bpn[bank][port]       = RESET_BYTES_PER_NS;
      end
    end
  endtask

  task automatic table_apply(input cht_tbl_req_t request);
    int                    index;
    int                    bank;
    int                    port;
    int                    slot;
    logic [TBL_DATA_W-1:0] word;
    index = int'(request.index);
    bank  = int'(request.bank);
    word  = request.wdata;
    if (request.table_id == TBL_SHAPER) begin
      if (index >= NUM_TQ) return;
      shaper_algorithm[bank][index] = int'(word[1:0]);
      shaper_preempt[bank][index]   = word[2];
      shaper_slope[bank][index]     = longint'(word[55:32]);
      shaper_hi[bank][index]        = longint'(word[79:64]);
      shaper_lo[bank][index]        = longint'(word[95:80]);
      shaper_quantum[bank][index]   = longint'(word[111:96]);
      return;
    end
    port = index / 32;
    slot = index % 32;
    if (port >= PORTS) return;
    if (slot < ENTRIES) begin
      entry_mask[bank][port][slot]     = int'(word[7:0]);
      entry_hold[bank][port][slot]     = word[8];
      entry_interval[bank][port][slot] = longint'(word[63:32]);
      entry_written[bank][port][slot]  = 1'b1;
    end else if (slot == 16) begin
      schedule_base[bank][port]   = longint'(word[63:0]);
      schedule_cycle[bank][port]  = longint'(word[95:64]);
      schedule_last[bank][port]   = int'(word[99:96]);
      schedule_enable[bank][port] = word[100];
    end else if (slot == 17) begin
      timing_hold_mask[bank][port] = int'(word[7:0]);
      timing_lead[bank][port]      = longint'(word[47:32]);
      timing_npb[bank][port]       = longint'(word[87:64]);
      timing_bpn[bank][port]       = longint'(word[111:96]);
    end
  endtask

  // Entry as a read returns it, known unless it is a list entry never written
  task automatic table_peek(input cht_tbl_req_t request, output logic [TBL_DATA_W-1:0] word,
                            output logic known);
    int index;
    int bank;
    int port;
    int slot;
    index = int'(request.index);
    bank  = int'(request.bank);
    word  = '0;
    known = 1'b1;
    if (request.table_id == TBL_SHAPER) begin
      if (index >= NUM_TQ) return;
      word[1:0]    = 2'(shaper_algorithm[bank][index]);
      word[2]      = shaper_preempt[bank][index];
      word[55:32]  = 24'(shaper_slope[bank][index]);
      word[79:64]  = 16'(shaper_hi[bank][index]);
      word[95:80]  = 16'(shaper_lo[bank][index]);
      word[111:96] = 16'(shaper_quantum[bank][index]);
      return;
    end
    port = index / 32;
    slot = index % 32;
    if (port >= PORTS) return;
    if (slot < ENTRIES) begin
      known       = entry_written[bank][port][slot];
      word[7:0]   = 8'(entry_mask[bank][port][slot]);
      word[8]     = entry_hold[bank][port][slot];
      word[63:32] = 32'(entry_interval[bank][port][slot]);
    end else if (slot == 16) begin
      word[63:0]  = 64'(schedule_base[bank][port]);
      word[95:64] = 32'(schedule_cycle[bank][port]);
      word[99:96] = 4'(schedule_last[bank][port]);
      word[100]   = schedule_enable[bank][port];
    end else if (slot == 17) begin
      word[7:0]    = 8'(timing_hold_mask[bank][port]);
      word[47:32]  = 16'(timing_lead[bank][port]);
      word[87:64]  = 24'(timing_npb[bank][port]);
      word[111:96] = 16'(timing_bpn[bank][port]);
    end
  endtask

  // ===========================================================================
  // Gate engine model
  // ===========================================================================

  task automatic enter_entry(input int port, input int entry, input longint start_time,
                             input int at);
    int bank;
    bank = engine_bank[port];
    if (!entry_written[bank][port][entry]) begin
      fail($sformatf("port %0d runs entry %0d of bank %0d before it was written", port, entry,
                     bank));
    end
    engine_entry[port] = entry;
    engine_mask[port]  = entry_mask[bank][port][entry];
    engine_hold[port]  = entry_hold[bank][port][entry];
    if (entry == engine_last[port]) begin
      engine_end[port]       = engine_cycle_end[port];
      engine_next_bank[port] = int'(bank_held);
    end else begin
      engine_end[port] = (start_time + entry_interval[bank][port][entry]) & MASK_32;
    end
    engine_entered[port] = at + 1;
  endtask

  task automatic start_cycle(input int port, input int bank, input longint start_time,
                             input int at);
    engine_bank[port]      = bank;
    engine_last[port]      = schedule_last[bank][port];
    engine_cycle_end[port] = (start_time + schedule_cycle[bank][port]) & MASK_32;
    engine_state[port]     = RUN;
    enter_entry(port, 0, start_time & MASK_32, at);
  endtask

  // Entry that follows the current one, as its fetch returns it
  task automatic next_entry(input int port, output int mask, output longint end_time,
                            output bit idle);
    int bank;
    int entry;
    int following;
    bank     = engine_bank[port];
    entry    = engine_entry[port];
    mask     = 0;
    end_time = engine_end[port];
    idle     = 1'b0;
    if (engine_state[port] != RUN) return;
    if (entry < engine_last[port]) begin
      mask = entry_mask[bank][port][entry+1];
      if (entry + 1 == engine_last[port]) end_time = engine_cycle_end[port];
      else end_time = (engine_end[port] + entry_interval[bank][port][entry+1]) & MASK_32;
    end else begin
      following = engine_next_bank[port];
      if (!schedule_enable[following][port]) begin
        idle = 1'b1;
      end else begin
        mask = entry_mask[following][port][0];
        if (schedule_last[following][port] == 0) begin
          end_time = (engine_end[port] + schedule_cycle[following][port]) & MASK_32;
        end else begin
          end_time = (engine_end[port] + entry_interval[following][port][0]) & MASK_32;
        end
      end
    end
  endtask

  // A list that starts in the past steps through its past entries at the
  // pace of the fetches. The reference gives no state until the bound of
  // those fetches has passed, and then places the engine in the entry
  // that holds s.
  task automatic settle_engine(input int port, input longint s);
    int     bank;
    longint start_time;
    int     guard;
    bank       = engine_bank[port];
    start_time = engine_start[port] & MASK_32;
    start_cycle(port, bank, start_time, cycle - FETCH_BOUND - 1);
    guard = 0;
    while (reached(s, engine_end[port])) begin
      if (engine_entry[port] < engine_last[port]) begin
        enter_entry(port, engine_entry[port] + 1, engine_end[port], cycle - FETCH_BOUND - 1);
      end else begin
        start_cycle(port, bank, engine_end[port], cycle - FETCH_BOUND - 1);
      end
      guard++;
      if (guard > 4096) fail($sformatf("port %0d list start too far in the past", port));
    end
    engine_next_bank[port] = bank;
    engine_catching[port]  = 1'b0;
  endtask

  // Entries of a list from start that end at or before the limit
  function automatic int entries_before(input int port, input int bank, input longint start,
                                        input longint limit_time);
    longint cycle_start;
    longint boundary;
    int     count;
    cycle_start = start;
    boundary        = start;
    count       = 0;
    while (count < 4096) begin
      for (int entry = 0; entry <= schedule_last[bank][port]; entry++) begin
        if (entry == schedule_last[bank][port]) boundary = cycle_start + schedule_cycle[bank][port];
        else boundary = boundary + entry_interval[bank][port][entry];
        if (boundary > limit_time) return count;
        count++;
      end
      cycle_start = boundary;
    end
    return count;
  endfunction

  task automatic engine_step(input int port);
    longint s;
    int     past;
    s = sync_held & MASK_32;
    if (engine_catching[port] && cycle >= engine_settled[port] && valid_held) begin
      settle_engine(port, s);
    end
    if (!valid_held) begin
      engine_catching[port] = 1'b0;
      if (engine_state[port] != IDLE) engine_state[port] = IDLE;
      else engine_bank[port] = int'(bank_held);
      return;
    end
    case (engine_state[port])
      IDLE: begin
        if (engine_bank[port] == int'(bank_held) && schedule_enable[bank_held][port]) begin
          engine_state[port]   = WAIT;
          engine_start[port]   = schedule_base[bank_held][port];
          engine_entered[port] = cycle + 1;
        end else begin
          engine_bank[port] = int'(bank_held);
        end
      end
      WAIT: begin
        if (engine_bank[port] != int'(bank_held)) begin
          engine_state[port] = IDLE;
        end else if ($unsigned(sync_held) >= $unsigned(engine_start[port])) begin
          if (cycle + 1 - engine_entered[port] < FETCH_BOUND) begin
            past = 0;
            repeat (3) begin
              past = entries_before(port, engine_bank[port], engine_start[port], sync_held
                                    + longint'(fastest_step() * FETCH_BOUND * (past + 3)));
            end
            engine_catching[port] = 1'b1;
            engine_settled[port]  = cycle + FETCH_BOUND * (past + 3) + 8;
            engine_state[port]    = RUN;
          end else begin
            start_cycle(port, engine_bank[port], engine_start[port] & MASK_32, cycle);
          end
        end
      end
      default: begin
        if (!engine_catching[port] && reached(s, engine_end[port])) begin
          if (cycle + 1 - engine_entered[port] < FETCH_BOUND) begin
            fail($sformatf("port %0d entry ends %0d cycles after it began, before the next is known",
                           port, cycle + 1 - engine_entered[port]));
          end
          if (engine_entry[port] < engine_last[port]) begin
            enter_entry(port, engine_entry[port] + 1, engine_end[port], cycle);
          end else if (!schedule_enable[engine_next_bank[port]][port]) begin
            engine_state[port] = IDLE;
          end else begin
            start_cycle(port, engine_next_bank[port], engine_end[port], cycle);
          end
        end
      end
    endcase
  endtask

  // ===========================================================================
  // Selection model
  // ===========================================================================

  // Hold in force for at least the holdover by the check of cycle c, which
  // then leaves Ga out of the express start time (section 13.4). The time
  // held is taken modulo 2^32, so a backward step of synchronized time
  // during a hold counts as a long hold.
  function automatic logic hold_settled(input int port, input int at, input longint holdover);
    longint held_for;
    if (!ring_held[ring(at-4)][port]) return 1'b0;
    held_for = (ring_s[ring(at-4)] - ring_rise[ring(at-4)][port]) & MASK_32;
    return held_for >= holdover;
  endfunction

  // Start time of a channel's gate check in cycle c (section 13.4), with a
  // given holdover, and for express with the value of the table or that of
  // a settled hold
  function automatic longint start_with(input int port, input int channel, input int at,
                                        input longint holdover, input logic settled);
    longint express_whole;
    longint all_whole;
    longint base;
    longint limit;
    express_whole = ceiling(ring_express[ring(at-3)][port]);
    all_whole     = ceiling(ring_all[ring(at-3)][port]);
    base          = (ring_s[ring(at-4)] + ring_lead[ring(at-4)][port]) & MASK_32;
    if (channel == 1) return later(all_whole, base);
    if (settled) return later(express_whole, base);
    limit = (base + holdover) & MASK_32;
    return later(express_whole, later(base, earlier(all_whole, limit)));
  endfunction

  // The holdover is one cycle older than s and lead
  function automatic longint start_time(input int port, input int channel, input int at);
    longint holdover;
    holdover = longint'(ring_holdover[ring(at-5)][port]);
    return start_with(port, channel, at, holdover, hold_settled(port, at, holdover));
  endfunction

  function automatic int start_term(input int port, input int channel, input int at);
    longint express_whole;
    longint all_whole;
    longint base;
    longint limit;
    longint holdover;
    express_whole = ceiling(ring_express[ring(at-3)][port]);
    all_whole     = ceiling(ring_all[ring(at-3)][port]);
    base          = (ring_s[ring(at-4)] + ring_lead[ring(at-4)][port]) & MASK_32;
    holdover      = longint'(ring_holdover[ring(at-5)][port]);
    if (channel == 1) return not_after(all_whole, base) ? 5 : 4;
    if (hold_settled(port, at, holdover)) return not_after(express_whole, base) ? 1 : 0;
    limit = (base + holdover) & MASK_32;
    if (!not_after(express_whole, later(base, earlier(all_whole, limit)))) return 0;
    if (not_after(earlier(all_whole, limit), base)) return 1;
    return not_after(all_whole, limit) ? 2 : 3;
  endfunction

  // Gate admission of class t of port p in cycle c (10.7.1)
  function automatic int gate_admits(input int port, input int traffic_class, input int at);
    int     view;
    int     queue;
    int     wire_bytes;
    longint start;
    longint bytes_per_ns;
    longint close_known;
    longint close_unknown;
    logic   admit_known;
    logic   admit_unknown;
    view  = ring(at - 4);
    queue = port * NUM_TC + traffic_class;
    if (ring_uncertain[view][port]) return MAYBE;
    if (ring_state[view][port] != RUN) return ring_hold_mask[view][port][traffic_class] ? YES : NO;
    if (!ring_mask[view][port][traffic_class]) return NO;
    if (!ring_nonempty[ring(at-1)][queue]) return NO;
    wire_bytes    = ring_wire[ring(at-1)][queue];
    start         = start_time(port, int'(shaper_preempt[ring_active[ring(at-1)]][queue]), at);
    bytes_per_ns  = ring_bpn[view][port];
    close_unknown = ring_end[view][port];
    close_known   = close_unknown;
    if (ring_next_mask[view][port][traffic_class] && !ring_next_idle[view][port]) begin
      close_known = ring_next_end[view][port];
    end
    admit_known   = longint'(wire_bytes) <= budget(close_known, start, bytes_per_ns);
    admit_unknown = longint'(wire_bytes) <= budget(close_unknown, start, bytes_per_ns);
    if (ring_age[view][port] < FETCH_BOUND && admit_known != admit_unknown) return MAYBE;
    return admit_known ? YES : NO;
  endfunction

  // Tally of guard-band decisions, by the term that set the start time
  task automatic count_terms(input int at);
    int view;
    int queue;
    int term;
    int wire_bytes;
    int channel;
    logic admitted;
    longint holdover;
    longint younger;
    longint younger_start;
    longint table_start;
    view = ring(at - 4);
    for (int port = 0; port < port_count; port++) begin
      if (ring_uncertain[view][port] || ring_state[view][port] != RUN) continue;
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        queue = port * NUM_TC + traffic_class;
        if (!ring_mask[view][port][traffic_class] || !ring_nonempty[ring(at-1)][queue]) continue;
        channel = int'(shaper_preempt[ring_active[ring(at-1)]][queue]);
        term = start_term(port, channel, at);
        wire_bytes = ring_wire[ring(at-1)][queue];
        admitted = longint'(wire_bytes) <=
            budget(ring_end[view][port], start_time(port, channel, at), ring_bpn[view][port]);
        if (admitted) term_admitted[term]++;
        else term_refused[term]++;
        if (channel == 0) begin
          younger       = longint'(ring_holdover[ring(at-4)][port]);
          younger_start = start_with(port, channel, at, younger, hold_settled(port, at, younger));
          if (admitted != (longint'(wire_bytes) <= budget(
                  ring_end[view][port], younger_start, ring_bpn[view][port]
              ))) begin
            holdover_decisive++;
          end

          // Settled hold against the value of the table
          holdover = longint'(ring_holdover[ring(at-5)][port]);
          if (ring_held[ring(at-4)][port]) held_checks++;
          if (hold_settled(port, at, holdover)) begin
            settled_checks++;
            table_start = start_with(port, channel, at, holdover, 1'b0);
            if (admitted && longint'(wire_bytes) > budget(
                    ring_end[view][port], table_start, ring_bpn[view][port]
                )) begin
              settled_decisive++;
            end
          end
        end
      end
    end
  endtask

  // Gate check of a preemptable class in cycle c with Ga moved by shift
  // nanoseconds. A close time that the fetch of the next entry leaves open
  // is not judged.
  function automatic int shifted_admits(input int port, input int traffic_class, input int at,
                                        input int wire_bytes, input longint shift);
    int     view;
    longint all_whole;
    longint base;
    longint close_time;
    view       = ring(at - 4);
    all_whole  = (ceiling(ring_all[ring(at-3)][port]) + shift) & MASK_32;
    base       = (ring_s[view] + ring_lead[view][port]) & MASK_32;
    close_time = ring_end[view][port];
    if (ring_next_mask[view][port][traffic_class] && !ring_next_idle[view][port]) begin
      if (ring_age[view][port] < FETCH_BOUND && ring_next_end[view][port] != close_time) begin
        return MAYBE;
      end
      close_time = ring_next_end[view][port];
    end
    if (longint'(wire_bytes) <= budget(close_time, later(all_whole, base), ring_bpn[view][port])) begin
      return YES;
    end
    return NO;
  endfunction

  // Preemptable heads on ports with room whose start time is Ga, and those
  // that Ga one nanosecond earlier or later turns. Each of those is tried
  // the other way in the same selection to see whether it decided it.
  task automatic judge_close(input int at, input outcome_t chosen);
    int       view;
    int       queue;
    int       wire_bytes;
    int       gate;
    int       saved;
    longint   all_whole;
    longint   base;
    outcome_t turned;
    view = ring(at - 4);
    for (int port = 0; port < port_count; port++) begin
      if (ring_uncertain[view][port] || ring_state[view][port] != RUN) continue;
      if (!gap_open[port] || !channel_room[port][1]) continue;
      all_whole = ceiling(ring_all[ring(at-3)][port]);
      base      = (ring_s[view] + ring_lead[view][port]) & MASK_32;
      if (not_after(all_whole, base)) continue;
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        queue = port * NUM_TC + traffic_class;
        if (class_channel[port][traffic_class] != 1
            || !shaper_preempt[ring_active[ring(at-1)]][queue]) continue;
        if (!ring_mask[view][port][traffic_class] || !ring_nonempty[ring(at-1)][queue]
            || !tq_nonempty[queue] || in_flight[queue][0] > 0) continue;
        if (shaper_algorithm[bank_held][queue] == ALGORITHM_CBS && credit[queue] < 0) continue;
        wire_bytes = ring_wire[ring(at-1)][queue];
        gate = shifted_admits(port, traffic_class, at, wire_bytes, 0);
        if (gate == MAYBE) continue;
        if (gate != eligible_state[port][traffic_class]) begin
          fail($sformatf("port %0d class %0d: gate check at Ga gives %0d, selection %0d", port,
                         traffic_class, gate, eligible_state[port][traffic_class]));
        end
        ga_decisions++;
        if (shifted_admits(port, traffic_class, at, wire_bytes, -1) == gate
            && shifted_admits(port, traffic_class, at, wire_bytes, 1) == gate) begin
          continue;
        end
        ga_close++;
        saved = eligible_state[port][traffic_class];
        eligible_state[port][traffic_class] = (gate == YES) ? NO : YES;
        turned = select_with(0);
        eligible_state[port][traffic_class] = saved;
        if (turned.valid != chosen.valid || (chosen.valid && (turned.port != chosen.port
            || turned.traffic_class != chosen.traffic_class
            || turned.channel != chosen.channel))) begin
          ga_close_decisive++;
        end
      end
    end
  endtask

  function automatic int and_state(input int a, input int b);
    if (a == NO || b == NO) return NO;
    if (a == MAYBE || b == MAYBE) return MAYBE;
    return YES;
  endfunction

  // Eligibility, room and start times of cycle c
  task automatic prepare_selection(input int at);
    int     queue;
    int     state;
    int     other;
    int     view;
    int     limit;
    maybe_port.delete();
    maybe_class.delete();
    view = ring(at - 4);
    for (int port = 0; port < port_count; port++) begin
      view_running[port] = ring_state[view][port] == RUN && !ring_uncertain[view][port];
      gap_open[port] = at - last_accept_port[port] > 3
          && (!view_running[port] || at - last_accept_port[port] > 8);
      if (ring_uncertain[view][port]) begin
        for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
          if (tq_nonempty[port*NUM_TC+traffic_class]) begin
            fail($sformatf("port %0d has a head while its list start is not predicted", port));
          end
        end
      end
      limit = ring_limit[ring(at-1)][port];
      for (int channel = 0; channel < channel_count; channel++) begin
        channel_room[port][channel] = ring_outstanding[ring(at-1)][port][channel] < longint'(limit)
            && port_allow[port][channel];
        start_of[port][channel] = start_time(port, channel, at);
      end
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        queue = port * NUM_TC + traffic_class;
        class_channel[port][traffic_class] = int'(shaper_preempt[bank_held][queue]);
      end
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        queue = port * NUM_TC + traffic_class;
        other = 1 - class_channel[port][traffic_class];
        state = tq_nonempty[queue] ? YES : NO;
        if (state != NO) state = and_state(state, gate_admits(port, traffic_class, at));
        if (state != NO && shaper_algorithm[bank_held][queue] == ALGORITHM_CBS
            && credit[queue] < 0) begin
          state = NO;
        end
        if (state != NO && in_flight[queue][other] > 0) state = NO;
        eligible_state[port][traffic_class] = state;
        if (state == MAYBE) begin
          maybe_port.push_back(port);
          maybe_class.push_back(traffic_class);
        end
      end
    end
    if (resync_state == MAYBE) begin
      maybe_port.push_back(-1);
      maybe_class.push_back(0);
    end
    if (maybe_port.size() > MAYBE_LIMIT) begin
      fail($sformatf("%0d undecided terms in one selection", maybe_port.size()));
    end
  endtask

  function automatic logic resolved(input int port, input int traffic_class, input int choice);
    int state;
    state = eligible_state[port][traffic_class];
    if (state != MAYBE) return state == YES;
    foreach (maybe_port[index]) begin
      if (maybe_port[index] == port && maybe_class[index] == traffic_class) return choice[index];
    end
    return 1'b0;
  endfunction

  function automatic outcome_t select_with(input int choice);
    outcome_t outcome;
    logic     in_resync;
    logic     offered    [CHANNELS];
    logic     any_class  [CHANNELS];
    logic     eligible   [NUM_TC];
    int       port;
    int       channel;
    int       chosen;
    int       algorithm;
    int       queue;
    int       start_class;
    outcome.valid = 1'b0;
    outcome.port = 0;
    outcome.channel = 0;
    outcome.traffic_class = 0;
    outcome.visit = 1'b0;
    outcome.start = 0;
    outcome.mode = 0;
    in_resync = resync_state == YES;
    foreach (maybe_port[index]) if (maybe_port[index] < 0) in_resync = choice[index];
    for (int step_index = 1; step_index <= port_count; step_index++) begin
      port = (last_winner + step_index) % port_count;
      if (!gap_open[port]) continue;
      if (in_resync && (valid_held || view_running[port])) continue;
      any_class = '{1'b0, 1'b0};
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        eligible[traffic_class] = resolved(port, traffic_class, choice);
        if (eligible[traffic_class]) any_class[class_channel[port][traffic_class]] = 1'b1;
      end
      for (int index = 0; index < channel_count; index++) begin
        offered[index] = any_class[index] && channel_room[port][index];
      end
      if (!offered[0] && !offered[1]) continue;
      channel = offered[0] ? 0 : 1;
      chosen  = -1;
      for (int traffic_class = class_count - 1; traffic_class >= 0; traffic_class--) begin
        algorithm = shaper_algorithm[bank_held][port*NUM_TC+traffic_class];
        if (chosen < 0 && eligible[traffic_class] && class_channel[port][traffic_class] == channel
            && algorithm != ALGORITHM_DRR) begin
          chosen = traffic_class;
        end
      end
      if (chosen < 0) begin
        start_class = pointer[port][channel];
        queue = port * NUM_TC + start_class;
        if (eligible[start_class] && class_channel[port][start_class] == channel
            && shaper_algorithm[bank_held][queue] == ALGORITHM_DRR && deficit[queue] >= 0) begin
          chosen = start_class;
        end else begin
          for (int offset = 1; offset <= class_count; offset++) begin
            int candidate;
            candidate = (start_class + offset) % NUM_TC;
            if (chosen < 0 && eligible[candidate] && class_channel[port][candidate] == channel
                && shaper_algorithm[bank_held][port*NUM_TC+candidate] == ALGORITHM_DRR) begin
              chosen        = candidate;
              outcome.visit = 1'b1;
            end
          end
        end
      end
      if (chosen < 0) fail("reference offered a channel without a class");
      outcome.valid         = 1'b1;
      outcome.port          = port;
      outcome.channel       = channel;
      outcome.traffic_class = chosen;
      outcome.start         = start_of[port][channel];
      outcome.mode          = int'(csr.port[port].edit_mode);
      return outcome;
    end
    return outcome;
  endfunction

  task automatic adopt(input outcome_t outcome, input int at);
    int count_offered;
    pending = outcome.valid;
    if (!outcome.valid) return;
    request_model.port          = port_t'(outcome.port);
    request_model.traffic_class = tc_t'(outcome.traffic_class);
    request_model.edit_mode     = edit_mode_t'(outcome.mode);
    request_model.channel       = 1'(outcome.channel);
    request_start               = outcome.start;
    request_visit               = outcome.visit;
    last_winner                 = outcome.port;
    select_cycle_of_request     = at;
    selections++;
    channel_selections[outcome.channel]++;
    if (outcome.visit) drr_visits[outcome.channel]++;
    if (outcome.visit && outcome.traffic_class <= pointer[outcome.port][outcome.channel]) begin
      drr_wraps[outcome.channel]++;
    end
    if (outcome.channel == 0) begin
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        if (eligible_state[outcome.port][traffic_class] == YES
            && class_channel[outcome.port][traffic_class] == 1
            && channel_room[outcome.port][1]) begin
          express_first++;
          break;
        end
      end
    end
    count_offered = 0;
    for (int port = 0; port < port_count; port++) begin
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        if (eligible_state[port][traffic_class] == YES && gap_open[port]
            && channel_room[port][class_channel[port][traffic_class]]) begin
          count_offered++;
          break;
        end
      end
    end
    if (count_offered > 2) crowded_selections++;
  endtask

  // Candidates of one selection; all equal unless the specification leaves
  // a term open
  task automatic select_now(input int at);
    outcome_t outcome;
    logic     known;
    prepare_selection(at);
    candidates.delete();
    for (int choice = 0; choice < (1 << maybe_port.size()); choice++) begin
      outcome = select_with(choice);
      known   = 1'b0;
      foreach (candidates[index]) begin
        if (candidates[index].valid == outcome.valid && (!outcome.valid
            || (candidates[index].port == outcome.port
            && candidates[index].traffic_class == outcome.traffic_class
            && candidates[index].channel == outcome.channel))) begin
          if (outcome.valid && candidates[index].visit != outcome.visit) begin
            fail("undecided terms change the DRR visit of one choice");
          end
          known = 1'b1;
        end
      end
      if (!known) candidates.push_back(outcome);
    end
    if (candidates.size() == 1) begin
      if (maybe_port.size() == 0) judge_close(at, candidates[0]);
      adopt(candidates[0], at);
      deciding = 1'b0;
    end else begin
      deciding = 1'b1;
      ambiguous_selections++;
    end
  endtask

  // The request shown in the cycle after an undecided selection picks the
  // candidate that the design took
  task automatic resolve_selection(input int at);
    logic found;
    found = 1'b0;
    if (!enable_held) fail("undecided selection withdrawn before it was shown");
    foreach (candidates[index]) begin
      if (!found && candidates[index].valid == dequeue_valid && (!dequeue_valid
          || (int'(dequeue.port) == candidates[index].port
          && int'(dequeue.traffic_class) == candidates[index].traffic_class
          && int'(dequeue.channel) == candidates[index].channel))) begin
        adopt(candidates[index], at - 1);
        found = 1'b1;
      end
    end
    if (!found) begin
      foreach (candidates[index]) begin
        $display("candidate %0d: valid %0d port %0d channel %0d class %0d", index,
                 candidates[index].valid, candidates[index].port, candidates[index].channel,
                 candidates[index].traffic_class);
      end
      fail($sformatf("request valid %0d port %0d channel %0d class %0d is none of %0d candidates",
                     dequeue_valid, dequeue.port, dequeue.channel, dequeue.traffic_class,
                     candidates.size()));
    end
    deciding = 1'b0;
  endtask

  // ===========================================================================
  // One clock edge
  // ===========================================================================

  task automatic snapshot();
    int     slot;
    int     mask;
    longint end_time;
    bit     idle;
    int     queue;
    slot = ring(cycle);
    ring_s[slot]      = sync_held & MASK_32;
    ring_active[slot] = int'(bank_held);
    for (int port = 0; port < port_count; port++) begin
      // The level shown is taken, because check_outputs holds it to the
      // gate engine and the specification leaves it open while a list
      // catches up
      if (hold_request[port] && !hold_before[port]) hold_rise[port] = sync_held & MASK_32;
      ring_held[slot][port] = hold_request[port];
      ring_rise[slot][port] = hold_rise[port];
      next_entry(port, mask, end_time, idle);
      ring_state[slot][port]     = engine_state[port];
      ring_uncertain[slot][port] = engine_catching[port];
      ring_mask[slot][port]      = engine_mask[port];
      ring_hold[slot][port]      = engine_hold[port];
      ring_end[slot][port]       = engine_end[port];
      ring_next_mask[slot][port] = mask;
      ring_next_end[slot][port]  = end_time;
      ring_next_idle[slot][port] = idle;
      ring_age[slot][port]       = cycle - engine_entered[port];
      ring_hold_mask[slot][port] = timing_hold_mask[engine_bank[port]][port];
      ring_lead[slot][port]      = timing_lead[engine_bank[port]][port];
      ring_npb[slot][port]       = timing_npb[engine_bank[port]][port];
      ring_bpn[slot][port]       = timing_bpn[engine_bank[port]][port];
      ring_express[slot][port]   = express_free[port];
      ring_all[slot][port]       = all_free[port];
      ring_limit[slot][port]     = int'(csr.port[port].byte_limit);
      ring_holdover[slot][port]  = int'(csr.port[port].holdover);
      for (int channel = 0; channel < channel_count; channel++) begin
        ring_outstanding[slot][port][channel] = outstanding[port][channel];
      end
    end
    for (queue = 0; queue < queue_count; queue++) begin
      ring_nonempty[slot][queue] = tq_nonempty[queue];
      ring_wire[slot][queue] = edited_length(csr.port[queue/NUM_TC].edit_mode, int'(
                                             tq_head[queue].length), tq_head[queue].tag_present)
          + 20;
    end
  endtask

  task automatic check_outputs();
    int   view;
    logic expected_hold;
    if (dequeue_valid !== (pending && enable_held)) begin
      fail($sformatf("dequeue_valid %b, reference expects %b", dequeue_valid,
                     pending && enable_held));
    end
    if (dequeue_valid && dequeue !== request_model) begin
      fail($sformatf(
           "request port %0d class %0d mode %0d channel %0d, reference expects port %0d class %0d mode %0d channel %0d",
           dequeue.port, dequeue.traffic_class, dequeue.edit_mode, dequeue.channel,
           request_model.port, request_model.traffic_class, request_model.edit_mode,
           request_model.channel));
    end
    checks++;
    view = ring(cycle - 5);
    for (int port = 0; port < port_count; port++) begin
      if (cycle < 5 || ring_uncertain[view][port]) begin
        if (cycle >= 5) uncertain_hold_cycles++;
        if (cycle < 5 && hold_request[port] !== 1'b0) fail("hold_request high after reset");
        continue;
      end
      expected_hold = ring_state[view][port] == RUN && ring_hold[view][port];
      if (hold_request[port] !== expected_hold) begin
        fail($sformatf("hold_request of port %0d is %b, reference expects %b (state %0d, entry hold %0d)",
                       port, hold_request[port], expected_hold, ring_state[view][port],
                       ring_hold[view][port]));
      end
      if (expected_hold) hold_cycles++;
      if (gate_bank[port] !== 1'(engine_bank[port])) begin
        fail($sformatf("gate_bank of port %0d is %b, reference expects %0d", port, gate_bank[port],
                       engine_bank[port]));
      end
    end
    checks++;
  endtask

  task automatic check_table();
    logic expected_done;
    expected_done = table_taken >= 0 && cycle == table_taken + 3;
    if (debug && (tbl_req.valid || tbl_rsp.done)) begin
      $display("cycle %0d table valid %0d done %0d taken %0d", cycle, tbl_req.valid, tbl_rsp.done,
               table_taken);
    end
    if (tbl_rsp.done !== expected_done) begin
      fail($sformatf("tbl_rsp.done %b, expected %b", tbl_rsp.done, expected_done));
    end
    if (expected_done) begin
      if (!table_request.write && table_expected_known && tbl_rsp.rdata !== table_expected) begin
        fail($sformatf("table read of %0d index %0d returned %h, expected %h",
                       table_request.table_id, table_request.index, tbl_rsp.rdata,
                       table_expected));
      end
      if (table_request.write && tbl_rsp.rdata !== '0) fail("table write answered with data");
      checks++;
      table_answers++;
    end
  endtask

  task automatic step();
    logic   accept;
    logic   advanced;
    logic   backlogged;
    logic   charged;
    int     algorithm;
    int     port;
    int     channel;
    int     queue;
    int     age;
    longint s;
    longint grown;
    longint base;
    logic   updated_express [PORTS];
    logic   updated_all     [PORTS];
    logic   taken;

    cycle++;
    if (cycle > WATCHDOG) fail("cycle watchdog expired");
    s = sync_held & MASK_32;
    snapshot();
    if (deciding) resolve_selection(cycle);
    check_outputs();
    check_table();
    if (debug && dequeue_valid) begin
      $display("cycle %0d request port %0d channel %0d class %0d ready %0d", cycle, dequeue.port,
               dequeue.channel, dequeue.traffic_class, dequeue_ready);
    end

    // Selection
    accept = dequeue_valid && dequeue_ready;
    if (enable_held && !pending) begin
      select_now(cycle);
      count_terms(cycle);
    end else if (!enable_held) begin
      if (pending) withdrawals++;
      pending = 1'b0;
    end else if (accept) begin
      pending = 1'b0;
    end
    for (port = 0; port < port_count; port++) begin
      for (channel = 0; channel < CHANNELS; channel++) begin
        for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
          if (tq_nonempty[port*NUM_TC+traffic_class]
              && class_channel[port][traffic_class] == channel) begin
            if (ring_outstanding[ring(cycle-1)][port][channel]
                >= longint'(ring_limit[ring(cycle-1)][port])) begin
              limit_blocks[channel]++;
            end else if (!port_allow[port][channel]) begin
              allow_blocks[channel]++;
            end
            break;
          end
        end
      end
    end

    // Acceptance
    if (accept) begin
      flight_t     flight;
      record_t     record;
      cht_tx_rec_t head;
      port  = int'(dequeue.port);
      queue = port * NUM_TC + int'(dequeue.traffic_class);
      if (queue_model[queue].size() == 0 || cycle < hide_until[queue]) begin
        fail($sformatf("dequeue of queue %0d without a head", queue));
      end
      if (last_accept_any >= cycle - 1) fail("two dequeues accepted in consecutive cycles");
      head                 = queue_model[queue].pop_front();
      hide_until[queue]    = cycle + 1 + $urandom_range(1, 4);
      flight.port          = port;
      flight.channel       = int'(request_model.channel);
      flight.queue         = queue;
      flight.accept_cycle  = cycle;
      flight.edited        = edited_length(request_model.edit_mode, int'(head.length),
                                           head.tag_present);
      flight.wire_bytes    = flight.edited + 20;
      flight.start         = request_start;
      flight.npb           = 0;
      flights.push_back(flight);
      last_accept_port[port]   = cycle;
      last_accept_queue[queue] = cycle;
      last_wire_queue[queue]   = flight.wire_bytes;
      last_accept_any          = cycle;
      in_flight[queue][flight.channel]++;
      sent_class[port][flight.channel].push_back(queue);
      mac_queue[port][flight.channel].push_back('{flight.edited,
                                                 cycle + $urandom_range(loop_min, loop_max)});
      if (request_visit) begin
        pointer[port][flight.channel] = int'(dequeue.traffic_class);
      end
      record.port          = port;
      record.channel       = flight.channel;
      record.traffic_class = int'(dequeue.traffic_class);
      record.select_cycle  = select_cycle_of_request;
      record.accept_cycle  = cycle;
      record.sync_ns       = s;
      records.push_back(record);
    end

    // A frame stays in flight through the cycle of its frame_sent pulse
    for (port = 0; port < port_count; port++) begin
      for (channel = 0; channel < CHANNELS; channel++) begin
        if (frame_sent[port][channel]) begin
          if (sent_class[port][channel].size() == 0) fail("frame_sent without a frame in flight");
          queue = sent_class[port][channel].pop_front();
          last_sent[queue][channel] = cycle;
          in_flight[queue][channel]--;
        end
      end
    end

    // Credits and deficits
    advanced = now_before != now_before_2;
    for (queue = 0; queue < queue_count; queue++) begin
      longint floor_credit;
      longint ceiling_credit;
      floor_credit   = -(shaper_lo[bank_held][queue] << 16);
      ceiling_credit = shaper_hi[bank_held][queue] << 16;
      algorithm  = shaper_algorithm[bank_held][queue];
      age        = cycle - last_accept_queue[queue];
      backlogged = ring_nonempty[ring(cycle-1)][queue] || (age >= 2 && age <= 4);
      charged    = age == 2;
      if (algorithm != ALGORITHM_CBS) begin
        credit[queue] = 0;
      end else begin
        grown = credit[queue] + (advanced ? shaper_slope[bank_held][queue] : 0);
        if (charged) begin
          grown = grown - (longint'(last_wire_queue[queue]) << 16);
          if (grown < floor_credit) grown = floor_credit;
        end else if (backlogged) begin
          if (grown > ceiling_credit) grown = ceiling_credit;
        end else if (credit[queue] < 0) begin
          if (grown > 0) grown = 0;
        end else begin
          grown = 0;
        end
        credit[queue] = grown;
      end
      if (algorithm != ALGORITHM_DRR || !backlogged) begin
        deficit[queue] = 0;
      end else begin
        if (accept && request_visit && queue == int'(dequeue.port) * NUM_TC
            + int'(dequeue.traffic_class)) begin
          deficit[queue] = saturate(deficit[queue] + shaper_quantum[bank_held][queue]);
        end
        if (charged) deficit[queue] = saturate(deficit[queue] - longint'(last_wire_queue[queue]));
      end
    end

    // Outstanding counts
    for (port = 0; port < port_count; port++) begin
      for (channel = 0; channel < CHANNELS; channel++) begin
        outstanding[port][channel] -= longint'(mac_bytes[port][channel]);
      end
    end
    foreach (flights[index]) begin
      age = cycle - flights[index].accept_cycle;
      if (age == 2) begin
        outstanding[flights[index].port][flights[index].channel] += flights[index].edited;
        flights[index].npb = ring_npb[ring(cycle)][flights[index].port];
      end
    end
    for (port = 0; port < port_count; port++) begin
      for (channel = 0; channel < CHANNELS; channel++) begin
        if (outstanding[port][channel] < 0) fail("MAC model reported bytes never dequeued");
      end
    end

    // Rebase of the projections after a step of synchronized time
    if (resync_state != NO && rebase_cycle < 0 && valid_held && !dequeue_valid
        && last_accept_any < cycle - 5) begin
      rebase_cycle = cycle;
    end
    for (port = 0; port < port_count; port++) begin
      updated_express[port] = 1'b0;
      updated_all[port]     = 1'b0;
      if (rebase_cycle >= 0 && cycle == rebase_cycle + 1 + port) begin
        rebase_express[port] = rebased(s, ring_lead[ring(cycle)][port],
                                       ring_outstanding[ring(cycle)][port][0],
                                       ring_npb[ring(cycle)][port]);
        rebase_all[port] = rebased(s, ring_lead[ring(cycle)][port],
                                   ring_outstanding[ring(cycle)][port][0]
                                   + ring_outstanding[ring(cycle)][port][1],
                                   ring_npb[ring(cycle)][port]);
        if (ring_outstanding[ring(cycle)][port][0] > 0
            && ring_outstanding[ring(cycle)][port][1] > 0) begin
          rebases_with_preempt++;
        end
      end
    end
    if (debug && rebase_cycle == cycle) $display("cycle %0d rebase starts", cycle);

    // Projections of the next cycle
    foreach (flights[index]) begin
      if (cycle - flights[index].accept_cycle != 5 || resync_state != NO) continue;
      port  = flights[index].port;
      grown = longint'(flights[index].wire_bytes) * flights[index].npb;
      base  = ring_all[ring(cycle-1)][port];
      if (!not_after(flights[index].start, ceiling(base))) base = flights[index].start << 16;
      all_free[port]    = (base + grown) & MASK_48;
      updated_all[port] = 1'b1;
      if (flights[index].channel == 0) begin
        base = ring_express[ring(cycle-1)][port];
        if (!not_after(flights[index].start, ceiling(base))) base = flights[index].start << 16;
        express_free[port]    = (base + grown) & MASK_48;
        updated_express[port] = 1'b1;
      end
    end
    for (port = 0; port < port_count; port++) begin
      if (rebase_cycle >= 0 && cycle == rebase_cycle + 5 + port) begin
        express_free[port]    = rebase_express[port];
        all_free[port]        = rebase_all[port];
        updated_express[port] = 1'b1;
        updated_all[port]     = 1'b1;
      end
      if (!updated_express[port] && stale(ceiling(express_free[port]), s)) begin
        express_free[port] = s << 16;
      end
      if (!updated_all[port]) begin
        if (hold_before[port]) begin
          all_free[port] = (all_free[port] + (((s - s_before) & MASK_32) << 16)) & MASK_48;
          if (!stale(ceiling(all_free[port]), s)) hold_advances++;
        end else if (stale(ceiling(all_free[port]), s)) begin
          all_free[port] = s << 16;
        end
      end
    end
    while (flights.size() != 0 && cycle - flights[0].accept_cycle >= 5) void'(flights.pop_front());

    // Resync of the next cycle
    if (!valid_held) begin
      resync_state = YES;
      rebase_cycle = -1;
    end else if (rebase_cycle >= 0) begin
      if (cycle + 1 < rebase_cycle + port_count + 8) resync_state = YES;
      else if (cycle + 1 == rebase_cycle + port_count + 8) resync_state = MAYBE;
      else begin
        resync_state = NO;
        rebase_cycle = -1;
      end
    end

    // Gate engines
    for (port = 0; port < port_count; port++) engine_step(port);

    // Table requests, taken in this cycle and in force from the next
    taken = tbl_req.valid && (table_taken < 0 || cycle > table_taken + 3)
        && (tbl_req.table_id == TBL_SHAPER || tbl_req.table_id == TBL_GATE);
    if (taken) begin
      table_taken   = cycle;
      table_request = tbl_req;
      table_peek(tbl_req, table_expected, table_expected_known);
      if (tbl_req.write) table_apply(tbl_req);
    end

    // Inputs as the unit registers them
    enable_held  = enable;
    bank_held    = csr.active_bank;
    s_before     = s;
    sync_held    = longint'(sync_time);
    valid_held   = sync_time_valid;
    now_before_2 = now_before;
    now_before   = longint'(now);
    hold_before  = hold_request;

    drive_next();
  endtask

  // ===========================================================================
  // Stimulus of the next cycle
  // ===========================================================================

  // Classes 1 and 2 of the tailored port get a head only when the port can
  // take it in the check of cycle + 2, whose inputs are all known here.
  // While the view holds the MAC, one head of random length fills the
  // channel. After the release, once the hold has been low for 4 cycles,
  // both get a head: class 2 one byte above the budget of Ga and class 1 at
  // it, so that Ga one nanosecond later refuses both and one earlier admits
  // class 2.
  task automatic tailor_heads();
    int          port;
    int          low;
    int          high;
    int          at;
    int          view;
    longint      all_whole;
    longint      base;
    longint      close_time;
    longint      bytes;
    cht_tx_rec_t head;
    port = tailored_port;
    low  = port * NUM_TC + 1;
    high = port * NUM_TC + 2;
    at   = cycle + 2;
    view = ring(at - 4);
    if (queue_model[low].size() != 0 || queue_model[high].size() != 0) return;
    if (pending || deciding || at - last_accept_port[port] <= 8) return;
    if (outstanding[port][1] >= longint'(csr.port[port].byte_limit)) return;
    if (ring_state[view][port] != RUN || ring_uncertain[view][port]) return;
    if (!ring_mask[view][port][1] || !ring_mask[view][port][2]) return;
    head.marked      = 1'b0;
    head.tag_present = 1'($urandom_range(1));
    head.t1          = $urandom;

    // Fill during the hold
    if (ring_hold[view][port]) begin
      head.id     = desc_id_t'(next_id);
      head.length = len_t'($urandom_range(64, 300));
      next_id++;
      queue_model[(fill_heads % 2 == 0) ? low : high].push_back(head);
      fill_heads++;
      return;
    end

    // Bracket after the release
    for (int back = 1; back <= 4; back++) begin
      if (ring_held[ring(cycle-back)][port]) return;
    end
    all_whole = ceiling(ring_all[ring(at-3)][port]);
    base      = (ring_s[view] + ring_lead[view][port]) & MASK_32;
    if (!not_after(base, (all_whole - 1) & MASK_32)) return;
    close_time = ring_end[view][port];
    if (ring_next_mask[view][port][1] && !ring_next_idle[view][port]) begin
      if (ring_age[view][port] < FETCH_BOUND && ring_next_end[view][port] != close_time) return;
      close_time = ring_next_end[view][port];
    end
    bytes = budget(close_time, all_whole, ring_bpn[view][port]);
    if (bytes < 84 || bytes > 1541) return;
    head.id     = desc_id_t'(next_id);
    head.length = len_t'(bytes + 1 - 20);
    queue_model[high].push_back(head);
    head.id     = desc_id_t'(next_id + 1);
    head.length = len_t'(bytes - 20);
    queue_model[low].push_back(head);
    next_id += 2;
    bracket_heads++;
    if (bracket_low_bytes < 0 || bytes < bracket_low_bytes) bracket_low_bytes = int'(bytes);
    if (bytes > bracket_high_bytes) bracket_high_bytes = int'(bytes);
  endtask

  task automatic drive_next();
    logic        [NUM_TQ-1:0]                    shown;
    cht_tx_rec_t [NUM_TQ-1:0]                    heads;
    logic        [ PORTS-1:0][CHANNELS-1:0][3:0] beats;
    logic        [ PORTS-1:0][CHANNELS-1:0]      ended;
    logic        [ PORTS-1:0][CHANNELS-1:0]      allow;
    logic                                        express_busy;
    int                                          take;
    int                                          advance;

    // Arrivals
    for (int queue = 0; queue < queue_count; queue++) begin
      if (queue_model[queue].size() < queue_depth[queue]
          && $urandom_range(999) < arrival_per_mille[queue]) begin
        cht_tx_rec_t head;
        head.id          = desc_id_t'(next_id);
        head.t1          = $urandom;
        head.length      = len_t'($urandom_range(length_low[queue], length_high[queue]));
        head.marked      = 1'b0;
        head.tag_present = $urandom_range(99) < tagged_percent;
        next_id++;
        queue_model[queue].push_back(head);
      end
    end

    if (tailoring) tailor_heads();

    // Queue manager outputs, assigned as whole vectors
    for (int queue = 0; queue < queue_count; queue++) begin
      shown[queue] = queue_model[queue].size() != 0 && cycle + 1 >= hide_until[queue];
      heads[queue] = shown[queue] ? queue_model[queue][0] : cht_tx_rec_t'($urandom);
    end
    tq_nonempty <= shown;
    tq_head     <= heads;

    // MAC beats of the next cycle, reported one cycle after them
    beats = '0;
    ended = '0;
    for (int port = 0; port < port_count; port++) begin
      express_busy = 1'b0;
      for (int channel = 0; channel < channel_count; channel++) begin
        take = 0;
        if (mac_queue[port][channel].size() != 0
            && mac_queue[port][channel][0].ready_cycle <= cycle + 1
            && $urandom_range(99) < beat_percent[port][channel]
            && !(channel == 1 && (hold_request[port] || (mac_interleave && express_busy)))) begin
          take = (mac_queue[port][channel][0].bytes_left < 8) ?
              mac_queue[port][channel][0].bytes_left : 8;
          mac_queue[port][channel][0].bytes_left -= take;
          if (mac_queue[port][channel][0].bytes_left == 0) begin
            void'(mac_queue[port][channel].pop_front());
            ended[port][channel] = 1'b1;
          end
        end
        if (channel == 0) begin
          express_busy = mac_queue[port][0].size() != 0
              && mac_queue[port][0][0].ready_cycle <= cycle + 1;
        end
        beats[port][channel] = 4'(take);
      end
    end
    mac_bytes   <= beats_shown;
    frame_sent  <= ended;
    beats_shown = beats;

    // Queue manager full for random stretches, and always at 8 frames in
    // flight, which it counts to the cycle after the frame_sent pulse
    for (int port = 0; port < port_count; port++) begin
      for (int channel = 0; channel < channel_count; channel++) begin
        if (allow_percent[channel] >= 100) begin
          allow_open[port][channel] = 1'b1;
        end else if (allow_hold[port][channel] > 0) begin
          allow_hold[port][channel]--;
        end else begin
          allow_open[port][channel] = $urandom_range(99) < allow_percent[channel];
          allow_hold[port][channel] = $urandom_range(1, 40);
        end
        allow[port][channel] = allow_open[port][channel]
            && sent_class[port][channel].size() + int'(frame_sent[port][channel]) < 8;
      end
    end
    port_allow <= allow;

    if ($urandom_range(99) < mode_change_percent) begin
      csr.port[$urandom_range(port_count-1)].edit_mode <= 2'($urandom);
    end
    dequeue_ready <= $urandom_range(99) < ready_percent;
    if ($urandom_range(99) >= now_stall_percent) now <= now + 1'b1;
    advance = NS_PER_CYCLE;
    if (sync_extra_percent > 0) begin
      if ($urandom_range(99) < sync_extra_percent) begin
        advance++;
        extra_steps++;
      end
    end
    sync_time       <= sync_time + SYNC_W'(advance) + SYNC_W'(sync_jump);
    sync_time_valid <= sync_drop == 0;
    if (sync_drop > 0) sync_drop--;
    sync_jump = 0;
  endtask

  // The reference runs on every edge once reset is released. Cases wait
  // on falling edges, after the reference has taken the rising one.
  logic model_running;

  always @(posedge clk) begin
    if (model_running) step();
  end

  task automatic run_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic run_until(input longint sync_ns);
    while (longint'(sync_time) < sync_ns) @(negedge clk);
  endtask

  // ===========================================================================
  // Table bus
  // ===========================================================================

  // The reference checks the answer, including the data of a read
  task automatic table_access(input logic write, input table_e table_id, input logic bank,
                              input int index, input logic [TBL_DATA_W-1:0] data);
    int           waited;
    cht_tbl_req_t request;
    request.valid    = 1'b1;
    request.write    = write;
    request.table_id = table_id;
    request.bank     = bank;
    request.index    = TBL_INDEX_W'(index);
    request.wdata    = data;
    @(negedge clk);
    tbl_req       = request;
    table_answers = 0;
    waited        = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 10) fail("table request not answered");
    end while (table_answers == 0);
    tbl_req = '0;
  endtask

  task automatic table_write(input table_e table_id, input logic bank, input int index,
                             input logic [TBL_DATA_W-1:0] data);
    table_access(1'b1, table_id, bank, index, data);
  endtask

  task automatic table_read(input table_e table_id, input logic bank, input int index);
    table_access(1'b0, table_id, bank, index, '0);
  endtask

  function automatic logic [TBL_DATA_W-1:0] shaper_word(
      input int algorithm, input logic preempt, input int slope, input int hi_credit,
      input int lo_credit, input int quantum);
    logic [TBL_DATA_W-1:0] word;
    word         = '0;
    word[1:0]    = 2'(algorithm);
    word[2]      = preempt;
    word[55:32]  = 24'(slope);
    word[79:64]  = 16'(hi_credit);
    word[95:80]  = 16'(lo_credit);
    word[111:96] = 16'(quantum);
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] entry_word(input int mask, input logic hold,
                                                       input int interval);
    logic [TBL_DATA_W-1:0] word;
    word        = '0;
    word[7:0]   = 8'(mask);
    word[8]     = hold;
    word[63:32] = 32'(interval);
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] schedule_word(
      input longint base_time, input int cycle_time, input int last_entry, input logic list_enable);
    logic [TBL_DATA_W-1:0] word;
    word        = '0;
    word[63:0]  = 64'(base_time);
    word[95:64] = 32'(cycle_time);
    word[99:96] = 4'(last_entry);
    word[100]   = list_enable;
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] timing_word(
      input int hold_mask, input int lead, input longint ns_per_byte = RESET_NS_PER_BYTE,
      input longint bytes_per_ns = RESET_BYTES_PER_NS);
    logic [TBL_DATA_W-1:0] word;
    word         = '0;
    word[7:0]    = 8'(hold_mask);
    word[47:32]  = 16'(lead);
    word[87:64]  = 24'(ns_per_byte);
    word[111:96] = 16'(bytes_per_ns);
    return word;
  endfunction

  task automatic shaper_both(input int port, input int traffic_class,
                             input logic [TBL_DATA_W-1:0] word);
    for (int bank = 0; bank < 2; bank++) begin
      table_write(TBL_SHAPER, 1'(bank), port * NUM_TC + traffic_class, word);
    end
  endtask

  task automatic swap_banks();
    @(negedge clk);
    csr.active_bank = !csr.active_bank;
  endtask

  // A swap away from the entry changes of every running list, because the
  // specification does not say whether the bank of the next cycle is taken
  // in the cycle that enters the last entry or in the one after
  task automatic quiet_swap();
    logic quiet;
    do begin
      quiet = 1'b1;
      for (int port = 0; port < port_count; port++) begin
        if (engine_state[port] == RUN && (cycle - engine_entered[port] < 3
            || reached((sync_held & MASK_32) + 5 * fastest_step(), engine_end[port]))) begin
          quiet = 1'b0;
        end
      end
      if (!quiet) run_cycles(1);
    end while (!quiet);
    swap_banks();
  endtask

  // Step synchronized time by delta ns, with the valid bit low while the
  // new time is first shown
  task automatic sync_step(input longint delta);
    @(negedge clk);
    sync_jump = delta;
    sync_drop = 1;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Traffic helpers
  // ===========================================================================

  task automatic traffic(input int port, input int traffic_class, input int per_mille,
                         input int low, input int high);
    int queue;
    queue                    = port * NUM_TC + traffic_class;
    arrival_per_mille[queue] = per_mille;
    length_low[queue]        = low;
    length_high[queue]       = high;
  endtask

  task automatic stop_traffic();
    for (int queue = 0; queue < queue_count; queue++) arrival_per_mille[queue] = 0;
  endtask

  // MAC pace of one channel at about the port's line rate
  function automatic int line_percent();
    return FAST_LINE ? 32 : 8;
  endfunction

  // A random list of 2 to 4 entries whose neighbours, the last and the
  // first included, open no class in common, so the close time of a
  // check never depends on when the next entry was fetched
  task automatic random_list(input int port, input int bank, input longint base,
                             input logic hold_bits, input int classes);
    int masks    [4];
    int intervals[4];
    int count;
    int total;
    count = $urandom_range(2, 4);
    total = 0;
    for (int entry = 0; entry < count; entry++) begin
      masks[entry] = int'($urandom) & classes;
      if (entry > 0) masks[entry] &= ~masks[entry-1];
      if (entry == count - 1) masks[entry] &= ~masks[0];
      intervals[entry] = SCALE * $urandom_range(128, 1500);
      total += intervals[entry];
      table_write(TBL_GATE, 1'(bank), port * 32 + entry, entry_word(
                  masks[entry], hold_bits && $urandom_range(1), intervals[entry]));
    end
    table_write(TBL_GATE, 1'(bank), port * 32 + 17, timing_word(int'($urandom) & classes,
                                                                 $urandom_range(0, 300)));
    table_write(TBL_GATE, 1'(bank), port * 32 + 16, schedule_word(base, total, count - 1, 1'b1));
  endtask

  function automatic int count_records(input int port, input int channel,
                                       input int traffic_class, input int from_cycle);
    int total = 0;
    foreach (records[index]) begin
      if (records[index].port == port && records[index].channel == channel
          && records[index].traffic_class == traffic_class
          && records[index].accept_cycle >= from_cycle) begin
        total++;
      end
    end
    return total;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  // Every figure is predicted by the reference above from the rules of the
  // specification. The cases only shape the traffic and the tables, and
  // demand that the situation each one is written for did occur.

  // Two channels with random classes and no gate lists: express first,
  // byte limits, port_allow and DRR pointers per channel
  task automatic case_channels();
    for (int port = 0; port < port_count; port++) begin
      csr.port[port].byte_limit = 16'($urandom_range(64, 2500));
      for (int channel = 0; channel < channel_count; channel++) begin
        beat_percent[port][channel] = $urandom_range(15, 100);
      end
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        int algorithm;
        algorithm = ($urandom_range(2) == 0) ? 0 : ($urandom_range(3) == 0 ? 1 : 2);
        shaper_both(port, traffic_class, shaper_word(algorithm, 1'($urandom), 24'h00_4000,
                                                     3000, 3000, $urandom_range(100, 2500)));
        traffic(port, traffic_class, $urandom_range(1, 12), 64, ($urandom_range(3) == 0) ? 1522 :
                                                                200);
      end
    end
    allow_percent  = '{70, 70};
    ready_percent  = 80;
    mac_interleave = 1'b0;
    @(negedge clk);
    enable = 1'b1;
    run_cycles(30000);
    check(express_first > 50, $sformatf(
          "express chosen over an offered preemptable channel %0d times", express_first));
    check(channel_selections[1] > 500, "too few preemptable selections");
    check(limit_blocks[0] > 100 && limit_blocks[1] > 100, "byte limit held back too few channels");
    check(allow_blocks[0] > 100 && allow_blocks[1] > 100, "port_allow held back too few channels");
    check(drr_visits[0] > 20 && drr_visits[1] > 20, "too few DRR visits on a channel");
    check(drr_wraps[0] > 0 && drr_wraps[1] > 0, "no DRR visit past class 7 on a channel");
  endtask

  // One port with preemptable traffic only, three ports with express
  // windows at the same times. The round robin must give the first port
  // its turn inside every window.
  task automatic case_round_robin();
    localparam int USED = 4;
    longint base;
    int     window;
    int     served[USED];
    int     window_start;
    int     cycle_time;
    window     = 1000 * SCALE;
    cycle_time = 2 * window;
    base       = longint'(sync_time) + 3000;
    for (int port = 0; port < USED; port++) begin
      csr.port[port].byte_limit = 16'd3000;
      beat_percent[port]        = '{100, 100};
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        shaper_both(port, traffic_class, shaper_word(0, port == 0, 0, 0, 0, 0));
        traffic(port, traffic_class, 300, 64, 128);
      end
      if (port != 0) begin
        table_write(TBL_GATE, 1'b0, port * 32, entry_word(8'hFF, 1'b0, window));
        table_write(TBL_GATE, 1'b0, port * 32 + 1, entry_word(8'h00, 1'b0, window));
        table_write(TBL_GATE, 1'b0, port * 32 + 17, timing_word(8'h00, 40));
        table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(base, cycle_time, 1, 1'b1));
      end
    end
    @(negedge clk);
    enable = 1'b1;
    for (int list_cycle = 0; list_cycle < 8; list_cycle++) begin
      run_until(base + list_cycle * cycle_time);
      window_start = records.size();
      run_until(base + list_cycle * cycle_time + window);
      served = '{0, 0, 0, 0};
      for (int index = window_start; index < records.size(); index++) begin
        if (records[index].port < USED) served[records[index].port]++;
      end
      $display("round_robin: window %0d served %0d %0d %0d %0d", list_cycle, served[0],
               served[1], served[2], served[3]);
      for (int port = 1; port < USED; port++) begin
        check(served[0] + 1 >= served[port], $sformatf(
              "window %0d: preemptable port served %0d times, express port %0d %0d times",
              list_cycle, served[0], port, served[port]));
      end
      check(served[1] >= 5, $sformatf("window %0d: express port 1 served %0d times", list_cycle,
                                      served[1]));
    end
    check(crowded_selections >= 8, "too few selections among three or more ports");
  endtask

  // Class 5 of port 0 is preemptable in bank 0 and express in bank 1, and
  // class 2 (preemptable) and class 6 (express) keep both channels busy.
  // Each swap moves class 5 while its frames are in flight on the old
  // channel, which the slow MACs keep for a long time.
  task automatic case_swap();
    int moved;
    int delay;
    int worst;
    int last_end;
    int swap_cycle;
    int old_channel;
    int busy_swaps;
    int prompt;
    csr.port[0].byte_limit = 16'd1200;
    beat_percent[0]        = '{50, 40};
    mac_interleave         = 1'b0;
    table_write(TBL_SHAPER, 1'b0, 5, shaper_word(0, 1'b1, 0, 0, 0, 0));
    table_write(TBL_SHAPER, 1'b1, 5, shaper_word(0, 1'b0, 0, 0, 0, 0));
    shaper_both(0, 2, shaper_word(0, 1'b1, 0, 0, 0, 0));
    shaper_both(0, 6, shaper_word(0, 1'b0, 0, 0, 0, 0));
    traffic(0, 5, 20, 64, 300);
    traffic(0, 2, 200, 64, 300);
    traffic(0, 6, 5, 64, 300);
    for (int port = 1; port < PORTS; port++) begin
      traffic(port, 7, 4, 64, 100);
      shaper_both(port, 7, shaper_word(0, 1'(port % 2), 0, 0, 0, 0));
    end
    @(negedge clk);
    enable = 1'b1;
    run_cycles(500);
    worst      = 0;
    moved      = 0;
    busy_swaps = 0;
    prompt     = 0;
    for (int trial = 0; trial < 30; trial++) begin
      old_channel = int'(csr.active_bank == 1'b0);
      while (in_flight[5][old_channel] == 0) run_cycles(1);
      if (in_flight[(old_channel == 1) ? 2 : 6][old_channel] > 0) busy_swaps++;
      swap_banks();
      swap_cycle = cycle;
      run_cycles(400 + $urandom_range(200));

      // Frames of class 5 on the new channel: none while the old one still
      // carried one, and the first within the bound once it could go
      last_end = -1;
      foreach (records[index]) begin
        if (records[index].port != 0 || records[index].traffic_class != 5
            || records[index].accept_cycle <= swap_cycle) begin
          continue;
        end
        if (records[index].channel == old_channel) continue;
        last_end = last_sent[5][old_channel];
        check(records[index].select_cycle >= last_end + 1, $sformatf(
              "trial %0d: class 5 selected on channel %0d in cycle %0d, its last frame on channel %0d ended in %0d",
              trial, records[index].channel, records[index].select_cycle, old_channel, last_end));
        if (last_end > swap_cycle) begin
          delay = records[index].select_cycle - last_end;
          if (delay > worst) worst = delay;
          if (delay == 1) prompt++;
        end
        moved++;
        break;
      end
    end
    $display("swap: %0d moves, %0d with another class on the old channel, %0d selected in the cycle after the last pulse, longest wait %0d cycles",
             moved, busy_swaps, prompt, worst);
    check(busy_swaps >= 10, "too few swaps with another class in flight on the old channel");
    check(moved >= 20, $sformatf("class 5 was served after only %0d of 30 swaps", moved));
    check(prompt >= 3, "the class was seldom held by its own frames alone");
  endtask

  // Holdover of port 0 alternating between a whole frame and a fragment
  task automatic toggle_holdover_until(input longint sync_ns);
    while (longint'(sync_time) < sync_ns) begin
      @(negedge clk);
      csr.port[0].holdover = cycle % 2 == 0 ? 16'(RESET_HOLDOVER) : 16'(150 * SCALE);
    end
  endtask

  // Class 1 (preemptable, 1,500-byte frames) and class 6 (express, 64-byte
  // frames) share a window that closes for 2,000 ns of every 8,000 ns. An
  // express head near the close fits only when its start time allows for
  // the preemptable frame on the wire through the holdover term. A holdover
  // of a whole frame, a short fragment and one that changes every cycle are
  // run.
  task automatic case_holdover();
    longint base;
    longint close;
    longint express_ns;
    int     window;
    int     closed;
    window                 = 6000 * SCALE;
    closed                 = 2000 * SCALE;
    base                   = longint'(sync_time) + 3000;
    csr.port[0].byte_limit = 16'd1600;
    beat_percent[0]        = '{line_percent(), line_percent()};
    mac_interleave         = 1'b1;
    shaper_both(0, 1, shaper_word(0, 1'b1, 0, 0, 0, 0));
    shaper_both(0, 6, shaper_word(0, 1'b0, 0, 0, 0, 0));
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h42, 1'b0, window));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h00, 1'b0, closed));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 100));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, window + closed, 1, 1'b1));
    traffic(0, 1, 200, 1500, 1500);
    traffic(0, 6, 8, 64, 64);
    @(negedge clk);
    enable = 1'b1;
    run_until(base + 12 * (window + closed));
    $display("holdover: whole frame, terms admitted %0d %0d %0d %0d refused %0d %0d %0d %0d",
             term_admitted[0], term_admitted[1], term_admitted[2], term_admitted[3],
             term_refused[0], term_refused[1], term_refused[2], term_refused[3]);
    check(term_refused[2] > 0, "no express head refused behind a preemptable frame");
    check(term_admitted[2] > 0, "no express head admitted behind a preemptable frame");
    term_admitted = '{0, 0, 0, 0, 0, 0};
    term_refused  = '{0, 0, 0, 0, 0, 0};
    @(negedge clk);
    csr.port[0].holdover = 16'(150 * SCALE);
    run_until(base + 24 * (window + closed));
    $display("holdover: short fragment, terms admitted %0d %0d %0d %0d refused %0d %0d %0d %0d",
             term_admitted[0], term_admitted[1], term_admitted[2], term_admitted[3],
             term_refused[0], term_refused[1], term_refused[2], term_refused[3]);
    check(term_admitted[3] > 0, "no express head admitted ahead of a preemptable frame");
    check(term_refused[3] > 0, "no express head refused near the close with the short holdover");

    // Holdover toggled every cycle, and one 1,500-byte express head offered
    // in each window where only the short holdover lets it in before the
    // close, so that the checks tell h of cycle c - 5 from h of c - 4
    term_admitted     = '{0, 0, 0, 0, 0, 0};
    term_refused      = '{0, 0, 0, 0, 0, 0};
    holdover_decisive = 0;
    express_ns        = (1520 * RESET_NS_PER_BYTE) >> 16;
    queue_depth[6]    = 1;
    traffic(0, 6, 0, 1500, 1500);
    for (int period = 24; period < 28; period++) begin
      close = base + period * (window + closed) + window;
      toggle_holdover_until(close - 100 - express_ns - (RESET_HOLDOVER + 150 * SCALE) / 2);
      arrival_per_mille[6] = 1000;
      toggle_holdover_until(longint'(sync_time) + 2 * NS_PER_CYCLE);
      arrival_per_mille[6] = 0;
      toggle_holdover_until(close + closed);
    end
    $display(
        "holdover: toggled, terms admitted %0d %0d %0d %0d refused %0d %0d %0d %0d, %0d decided by the holdover of c - 5 alone",
        term_admitted[0], term_admitted[1], term_admitted[2], term_admitted[3], term_refused[0],
        term_refused[1], term_refused[2], term_refused[3], holdover_decisive);
    check(holdover_decisive >= 2, "too few express checks decided by the age of the holdover");
  endtask

  // Entry 0 holds the preemptable MAC and opens class 1 (preemptable), so
  // its frames wait at the MAC up to the byte limit while Xa moves on with
  // time. Entry 1 keeps the hold and opens class 6 (express), whose sparse
  // heads near the close fit only because the start time leaves Ga out once
  // the hold has lasted the holdover. Entry 2 opens class 1 again after the
  // release, and its frames fit only behind the bytes still owed.
  task automatic case_hold_advance();
    longint base;
    int     lengths[4];
    int     total;
    lengths = '{2000 * SCALE, 600 * SCALE, 1500 * SCALE, 400 * SCALE};
    total   = lengths[0] + lengths[1] + lengths[2] + lengths[3];
    base    = longint'(sync_time) + 3000;
    csr.port[0].byte_limit = 16'd2000;
    csr.port[0].holdover   = 16'(200 * SCALE);
    beat_percent[0]        = '{line_percent(), line_percent()};
    mac_interleave         = 1'b1;
    shaper_both(0, 1, shaper_word(0, 1'b1, 0, 0, 0, 0));
    shaper_both(0, 6, shaper_word(0, 1'b0, 0, 0, 0, 0));
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h02, 1'b1, lengths[0]));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h40, 1'b1, lengths[1]));
    table_write(TBL_GATE, 1'b0, 2, entry_word(8'h02, 1'b0, lengths[2]));
    table_write(TBL_GATE, 1'b0, 3, entry_word(8'h00, 1'b0, lengths[3]));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 100));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, total, 3, 1'b1));
    traffic(0, 1, 300, 200, 600);
    traffic(0, 6, 10 / SCALE, 64, 64);
    queue_depth[6] = 2;
    @(negedge clk);
    enable = 1'b1;
    run_until(base + 12 * total);
    $display("hold_advance: %0d held cycles, %0d with Xa ahead, preemptable terms admitted %0d %0d refused %0d %0d",
             hold_cycles, hold_advances, term_admitted[4], term_admitted[5], term_refused[4],
             term_refused[5]);
    $display("hold_advance: express checks while held %0d, after the holdover %0d, admitted only without Ga %0d",
             held_checks, settled_checks, settled_decisive);
    check(hold_advances > 1000, "Xa was never ahead while held");
    check(settled_decisive > 0, "no express head admitted only by leaving Ga out");
    check(term_refused[4] > 0, "no preemptable head refused behind the bytes owed");
    check(count_records(0, 1, 1, 0) > 20, "too few preemptable frames");
  endtask

  // Classes 1 and 2 of port 0 are preemptable and open in entry 0, which
  // holds the MAC, and in entry 1, which releases it. The heads loaded
  // during the hold keep Xa ahead of s, and the pair loaded after the
  // release meets a check decided by Xa to the nanosecond (tailor_heads).
  // Synchronized time advances by 2 or 3 ns at random, so the advance of
  // the cycles next to the hold's ends differs from cycle to cycle. The
  // port runs at 0.8 ns per byte in both builds.
  task automatic case_hold_close();
    localparam int PERIODS = 50;
    longint base;
    int     lengths[3];
    int     total;
    lengths = '{500, 2000, 700};
    total   = lengths[0] + lengths[1] + lengths[2];
    base    = longint'(sync_time) + 3000;
    csr.port[0].byte_limit = 16'd1200;
    csr.port[0].edit_mode  = EDIT_TRANSPARENT;
    beat_percent[0]        = '{100, 100};
    mac_interleave         = 1'b0;
    shaper_both(0, 1, shaper_word(0, 1'b1, 0, 0, 0, 0));
    shaper_both(0, 2, shaper_word(0, 1'b1, 0, 0, 0, 0));
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h06, 1'b1, lengths[0]));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h06, 1'b0, lengths[1]));
    table_write(TBL_GATE, 1'b0, 2, entry_word(8'h00, 1'b0, lengths[2]));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 100, 64'h00_CCCC, 64'h1400));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, total, 2, 1'b1));
    tailored_port      = 0;
    tailoring          = 1'b1;
    sync_extra_percent = 50;
    @(negedge clk);
    enable = 1'b1;
    run_until(base + PERIODS * total);
    $display("hold_close: %0d periods, %0d heads filled during holds, %0d pairs loaded after releases at budgets of %0d to %0d bytes, %0d cycles of 3 ns",
             PERIODS, fill_heads, bracket_heads, bracket_low_bytes, bracket_high_bytes,
             extra_steps);
    $display("hold_close: %0d preemptable checks started at Ga, %0d turned by Ga one nanosecond off, %0d of them deciding their selection, %0d held cycles with Xa ahead",
             ga_decisions, ga_close, ga_close_decisive, hold_advances);
    check(bracket_heads >= PERIODS * 3 / 4, $sformatf("pairs loaded after only %0d of %0d releases",
                                                    bracket_heads, PERIODS));
    check(ga_close_decisive >= PERIODS, "too few selections decided by Ga to the nanosecond");
    check(hold_advances > 100 * PERIODS, "Xa seldom ahead while held");
    check(extra_steps > 0 && extra_steps < cycle, "synchronized time advanced at one rate");
    check(count_records(0, 1, 1, 0) >= PERIODS && count_records(0, 1, 2, 0) >= PERIODS,
          "too few frames of the tailored classes");
  endtask

  // Ports 0 and 1 hold their preemptable MACs in entry 0, so both channels
  // hold bytes when synchronized time steps forward or back. The list is
  // given a new base in the future before each step, and its first window
  // after the step admits class 1 only behind the rebased Xa.
  task automatic case_sync_step();
    localparam int USED = 2;
    longint base;
    longint delta;
    int     lengths[2];
    lengths = '{1000 * SCALE, 1300 * SCALE};
    base    = longint'(sync_time) + 3000;
    for (int port = 0; port < USED; port++) begin
      csr.port[port].byte_limit = 16'd2500;
      csr.port[port].holdover   = 16'(200 * SCALE);
      beat_percent[port]        = '{line_percent() / 4, line_percent()};
      shaper_both(port, 1, shaper_word(0, 1'b1, 0, 0, 0, 0));
      shaper_both(port, 6, shaper_word(0, 1'b0, 0, 0, 0, 0));
      table_write(TBL_GATE, 1'b0, port * 32, entry_word(8'h42, 1'b1, lengths[0]));
      table_write(TBL_GATE, 1'b0, port * 32 + 1, entry_word(8'h00, 1'b0, lengths[1]));
      table_write(TBL_GATE, 1'b0, port * 32 + 17, timing_word(8'h00, 100 + 50 * port));
      table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(
                  base, lengths[0] + lengths[1], 1, 1'b1));
      traffic(port, 1, 300, 200, 800);
      traffic(port, 6, 3, 64, 200);
      queue_depth[port*NUM_TC+6] = 1;
    end
    @(negedge clk);
    enable = 1'b1;
    for (int trial = 0; trial < 10; trial++) begin
      run_until(base + 3 * (lengths[0] + lengths[1]) + 700 * SCALE);
      delta = (trial % 2 == 0) ? 50000 + 1000 * trial : -20000 - 500 * trial;
      base  = longint'(sync_time) + 200 + delta + SCALE * (600 + 100 * trial);
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(
                    base, lengths[0] + lengths[1], 1, 1'b1));
      end
      sync_step(delta);
    end
    run_until(base + 3 * (lengths[0] + lengths[1]));
    $display("sync_step: %0d rebases with bytes on both channels, preemptable terms admitted %0d %0d refused %0d %0d",
             rebases_with_preempt, term_admitted[4], term_admitted[5], term_refused[4],
             term_refused[5]);
    check(rebases_with_preempt >= 6, "too few rebases with bytes outstanding on both channels");
    check(term_refused[4] > 0, "no preemptable head refused behind Xa");
  endtask

  // hold_request follows the hold bits of the entries. Port 0 runs a list
  // of three entries, port 1 swaps from a list that always holds to one
  // that never does, port 2 starts a list in the past, port 3 returns to
  // idle, and the other ports run random lists with express traffic.
  task automatic case_hold_request();
    longint base;
    int     unit;
    int     stop_cycle;
    unit = 200 * SCALE;
    base = longint'(sync_time) + 20 * unit;
    run_cycles(200);
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h00, 1'b1, 2 * unit));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h00, 1'b0, 3 * unit));
    table_write(TBL_GATE, 1'b0, 2, entry_word(8'h00, 1'b1, unit));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, 7 * unit, 2, 1'b1));
    for (int bank = 0; bank < 2; bank++) begin
      table_write(TBL_GATE, 1'(bank), 32, entry_word(8'h00, bank == 0, 2 * unit));
      table_write(TBL_GATE, 1'(bank), 33, entry_word(8'h00, bank == 0, 3 * unit));
      table_write(TBL_GATE, 1'(bank), 32 + 16, schedule_word(base + unit, 5 * unit, 1, 1'b1));
      table_write(TBL_GATE, 1'(bank), 96, entry_word(8'h00, 1'b1, unit));
      table_write(TBL_GATE, 1'(bank), 97, entry_word(8'h00, 1'b0, unit));
      table_write(TBL_GATE, 1'(bank), 96 + 16, schedule_word(base, 2 * unit, 1, 1'b1));
    end
    table_write(TBL_GATE, 1'b1, 0, entry_word(8'h00, 1'b1, 2 * unit));
    table_write(TBL_GATE, 1'b1, 1, entry_word(8'h00, 1'b0, 3 * unit));
    table_write(TBL_GATE, 1'b1, 2, entry_word(8'h00, 1'b1, unit));
    table_write(TBL_GATE, 1'b1, 16, schedule_word(base, 7 * unit, 2, 1'b1));
    for (int port = 4; port < PORTS; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        random_list(port, bank, base + $urandom_range(0, 5 * unit), 1'b1, 8'hF0);
      end
      traffic(port, 4 + port % 4, 30, 64, 400);
    end
    for (int index = 0; index < 16; index++) begin
      table_read(TBL_GATE, 1'b0, index % 3);
      table_read(TBL_GATE, 1'b1, 32 + index % 2);
    end
    @(negedge clk);
    enable = 1'b1;

    // Wait, then the lists run
    run_until(base - 2 * unit);
    for (int port = 0; port < port_count; port++) begin
      check(hold_request[port] == 1'b0, $sformatf("hold_request of waiting port %0d is high",
                                                  port));
    end
    run_until(base + 12 * unit);

    // Swap while port 1 holds, in the first entry of its cycle
    while (!(hold_request[1] && engine_entry[1] == 0 && engine_bank[1] == 0)) run_cycles(1);
    quiet_swap();
    run_until(longint'(sync_time) + 12 * unit);
    check(engine_bank[1] == 1, "port 1 did not take the list of bank 1");

    // List start in the past on port 2, a list of two entries of one unit
    table_write(TBL_GATE, 1'b1, 64, entry_word(8'h00, 1'b1, unit));
    table_write(TBL_GATE, 1'b1, 65, entry_word(8'h00, 1'b0, 2 * unit));
    table_write(TBL_GATE, 1'b1, 66, entry_word(8'h00, 1'b1, unit));
    table_write(TBL_GATE, 1'b1, 64 + 16, schedule_word(longint'(sync_time) - 3 * unit, 4 * unit,
                                                        2, 1'b1));
    run_until(longint'(sync_time) + 20 * unit);
    check(!engine_catching[2] && engine_state[2] == RUN, "port 2 list did not run");

    // Return to idle on port 3 and a disabled list on port 0
    table_write(TBL_GATE, 1'b1, 96 + 16, schedule_word(base, 2 * unit, 1, 1'b0));
    table_write(TBL_GATE, 1'b1, 16, schedule_word(base, 7 * unit, 2, 1'b0));
    stop_cycle = cycle;
    run_until(longint'(sync_time) + 10 * unit);
    check(engine_state[3] == IDLE && engine_state[0] == IDLE,
          "ports 0 and 3 did not return to idle");
    check(hold_request[0] == 1'b0 && hold_request[3] == 1'b0, "hold_request high in idle");

    // Swap back while port 1 runs bank 1, and a new list start on port 0
    table_write(TBL_GATE, 1'b0, 16, schedule_word(longint'(sync_time) + 3 * unit, 7 * unit, 2,
                                                   1'b1));
    quiet_swap();
    run_until(longint'(sync_time) + 30 * unit);
    $display("hold_request: %0d held cycles, %0d cycles left open by a list start in the past",
             hold_cycles, uncertain_hold_cycles);
    check(hold_cycles > 2000, "too few cycles with hold_request high");
    check(selections > 50, "too few selections beside the lists");
    check(cycle > stop_cycle, "no cycles after the lists stopped");
  endtask

  // Every class express and no hold bit: the rules of section 10 alone,
  // with random algorithms, lists, limits, modes and enable
  task automatic case_random(input logic preemption);
    int algorithm;
    for (int port = 0; port < port_count; port++) begin
      csr.port[port].byte_limit = 16'($urandom_range(0, 20) == 0 ? 0 : $urandom_range(64, 3000));
      csr.port[port].holdover   = 16'($urandom_range(0, 2 * RESET_HOLDOVER));
      csr.port[port].edit_mode  = 2'($urandom);
      for (int channel = 0; channel < channel_count; channel++) begin
        beat_percent[port][channel] = $urandom_range(10, 100);
      end
      for (int traffic_class = 0; traffic_class < class_count; traffic_class++) begin
        algorithm = $urandom_range(1) ? 2 : $urandom_range(3);
        shaper_both(port, traffic_class, shaper_word(
                    algorithm, preemption && $urandom_range(1), $urandom_range(24'h00_0800,
                                                                               24'h00_8000),
                    $urandom_range(100, 4000), $urandom_range(1600, 4000), $urandom_range(64, 3000)
                    ));
        traffic(port, traffic_class, $urandom_range(0, 50), 64, ($urandom_range(3) == 0) ? 1522 :
                                                                300);
      end
      if ($urandom_range(3) != 0) begin
        random_list(port, 0, longint'(sync_time) + $urandom_range(1000, 4000), preemption, 8'hFF);
      end else begin
        table_write(TBL_GATE, 1'b0, port * 32 + 17, timing_word(int'($urandom), 0));
      end
    end
    allow_percent       = '{80, 80};
    ready_percent       = 75;
    mode_change_percent = 5;
    now_stall_percent   = 10;
    mac_interleave      = preemption;
    @(negedge clk);
    enable = 1'b1;
    for (int chunk = 0; chunk < 80; chunk++) begin
      run_cycles(1000);

      // Enable falls while a request is shown, so that some are withdrawn
      for (int wait_cycles = 0; wait_cycles < 100 && !dequeue_valid; wait_cycles++) begin
        run_cycles(1);
      end
      enable = 1'b0;
      run_cycles($urandom_range(1, 3));
      @(negedge clk);
      enable = 1'b1;
    end
    $display("random: terms admitted %0d %0d %0d %0d %0d %0d refused %0d %0d %0d %0d %0d %0d",
             term_admitted[0], term_admitted[1], term_admitted[2], term_admitted[3],
             term_admitted[4], term_admitted[5], term_refused[0], term_refused[1],
             term_refused[2], term_refused[3], term_refused[4], term_refused[5]);
    check(withdrawals > 0, "no request withdrawn by enable");
    check(term_refused[0] + term_refused[1] > 20, "too few heads refused by the guard band");
    check(drr_visits[0] + drr_visits[1] > 10, "too few DRR visits");
    if (!preemption) begin
      check(channel_selections[1] == 0, "a preemptable selection without preemption");
    end
    else check(channel_selections[1] > 50, "too few preemptable selections");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "channels";
    debug = $test$plusargs("debug");
    void'($urandom(seed));

    checks              = 0;
    cycle               = 0;
    next_id             = 0;
    port_count          = PORTS;
    queue_count         = NUM_TQ;
    class_count         = NUM_TC;
    channel_count       = CHANNELS;
    history_count       = HISTORY;
    entry_count         = ENTRIES;
    max_port_count      = MAX_PORTS;
    tagged_percent      = 50;
    loop_min            = 3;
    loop_max            = 30;
    mac_interleave      = 1'b0;
    allow_percent       = '{100, 100};
    ready_percent       = 100;
    mode_change_percent = 0;
    now_stall_percent   = 0;
    sync_jump           = 0;
    sync_drop           = 0;
    sync_extra_percent  = 0;
    extra_steps         = 0;
    tailoring           = 1'b0;
    tailored_port       = 0;
    fill_heads          = 0;
    bracket_heads       = 0;
    bracket_low_bytes   = -1;
    bracket_high_bytes  = 0;
    ga_decisions        = 0;
    ga_close            = 0;
    ga_close_decisive   = 0;
    beats_shown         = '0;
    table_reset();
    table_taken          = -1;
    table_expected       = '0;
    table_expected_known = 1'b0;
    selections           = 0;
    channel_selections   = '{0, 0};
    express_first        = 0;
    limit_blocks         = '{0, 0};
    allow_blocks         = '{0, 0};
    drr_visits           = '{0, 0};
    drr_wraps            = '{0, 0};
    ambiguous_selections = 0;
    crowded_selections   = 0;
    withdrawals          = 0;
    hold_cycles          = 0;
    hold_advances        = 0;
    rebases_with_preempt = 0;
    uncertain_hold_cycles = 0;
    term_admitted        = '{0, 0, 0, 0, 0, 0};
    term_refused         = '{0, 0, 0, 0, 0, 0};
    holdover_decisive    = 0;
    held_checks          = 0;
    settled_checks       = 0;
    settled_decisive     = 0;

    csr = '0;
    for (int port = 0; port < max_port_count; port++) begin
      csr.port[port].byte_limit     = 16'd4000;
      csr.port[port].ticks_per_byte = FAST_LINE ? 24'h00_624E : 24'h01_8937;
      csr.port[port].holdover       = 16'(RESET_HOLDOVER);
      csr.port[port].edit_mode      = EDIT_TRANSPARENT;
    end
    for (int queue = 0; queue < queue_count; queue++) begin
      hide_until[queue]        = 0;
      arrival_per_mille[queue] = 0;
      queue_depth[queue]       = 8;
      length_low[queue]        = 64;
      length_high[queue]       = 64;
      credit[queue]            = 0;
      deficit[queue]           = 0;
      last_accept_queue[queue] = -100;
      last_wire_queue[queue]   = 0;
      for (int channel = 0; channel < channel_count; channel++) begin
        in_flight[queue][channel] = 0;
        last_sent[queue][channel] = -100;
      end
    end
    for (int port = 0; port < port_count; port++) begin
      engine_state[port]     = IDLE;
      engine_bank[port]      = 0;
      engine_start[port]     = 0;
      engine_entry[port]     = 0;
      engine_mask[port]      = 0;
      engine_hold[port]      = 1'b0;
      engine_end[port]       = 0;
      engine_cycle_end[port] = 0;
      engine_last[port]      = 0;
      engine_next_bank[port] = 0;
      engine_entered[port]   = -100;
      engine_catching[port]  = 1'b0;
      engine_settled[port]   = 0;
      express_free[port]     = 0;
      all_free[port]         = 0;
      hold_rise[port]        = 0;
      last_accept_port[port] = -100;
      for (int channel = 0; channel < channel_count; channel++) begin
        outstanding[port][channel] = 0;
        pointer[port][channel]     = 0;
        beat_percent[port][channel] = 100;
        allow_hold[port][channel]  = 0;
        allow_open[port][channel]  = 1'b1;
      end
    end
    for (int slot = 0; slot < history_count; slot++) begin
      ring_s[slot] = 0;
      for (int port = 0; port < port_count; port++) begin
        ring_state[slot][port]     = IDLE;
        ring_uncertain[slot][port] = 1'b0;
        ring_hold[slot][port]      = 1'b0;
        ring_hold_mask[slot][port] = 8'hFF;
        ring_lead[slot][port]      = 0;
        ring_express[slot][port]   = 0;
        ring_all[slot][port]       = 0;
        ring_limit[slot][port]     = 4000;
        ring_holdover[slot][port]  = RESET_HOLDOVER;
        ring_held[slot][port]      = 1'b0;
        ring_rise[slot][port]      = 0;
        ring_outstanding[slot][port] = '{0, 0};
      end
      for (int queue = 0; queue < queue_count; queue++) begin
        ring_nonempty[slot][queue] = 1'b0;
        ring_wire[slot][queue]     = 84;
      end
    end
    last_accept_any = -100;
    resync_state    = YES;
    rebase_cycle    = -1;
    pending         = 1'b0;
    deciding        = 1'b0;
    request_model   = '0;
    request_start   = 0;
    request_visit   = 1'b0;
    last_winner     = PORTS - 1;

    // Inputs are held steady through reset, so the registered copies the
    // reference starts from are the values below
    rst_n           = 1'b0;
    enable          = 1'b0;
    now             = 32'hFFFF_F000;
    sync_time       = 64'd1_000_000;
    sync_time_valid = 1'b1;
    tq_nonempty     = '0;
    tq_head         = '0;
    dequeue_ready   = 1'b1;
    mac_bytes       = '0;
    frame_sent      = '0;
    port_allow      = '1;
    tbl_req         = '0;
    enable_held     = 1'b0;
    bank_held       = 1'b0;
    sync_held       = longint'(sync_time);
    s_before        = longint'(sync_time) & MASK_32;
    valid_held      = 1'b1;
    now_before      = longint'(now);
    now_before_2    = longint'(now);
    hold_before     = '0;
    model_running   = 1'b0;
    table_answers   = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n         = 1'b1;
    model_running = 1'b1;

    // The ports stay held until the rebase that follows reset
    run_cycles(3 * PORTS + 40);
    check(selections == 0, "selection while enable was low");

    case (test_name)
      "channels":       case_channels();
      "round_robin":    case_round_robin();
      "swap":           case_swap();
      "holdover":       case_holdover();
      "hold_advance":   case_hold_advance();
      "hold_close":     case_hold_close();
      "sync_step":      case_sync_step();
      "hold_request":   case_hold_request();
      "express_random": case_random(1'b0);
      "mixed_random":   case_random(1'b1);
      default:          fail($sformatf("unknown test %s", test_name));
    endcase

    show_coverage();
    check(selections > 100, "too few selections");
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
