// =============================================================================
// cht_meter_tb.sv : unit testbench of the profile meter engine
// =============================================================================

module cht_meter_tb;
  timeunit 1ns; timeprecision 100ps;
  import cht_pkg::*;
  import cht_meter_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
  localparam string BUILD = "small";
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
  localparam string BUILD = "large";
`endif

  localparam int METERS = CFG.meters;
  localparam int RING = 32;
  localparam int SQS = shaper_queues(CFG);
  localparam longint SUM_MOD = 64'd1 << SUM_W;
  localparam longint SUM_MASK = SUM_MOD - 1;
  localparam int TRACE_DELAY = 9;
  localparam int LOG = 64;

  // Bounds of the datasheet
  localparam int HEAD_CHECK_BOUND = 56;
  localparam int CHECK_READY_LOW_BOUND = 24;
  localparam int RING_READ_BOUND = 40;
  localparam int CONFIG_ACCESS_BOUND = 4;
  localparam longint VISIT_PERIOD = 64 * (METERS / 2);
  localparam longint VISIT_GAP_BOUND = VISIT_PERIOD + 62;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                clk;
  logic                rst_n;
  cht_csr_t            csr;
  time_t               now;
  logic                time_loaded;
  logic                init_done;
  logic                in_valid;
  logic                in_ready;
  cht_enq_t            in_rec;
  logic                out_valid;
  logic                out_ready;
  cht_enq_t            out_rec;
  logic                discard_valid;
  logic                discard_ready;
  cht_discard_t        discard;
  logic                check_req_valid;
  logic                check_req_ready;
  cht_head_check_req_t check_req;
  logic                check_rsp_valid;
  cht_head_check_rsp_t check_rsp;
  cht_tbl_req_t        tbl_req;
  cht_tbl_rsp_t        tbl_rsp;
  logic                trace_valid;
  cht_meter_trace_t    trace;

  cht_meter #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .now            (now),
      .time_loaded    (time_loaded),
      .init_done      (init_done),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in             (in_rec),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out            (out_rec),
      .discard_valid  (discard_valid),
      .discard_ready  (discard_ready),
      .discard        (discard),
      .check_req_valid(check_req_valid),
      .check_req_ready(check_req_ready),
      .check_req      (check_req),
      .check_rsp_valid(check_rsp_valid),
      .check_rsp      (check_rsp),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .trace_valid    (trace_valid),
      .trace          (trace)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Meter configuration as programmed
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
    bit              frames;
    bit              hold;
    int unsigned     shift;
    int unsigned     hold_limit;
    bit        [1:0] admit      [16];
    window_t         window     [4];
  } meter_cfg_t;

  meter_cfg_t meter_cfg[2][METERS];

  function automatic int unsigned used_shift(meter_cfg_t entry);
    return entry.shift > 25 ? 25 : entry.shift;
  endfunction

  function automatic logic [127:0] pack_entry(meter_cfg_t entry, int unsigned part);
    logic [127:0] data = '0;
    case (part)
      0: begin
        data[0]     = entry.frames;
        data[1]     = entry.hold;
        data[6:2]   = 5'(entry.shift);
        data[36:7]  = 30'(entry.hold_limit);
        for (int x = 0; x < 16; x++) data[64+2*x+:2] = entry.admit[x];
      end
      1, 2: begin
        for (int half = 0; half < 2; half++) begin
          window_t w = entry.window[2*(part-1)+half];
          data[64*half+:44]    = w.threshold[43:0];
          data[64*half+44+:6]  = 6'(w.near_offset);
          data[64*half+50+:6]  = 6'(w.far_offset);
          data[64*half+56]     = w.enable;
          data[64*half+57]     = w.jumping;
          data[64*half+58+:3]  = 3'(w.period);
        end
      end
      default: data = '0;
    endcase
    return data;
  endfunction

  // ===========================================================================
  // Brute-force history
  // ===========================================================================
  // Every operation of a meter is kept with its unwrapped granule numbers.
  // Window counts are recounted from the frames that the unit admitted, and
  // share no arithmetic with the ring.

  typedef struct {
    int              kind;      // 0 check, 1 visit, 2 sum load
    longint          e;         // G after the operation, unwrapped
    int unsigned     shift;     // kS after the operation
    longint unsigned amount;    // admitted contribution
    longint unsigned total;     // loaded S plus admitted since, without wrap
    longint unsigned sum;       // S after the operation
    int unsigned     epoch;     // ring restarts so far
    int unsigned     loads;     // TS, time loads seen by the operation
  } op_t;

  op_t             history     [METERS] [$];
  int unsigned     trimmed     [METERS];
  longint unsigned trimmed_total[METERS];

  // State of a meter after its last traced operation
  typedef struct {
    longint unsigned sum;
    longint          granule;
    int unsigned     shift;
    int unsigned     epoch;
    int unsigned     loads;
  } state_t;

  function automatic state_t state_of(int meter);
    state_t state;
    if (history[meter].size() == 0) begin
      state.sum     = 0;
      state.granule = 0;
      state.shift   = 31;
      state.epoch   = 0;
      state.loads   = 0;
    end else begin
      op_t last = history[meter][$];
      state.sum     = last.sum;
      state.granule = last.e;
      state.shift   = last.shift;
      state.epoch   = last.epoch;
      state.loads   = last.loads;
    end
    return state;
  endfunction

  // Largest index below end whose granule is at most bound, or start - 1.
  // Granules never decrease along the history of one epoch.
  function automatic int last_at_or_before(int meter, int start, int stop, longint bound);
    int low = start;
    int high = stop;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (history[meter][middle].e <= bound) low = middle + 1;
      else high = middle;
    end
    return low - 1;
  endfunction

  function automatic longint unsigned total_at(int meter, int index);
    return index < 0 ? trimmed_total[meter] : history[meter][index].total;
  endfunction

  // Traffic admitted in granules low to high of one epoch, counting the
  // first stop operations of the kept history only
  function automatic longint unsigned traffic(int meter, longint low, longint high,
                                              int unsigned epoch, int stop);
    int start = stop;
    int upper;
    int lower;
    while (start > 0 && history[meter][start-1].epoch == epoch) start--;
    upper = last_at_or_before(meter, start, stop, high);
    lower = last_at_or_before(meter, start, stop, low - 1);
    if (upper < start) return 0;
    return total_at(meter, upper) - (lower < start ? total_at(meter, start - 1) :
                                                     total_at(meter, lower));
  endfunction

  // R(i) as a running total without wrap, the total at the start of the
  // epoch when no operation of the epoch lies at or before granule e - i
  function automatic longint unsigned ring_total(int meter, longint e, int unsigned i,
                                                 int unsigned epoch, int stop);
    int start = stop;
    int last;
    while (start > 0 && history[meter][start-1].epoch == epoch) start--;
    last = last_at_or_before(meter, start, stop, e - i);
    return last < start ? total_at(meter, start - 1) : total_at(meter, last);
  endfunction

  // Windows whose R(b) lies below 2^44 and R(a) at or above it
  longint unsigned wrap_counts[METERS];

  // (R(a) - R(b)) mod 2^44 with each R taken modulo 2^44, also for a >= b
  function automatic longint unsigned recount(int meter, longint e, int unsigned a,
                                              int unsigned b, int unsigned epoch, int version);
    longint unsigned near_total = ring_total(meter, e, a, epoch, version);
    longint unsigned far_total = ring_total(meter, e, b, epoch, version);
    if (a < b && far_total < SUM_MOD && near_total >= SUM_MOD) wrap_counts[meter]++;
    return ((near_total & SUM_MASK) - (far_total & SUM_MASK)) & SUM_MASK;
  endfunction

  typedef struct {
    longint          e;
    bit              restart;
    longint unsigned count   [4];
    bit        [3:0] index;
    int unsigned     verdict;
    longint unsigned sum;
    int unsigned     next_key;
  } expect_t;

  // Time loads at or before an issue cycle, counted as TS is
  longint load_cycles[$];

  function automatic int unsigned loads_at(longint issue_cycle);
    int unsigned count = 0;
    foreach (load_cycles[i]) if (load_cycles[i] <= issue_cycle) count++;
    return count;
  endfunction

  function automatic expect_t evaluate(int meter, meter_cfg_t entry, longint time_wide,
                                       int unsigned length, int unsigned loads);
    expect_t     result;
    state_t      state = state_of(meter);
    int unsigned k = used_shift(entry);
    longint      g = time_wide >>> k;
    longint unsigned contribution = entry.frames ? 1 : length;
    result.restart = state.shift != k || state.loads % 4 != loads % 4;
    if (result.restart || g > state.granule) result.e = g;
    else result.e = state.granule;
    result.sum   = state.sum;
    result.index = '0;
    for (int w = 0; w < 4; w++) begin
      int unsigned a;
      int unsigned b;
      if (entry.window[w].jumping) begin
        int unsigned j = entry.window[w].period > 5 ? 5 : entry.window[w].period;
        a = 0;
        b = int'(result.e & ((64'd1 << j) - 1)) + 1;
      end else begin
        a = entry.window[w].near_offset > 32 ? 32 : entry.window[w].near_offset;
        b = entry.window[w].far_offset > 32 ? 32 : entry.window[w].far_offset;
      end
      result.count[w] = result.restart ? 0 : recount(meter, result.e, a, b, state.epoch,
                                                       history[meter].size());
      if (entry.window[w].enable && result.count[w] + contribution > entry.window[w].threshold)
        result.index[w] = 1'b1;
    end
    result.verdict  = entry.admit[result.index] == 3 ? 2 : entry.admit[result.index];
    result.next_key = 32'((result.e + 1) << k);
    return result;
  endfunction

  function automatic void apply_check(int meter, meter_cfg_t entry, expect_t result,
                                      int unsigned length, int unsigned loads);
    state_t state = state_of(meter);
    op_t    op;
    op.kind   = 0;
    op.loads  = loads;
    op.e      = result.e;
    op.shift  = used_shift(entry);
    op.epoch  = state.epoch + (result.restart ? 1 : 0);
    op.amount = result.verdict == 2 ? 0 : (entry.frames ? 1 : length);
    op.sum    = (state.sum + op.amount) & SUM_MASK;
    op.total  = total_at(meter, history[meter].size() - 1) + op.amount;
    history[meter].push_back(op);
    trim(meter);
  endfunction

  // Operations older than 40 granules before G are no longer counted, but
  // ring reads may ask for versions up to a few operations back
  function automatic void trim(int meter);
    while (history[meter].size() > 64 && history[meter][1].e < history[meter][$].e - 40) begin
      trimmed_total[meter] = history[meter][0].total;
      trimmed[meter]++;
      void'(history[meter].pop_front());
    end
  endfunction

  // ===========================================================================
  // Stimulus and bookkeeping
  // ===========================================================================

  typedef struct {
    cht_enq_t record;
    longint   cycle;
    int       meter;
    bit       metered;
    bit       hold;
    bit       traced;
    int       verdict;
    longint   time_wide;
  } pending_t;

  typedef struct {
    cht_head_check_req_t request;
    longint              accept_cycle;
    longint              time_wide;
  } head_t;

  cht_enq_t            send_queue   [$];
  cht_head_check_req_t check_queue  [$];
  pending_t            results      [$];
  pending_t            trace_wait   [$];
  head_t               lanes        [2] [$];
  bit                  sq_busy      [SQS];

  longint              cycle;
  longint              now_wide;
  longint              tick_step;
  longint              jump_ticks;
  int unsigned         checks;
  string               test_name;
  int unsigned         seed;
  int                  out_ready_permille;
  int                  discard_ready_permille;
  int                  in_gap_max;
  int unsigned         in_gap;
  int                  check_gap_max;
  int unsigned         check_gap;

  time_t               now_log      [LOG];
  bit                  bank_log     [LOG];
  longint              now_wide_log [LOG];

  longint              last_visit   [METERS];
  longint              visit_worst;
  int                  ready_low_run;
  int                  ready_low_worst;
  int                  head_latency_worst;
  longint unsigned     enqueue_traces;
  longint unsigned     head_traces;
  longint unsigned     visit_traces;
  longint unsigned     verdict_count[3];
  longint unsigned     records_out;
  bit                  in_reset;

  function automatic void fail(string message);
    $display("TEST FAILED %s (%s build, seed %0d) at cycle %0d: %s", test_name, BUILD, seed,
             cycle, message);
    $fatal(1, "cht_meter_tb: %s", message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int meter_used(int unsigned meter);
    return int'(meter % METERS);
  endfunction

  // Unwrap a 32-bit time near the current local time
  function automatic longint unwrap(time_t value, longint reference);
    return reference + longint'($signed(32'(value - 32'(reference))));
  endfunction

  // ===========================================================================
  // Per-cycle driver and monitor
  // ===========================================================================

  always @(posedge clk) begin
    int unsigned slot;
    if (cycle == 0) process::self().srandom(seed + 32'h9E37_79B9);
    slot = int'(cycle % LOG);
    now_log[slot]      = now;
    now_wide_log[slot] = now_wide;
    bank_log[slot]     = csr.active_bank;

    if (!in_reset && rst_n) begin
      monitor_trace();
      monitor_outputs();
      monitor_handshakes();
    end

    // Local time, and a jump reported as a time load
    time_loaded <= jump_ticks != 0;
    if (jump_ticks != 0) load_cycles.push_back(cycle + 1);
    now_wide   = now_wide + tick_step + jump_ticks;
    jump_ticks = 0;
    now <= 32'(now_wide);

    drive_inputs();
    cycle++;
  end

  task automatic drive_inputs();
    // Enqueue records
    if (!in_valid || in_ready) begin
      if (in_valid && in_ready) in_valid <= 1'b0;
      if (in_gap != 0) in_gap--;
      else if (send_queue.size() != 0 && rst_n) begin
        in_rec   <= send_queue.pop_front();
        in_valid <= 1'b1;
        in_gap   = in_gap_max == 0 ? 0 : $urandom_range(0, in_gap_max);
      end
    end

    // Head checks
    if (!check_req_valid || check_req_ready) begin
      if (check_req_valid && check_req_ready) check_req_valid <= 1'b0;
      if (check_gap != 0) check_gap--;
      else if (check_queue.size() != 0 && rst_n) begin
        check_req       <= check_queue.pop_front();
        check_req_valid <= 1'b1;
        check_gap       = check_gap_max == 0 ? 0 : $urandom_range(0, check_gap_max);
      end
    end

    out_ready     <= $urandom_range(0, 999) < out_ready_permille;
    discard_ready <= $urandom_range(0, 999) < discard_ready_permille;
  endtask

  // Accepted requests
  task automatic monitor_handshakes();
    if (in_valid && in_ready) begin
      pending_t item;
      meter_cfg_t entry;
      item.record    = in_rec;
      item.cycle     = cycle;
      item.meter     = meter_used(in_rec.meter);
      item.metered   = in_rec.meter_valid;
      entry          = meter_cfg[in_rec.bank][item.meter];
      item.hold      = in_rec.meter_valid && entry.hold;
      item.traced    = 0;
      item.verdict   = -1;
      item.time_wide = unwrap(in_rec.desc.proc_time, now_wide);
      results.push_back(item);
      if (item.metered && !item.hold) trace_wait.push_back(item);
    end

    if (check_req_valid && check_req_ready) begin
      head_t head;
      head.request      = check_req;
      head.accept_cycle = cycle;
      head.time_wide    = unwrap(check_req.key, now_wide);
      lanes[meter_used(check_req.meter)%2].push_back(head);
    end

    if (check_req_valid && !check_req_ready && init_done) begin
      ready_low_run++;
      if (ready_low_run > ready_low_worst) ready_low_worst = ready_low_run;
      check(ready_low_run <= CHECK_READY_LOW_BOUND, $sformatf(
            "check_req_ready low for %0d cycles with a head check waiting", ready_low_run));
    end else begin
      ready_low_run = 0;
    end

    foreach (lanes[l])
    if (lanes[l].size() != 0)
      check(cycle - lanes[l][0].accept_cycle <= HEAD_CHECK_BOUND, $sformatf(
            "head check of slot %0d waits %0d cycles without an answer", lanes[l][0].request.sq,
            cycle - lanes[l][0].accept_cycle));
  endtask

  // ===========================================================================
  // Trace checks
  // ===========================================================================

  task automatic monitor_trace();
    int unsigned issue;
    issue = int'((cycle - TRACE_DELAY) % LOG);
    check(!check_rsp_valid || (trace_valid && trace.kind == 1),
          "check_rsp_valid without a head-check trace in the same cycle");
    if (!trace_valid) return;

    case (trace.kind)
      2'd0: begin
        pending_t   item;
        meter_cfg_t entry;
        expect_t    result;
        check(trace_wait.size() != 0, "enqueue-check trace without a waiting record");
        item   = trace_wait.pop_front();
        entry  = meter_cfg[item.record.bank][item.meter];
        check(trace.meter == 10'(item.meter), $sformatf(
              "enqueue trace names meter %0d, record of meter %0d is next", trace.meter,
              item.meter));
        check(trace.check_time == item.record.desc.proc_time, $sformatf(
              "enqueue trace check time %0d, t5 %0d", trace.check_time,
              item.record.desc.proc_time));
        result = evaluate(item.meter, entry, item.time_wide, item.record.desc.length,
                          loads_at(cycle - TRACE_DELAY));
        compare_trace("enqueue", item.meter, entry, result);
        apply_check(item.meter, entry, result, item.record.desc.length,
                    loads_at(cycle - TRACE_DELAY));
        foreach (results[i])
        if (results[i].cycle == item.cycle) begin
          results[i].traced  = 1;
          results[i].verdict = result.verdict;
        end
        verdict_count[result.verdict]++;
        enqueue_traces++;
      end

      2'd1: begin
        head_t      head;
        meter_cfg_t entry;
        expect_t    result;
        int         meter = meter_used(trace.meter);
        check(lanes[meter%2].size() != 0, $sformatf(
              "head-check trace of meter %0d without a waiting head check", meter));
        head  = lanes[meter%2].pop_front();
        check(meter_used(head.request.meter) == meter, $sformatf(
              "head-check trace names meter %0d, lane %0d holds meter %0d first", meter,
              meter % 2, head.request.meter));
        check(trace.check_time == head.request.key, $sformatf(
              "head-check trace check time %0d, key %0d", trace.check_time, head.request.key));
        entry  = meter_cfg[bank_log[issue]][meter];
        result = evaluate(meter, entry, head.time_wide, head.request.length,
                          loads_at(cycle - TRACE_DELAY));
        compare_trace("head", meter, entry, result);
        apply_check(meter, entry, result, head.request.length, loads_at(cycle - TRACE_DELAY));
        check(check_rsp_valid, "head-check trace without check_rsp_valid");
        check(check_rsp.sq == head.request.sq, $sformatf(
              "head-check answer for slot %0d, slot %0d was checked", check_rsp.sq,
              head.request.sq));
        check(check_rsp.pass == (result.verdict != 2) && check_rsp.mark == (result.verdict == 1),
              $sformatf("head check of slot %0d answered pass %0b mark %0b, verdict %0d",
                        head.request.sq, check_rsp.pass, check_rsp.mark, result.verdict));
        if (result.verdict == 2)
          check(check_rsp.next_key == result.next_key, $sformatf(
                "held head of slot %0d gets next key %0d, expected %0d", head.request.sq,
                check_rsp.next_key, result.next_key));
        if (cycle - head.accept_cycle > head_latency_worst)
          head_latency_worst = int'(cycle - head.accept_cycle);
        sq_busy[head.request.sq] = 0;
        verdict_count[result.verdict]++;
        head_traces++;
      end

      2'd2: check_visit(issue);

      default: fail($sformatf("trace kind %0d", trace.kind));
    endcase
  endtask

  function automatic void compare_trace(string kind, int meter, meter_cfg_t entry,
                                        expect_t result);
    int unsigned k = used_shift(entry);
    longint      mask = (64'd1 << (32 - k)) - 1;
    check(trace.granule == 32'(result.e & mask), $sformatf(
          "%s check of meter %0d evaluated at granule %0d, expected %0d", kind, meter,
          trace.granule, result.e & mask));
    check(trace.sum == result.sum[SUM_W-1:0], $sformatf(
          "%s check of meter %0d starts from S = %0d, recount gives %0d", kind, meter, trace.sum,
          result.sum));
    for (int w = 0; w < 4; w++)
    check(trace.count[w] == result.count[w][SUM_W-1:0], $sformatf(
          "%s check of meter %0d window %0d counts %0d, recount gives %0d (granule %0d)", kind,
          meter, w, trace.count[w], result.count[w], result.e));
    check(trace.index == result.index && trace.verdict == 2'(result.verdict), $sformatf(
          "%s check of meter %0d index %0d verdict %0d, expected index %0d verdict %0d", kind,
          meter, trace.index, trace.verdict, result.index, result.verdict));
  endfunction

  // The sweeper rule of the datasheet, in its own wrapped arithmetic
  function automatic void check_visit(int unsigned issue);
    int          meter = meter_used(trace.meter);
    meter_cfg_t  entry = meter_cfg[bank_log[issue]][meter];
    int unsigned k = used_shift(entry);
    state_t      state = state_of(meter);
    longint      mask = (64'd1 << (32 - k)) - 1;
    longint      gs_wide = (now_wide_log[issue] - (64'd1 << 28)) >>> k;
    longint      ds = ((gs_wide - 32 - state.granule) & mask);
    bit          acts;
    op_t         op;
    if (ds >= (64'd1 << (31 - k))) ds -= 64'd1 << (32 - k);
    acts = state.shift != k || state.loads % 4 != loads_at(cycle - TRACE_DELAY) % 4 || ds > 0;
    check(trace.check_time == now_log[issue], $sformatf(
          "visit of meter %0d at time %0d, now was %0d", meter, trace.check_time,
          now_log[issue]));
    check(trace.granule == 32'((acts ? gs_wide - 32 : state.granule) & mask), $sformatf(
          "visit of meter %0d leaves G = %0d, expected %0d (kS %0d, k %0d, ds %0d)", meter,
          trace.granule, (acts ? gs_wide - 32 : state.granule) & mask, state.shift, k, ds));
    check(trace.sum == state.sum[SUM_W-1:0] && trace.index == 0 && trace.verdict == 0,
          $sformatf("visit of meter %0d reports S %0d index %0d verdict %0d", meter, trace.sum,
                    trace.index, trace.verdict));
    if (acts) begin
      op.kind   = 1;
      op.loads  = loads_at(cycle - TRACE_DELAY);
      op.e      = gs_wide - 32;
      op.shift  = k;
      op.amount = 0;
      op.total  = total_at(meter, history[meter].size() - 1);
      op.sum    = state.sum;
      op.epoch  = state.epoch + (state.shift != k || state.loads != op.loads ? 1 : 0);
      history[meter].push_back(op);
    end
    if (last_visit[meter] >= 0 && cycle - last_visit[meter] > visit_worst)
      visit_worst = cycle - last_visit[meter];
    check(last_visit[meter] < 0 || cycle - last_visit[meter] <= VISIT_GAP_BOUND, $sformatf(
          "meter %0d visited %0d cycles after its last visit", meter, cycle - last_visit[meter]));
    last_visit[meter] = cycle;
    visit_traces++;
  endfunction

  // ===========================================================================
  // Enqueue results
  // ===========================================================================

  task automatic monitor_outputs();
    bit out_fire     = out_valid && out_ready;
    bit discard_fire = discard_valid && discard_ready;
    if (!out_fire && !discard_fire) return;
    check(!(out_fire && discard_fire), "out and discard handshake in the same cycle");
    check(results.size() != 0, "result without an accepted record");
    begin
      pending_t   item = results.pop_front();
      meter_cfg_t entry = meter_cfg[item.record.bank][item.meter];
      cht_enq_t   wanted = item.record;
      string      what;
      what = $sformatf("record of handle 0x%04h (meter %0d, valid %0b)", item.record.desc.handle,
                       item.meter, item.metered);
      if (item.metered && !item.hold)
        check(item.traced, $sformatf("%s left before its check was traced", what));
      if (item.metered && item.hold) begin
        wanted.hold     = 1'b1;
        wanted.deadline = item.record.desc.proc_time + 32'(entry.hold_limit);
      end else if (item.metered && item.verdict == 1) begin
        wanted.marked = 1'b1;
      end
      if (item.metered && !item.hold && item.verdict == 2) begin
        check(discard_fire, $sformatf("%s with verdict drop left on out", what));
        check(discard.handle == item.record.desc.handle &&
              discard.stream_valid == item.record.desc.stream_valid &&
              discard.stream == item.record.desc.stream && discard.reason == DROP_METER,
              $sformatf("%s discarded as handle 0x%04h stream %0b/%0d reason %0d", what,
                        discard.handle, discard.stream_valid, discard.stream, discard.reason));
      end else begin
        check(out_fire, $sformatf("%s with verdict %0d discarded", what, item.verdict));
        check(out_rec == wanted, $sformatf("%s leaves as %p, expected %p", what, out_rec, wanted));
      end
      records_out++;
    end
  endtask

  // ===========================================================================
  // Table access
  // ===========================================================================

  task automatic table_access(input bit write, input table_e table_id, input bit bank,
                              input int unsigned index, input logic [127:0] wdata,
                              output logic [127:0] rdata, input int bound);
    int waited = 0;
    @(negedge clk);
    tbl_req.valid    = 1'b1;
    tbl_req.write    = write;
    tbl_req.table_id = table_id;
    tbl_req.bank     = bank;
    tbl_req.index    = 16'(index);
    tbl_req.wdata    = wdata;
    do begin
      @(posedge clk);
      waited++;
      if (!tbl_rsp.done)
        check(tbl_rsp.rdata == '0, "tbl_rsp.rdata not 0 in a cycle without done");
      check(waited <= bound, $sformatf("table %0d index %0d not answered within %0d cycles",
                                       table_id, index, bound));
    end while (!tbl_rsp.done);
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic write_meter(int bank, int meter, meter_cfg_t entry);
    logic [127:0] unused;
    for (int part = 0; part < 3; part++)
    table_access(1, TBL_METER_CFG, bank[0], 4 * meter + part, pack_entry(entry, part), unused,
                 CONFIG_ACCESS_BOUND + 2);
    meter_cfg[bank][meter] = entry;
  endtask

  task automatic read_back_meter(int bank, int meter);
    logic [127:0] data;
    for (int part = 0; part < 4; part++) begin
      table_access(0, TBL_METER_CFG, bank[0], 4 * meter + part, '0, data,
                   CONFIG_ACCESS_BOUND + 2);
      check(data == pack_entry(meter_cfg[bank][meter], part), $sformatf(
            "meter %0d bank %0d index %0d reads %h, written %h", meter, bank, 4 * meter + part,
            data, pack_entry(meter_cfg[bank][meter], part)));
    end
  endtask

  // Ring read against the recount. The read is issued some cycles after the
  // request, so it may follow any operation traced up to 9 cycles after
  // done, and the versions in that range are tried.
  task automatic read_ring(int meter);
    logic   [127:0] data;
    int             first_version;
    int             last_version;
    bit             matched;
    string          detail;
    int unsigned    k = used_shift(meter_cfg[csr.active_bank][meter]);

    for (int p = 0; p <= 16; p++) begin
      first_version = trimmed[meter] + history[meter].size();
      table_access(0, TBL_METER_RING, 0, 32 * meter + p, '0, data, RING_READ_BOUND + 2);
      repeat (TRACE_DELAY + 1) @(posedge clk);
      last_version = trimmed[meter] + history[meter].size();
      matched      = 0;
      detail       = "";
      for (int v = first_version; v <= last_version && !matched; v++)
      matched = ring_word_matches(meter, p, data, v, k, detail);
      if (!matched) begin
        logic [127:0] state_word;
        table_access(0, TBL_METER_RING, 0, 32 * meter + 16, '0, state_word, RING_READ_BOUND + 2);
        fail($sformatf(
             "ring of meter %0d index %0d reads %h, which no state from version %0d to %0d gives (%s), state word now %h, k %0d",
             meter, 32 * meter + p, data, first_version, last_version, detail, state_word, k));
      end
      checks++;
    end
  endtask

  // Granule field unwrapped near a reference granule
  function automatic longint unwrap_granule(longint field, longint reference, int unsigned k);
    longint mask = (64'd1 << (32 - k)) - 1;
    longint delta = (field - reference) & mask;
    if (delta >= (64'd1 << (31 - k))) delta -= 64'd1 << (32 - k);
    return reference + delta;
  endfunction

  function automatic bit ring_word_matches(int meter, int p, logic [127:0] data, int version,
                                           int unsigned k, output string detail);
    state_t state;
    longint e;
    longint now_granule = now_wide >>> k;
    longint mask = (64'd1 << (32 - k)) - 1;
    int     index = version - int'(trimmed[meter]) - 1;
    if (index < -1 || (index == -1 && trimmed[meter] != 0)) begin
      detail = "version trimmed";
      return 0;
    end
    if (index < 0) begin
      state.sum     = 0;
      state.granule = 0;
      state.shift   = 31;
      state.epoch   = 0;
      state.loads   = 0;
    end else begin
      op_t op = history[meter][index];
      state.sum     = op.sum;
      state.granule = op.e;
      state.shift   = op.shift;
      state.epoch   = op.epoch;
      state.loads   = op.loads;
    end
    e = unwrap_granule(p == 16 ? longint'(data[107:76]) : longint'(data[119:88]),
                       state.shift == k && state.loads % 4 == loads_at(cycle) % 4 &&
                       state.granule > now_granule ? state.granule
                                                                       : now_granule, k);
    if (state.shift == k && state.loads % 4 == loads_at(cycle) % 4 &&
        (e < state.granule || e > (state.granule > now_granule ?
                                                        state.granule : now_granule))) begin
      detail = $sformatf("e %0d outside G %0d to the granule of now %0d", e, state.granule,
                         now_granule);
      return 0;
    end
    if (p == 16) begin
      // G is held in the units of kS
      if (state.shift <= 25) mask = (64'd1 << (32 - state.shift)) - 1;
      detail = $sformatf("S %0d G %0d kS %0d", state.sum, state.granule & mask, state.shift);
      return data[43:0] == state.sum[43:0] && data[75:44] == 32'(state.granule & mask) &&
             data[112:108] == 5'(state.shift) && data[114:113] == 2'(state.loads) &&
             data[127:115] == '0;
    end
    for (int half = 0; half < 2; half++) begin
      int              j = 2 * p + half;
      int unsigned     i = int'(((e - 1 - j) % RING + RING) % RING) + 1;
      longint unsigned wanted;
      if (state.shift != k || state.loads % 4 != loads_at(cycle) % 4) wanted = state.sum;
      else wanted = (state.sum - traffic(meter, e - i + 1, e, state.epoch, index + 1)) & SUM_MASK;
      detail = $sformatf("slot %0d expected %0d at e %0d", j, wanted, e);
      if (data[44*half+:44] != wanted[43:0]) return 0;
    end
    return data[127:120] == '0;
  endfunction

  // ===========================================================================
  // Programs
  // ===========================================================================

  function automatic window_t window_off();
    window_t w;
    w.threshold   = 0;
    w.near_offset = 0;
    w.far_offset  = 0;
    w.enable      = 0;
    w.jumping     = 0;
    w.period      = 0;
    return w;
  endfunction

  function automatic window_t window_sliding(int unsigned a, int unsigned b,
                                             longint unsigned threshold);
    window_t w = window_off();
    w.near_offset = a;
    w.far_offset  = b;
    w.enable      = 1;
    w.threshold   = threshold;
    return w;
  endfunction

  function automatic window_t window_jumping(int unsigned j, longint unsigned threshold);
    window_t w = window_off();
    w.jumping   = 1;
    w.period    = j;
    w.enable    = 1;
    w.threshold = threshold;
    return w;
  endfunction

  function automatic meter_cfg_t program_base(bit frames, int unsigned shift);
    meter_cfg_t entry;
    entry.frames     = frames;
    entry.hold       = 0;
    entry.shift      = shift;
    entry.hold_limit = 0;
    for (int x = 0; x < 16; x++) entry.admit[x] = (x == 0) ? 2'd0 : 2'd2;
    for (int w = 0; w < 4; w++) entry.window[w] = window_off();
    return entry;
  endfunction

  // Configuration after reset, every field 0
  function automatic meter_cfg_t program_cleared();
    meter_cfg_t entry = program_base(0, 0);
    for (int x = 0; x < 16; x++) entry.admit[x] = 0;
    return entry;
  endfunction

  // Leaky bucket of depth d over 2^m granules, drop on index 1
  function automatic meter_cfg_t program_leaky(bit frames, int unsigned shift, int unsigned m,
                                               longint unsigned depth);
    meter_cfg_t entry = program_base(frames, shift);
    entry.window[0] = window_sliding(0, 1 << m, depth);
    return entry;
  endfunction

  function automatic meter_cfg_t program_jumping(bit frames, int unsigned shift, int unsigned j,
                                                 longint unsigned limit);
    meter_cfg_t entry = program_base(frames, shift);
    entry.window[0] = window_jumping(j, limit);
    return entry;
  endfunction

  // Shift-register scheme: nested windows, drop when any is exceeded
  function automatic meter_cfg_t program_srts(bit frames, int unsigned shift,
                                              longint unsigned unit);
    meter_cfg_t entry = program_base(frames, shift);
    entry.window[0] = window_sliding(0, 2, 2 * unit);
    entry.window[1] = window_sliding(0, 8, 5 * unit);
    entry.window[2] = window_sliding(0, 16, 8 * unit);
    entry.window[3] = window_sliding(0, 32, 12 * unit);
    return entry;
  endfunction

  function automatic meter_cfg_t program_random(bit hold);
    meter_cfg_t entry = program_base($urandom_range(0, 1), $urandom_range(0, 6));
    entry.hold       = hold;
    entry.hold_limit = $urandom_range(0, 32'h3FFF_FFFF);
    for (int x = 0; x < 16; x++) entry.admit[x] = 2'($urandom_range(0, 3));
    entry.admit[0] = 0;
    for (int w = 0; w < 4; w++) begin
      int unsigned a = $urandom_range(0, 8);
      entry.window[w]           = window_sliding(a, $urandom_range(a + 1, 32),
                                                 entry.frames ? $urandom_range(1, 10)
                                                              : $urandom_range(100, 6000));
      entry.window[w].enable    = $urandom_range(0, 4) != 0;
      if ($urandom_range(0, 3) == 0) begin
        entry.window[w].jumping = 1;
        entry.window[w].period  = $urandom_range(0, 7);
      end
      if ($urandom_range(0, 15) == 0) entry.window[w].far_offset = $urandom_range(33, 63);
    end
    return entry;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  int unsigned handle_next;

  function automatic cht_enq_t make_record(int unsigned meter, bit meter_valid,
                                           int unsigned length, time_t proc_time);
    cht_enq_t record;
    record                   = '0;
    record.desc.stream_valid = $urandom_range(0, 7) != 0;
    record.desc.stream       = 12'($urandom);
    record.desc.ingress_port = 4'($urandom);
    record.desc.egress_port  = 4'($urandom);
    record.desc.pcp          = 3'($urandom);
    record.desc.length       = 14'(length);
    record.desc.rx_time      = proc_time - 32'($urandom_range(0, 100));
    record.desc.proc_time    = proc_time;
    record.desc.handle       = 16'(handle_next++);
    record.desc.tag_present  = 1'($urandom);
    record.desc.tag_delay    = $urandom;
    record.bank              = csr.active_bank;
    record.shaped            = 1'($urandom);
    record.latency_class     = 2'($urandom);
    record.traffic_class     = 3'($urandom);
    record.meter_valid       = meter_valid;
    record.meter             = 10'(meter);
    record.regulator_valid   = 1'($urandom);
    record.regulator         = 12'($urandom);
    record.damp              = 1'($urandom);
    record.share             = 15'($urandom);
    record.eligibility       = proc_time;
    record.deadline          = proc_time;
    return record;
  endfunction

  function automatic int unsigned random_length();
    case ($urandom_range(0, 3))
      0: return 64;
      1: return 1518;
      default: return $urandom_range(64, 1522);
    endcase
  endfunction

  // Meter numbers above the build's meters reach the same meter
  function automatic int unsigned alias_meter(int meter);
    if ($urandom_range(0, 3) != 0 || METERS == 1024) return meter;
    return (meter + METERS * $urandom_range(1, 1024 / METERS - 1)) % 1024;
  endfunction

  // Head check of a free slot, key near local time
  function automatic void queue_head_check(int unsigned meter, int unsigned length, time_t key);
    cht_head_check_req_t request;
    int unsigned         sq;
    int                  tries = 0;
    do begin
      sq = $urandom_range(0, SQS - 1);
      tries++;
    end while (sq_busy[sq] && tries < 4 * SQS);
    if (sq_busy[sq]) return;
    sq_busy[sq]    = 1;
    request.sq     = sq_t'(sq);
    request.meter  = meter_t'(meter);
    request.length = len_t'(length);
    request.key    = key;
    check_queue.push_back(request);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while (send_queue.size() != 0 || check_queue.size() != 0 || results.size() != 0 ||
           lanes[0].size() != 0 || lanes[1].size() != 0 || in_valid || check_req_valid) begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        fail($sformatf("drain: %0d records, %0d head checks still open after %0d cycles",
                       results.size(), lanes[0].size() + lanes[1].size(), limit));
    end
    wait_cycles(TRACE_DELAY + 2);
  endtask

  // Random records over a set of meters, with occasional head checks
  task automatic random_traffic(int count, int meters[$], int unsigned late_max,
                                int head_permille, int unsigned idle_permille);
    for (int n = 0; n < count; n++) begin
      int      meter = meters[$urandom_range(0, meters.size() - 1)];
      time_t   t5;
      longint  lead;
      if ($urandom_range(0, 999) < idle_permille) wait_cycles($urandom_range(1, 400));
      while (send_queue.size() > 4 || check_queue.size() > 4) @(posedge clk);
      t5 = now - 32'($urandom_range(0, late_max));
      if ($urandom_range(0, 999) < head_permille) begin
        lead = $urandom_range(0, 16);
        queue_head_check(alias_meter(meter), random_length(),
                         now + 32'(lead) - 32'($urandom_range(0, late_max)));
      end else begin
        send_queue.push_back(make_record(alias_meter(meter), $urandom_range(0, 15) != 0,
                                         random_length(), t5));
      end
    end
  endtask

  // ===========================================================================
  // Reset and bring-up
  // ===========================================================================

  // With a preload, a record and a head check wait at the ports from the
  // first cycle after reset
  task automatic reset_dut(int low_cycles, bit preload = 0, int record_meter = 0,
                           int head_meter = 0);
    in_reset = 1;
    rst_n    <= 1'b0;
    wait_cycles(low_cycles);
    send_queue.delete();
    check_queue.delete();
    results.delete();
    trace_wait.delete();
    lanes[0].delete();
    lanes[1].delete();
    foreach (sq_busy[i]) sq_busy[i] = 0;
    foreach (history[m]) history[m].delete();
    load_cycles.delete();
    foreach (trimmed[m]) trimmed[m] = 0;
    foreach (trimmed_total[m]) trimmed_total[m] = 0;
    foreach (last_visit[m]) last_visit[m] = -1;
    for (int b = 0; b < 2; b++)
    for (int m = 0; m < METERS; m++) meter_cfg[b][m] = program_cleared();
    in_valid        <= 1'b0;
    check_req_valid <= 1'b0;
    in_gap    = 0;
    check_gap = 0;
    if (preload) begin
      send_queue.push_back(make_record(record_meter, 1, 64, now));
      queue_head_check(head_meter, 64, now + 32'(METERS));
    end
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 0;
    // Initialization clears one row of every RAM per cycle
    for (int c = 0; c < METERS + 8 && !init_done; c++) @(posedge clk);
    check(init_done, "init_done low after initialization");
  endtask

  task automatic configure(int meter, meter_cfg_t entry);
    write_meter(0, meter, entry);
    write_meter(1, meter, entry);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int program_meters[$];

  function automatic void pick_meters(int count);
    program_meters = '{0, METERS - 1, 1, METERS / 2};
    while (program_meters.size() < count) begin
      int meter = $urandom_range(0, METERS - 1);
      if (!(meter inside {program_meters})) program_meters.push_back(meter);
    end
  endfunction

  function automatic void expect_verdict_mix();
    check(verdict_count[0] > 0 && verdict_count[2] > 0, $sformatf(
          "traffic gave %0d passes, %0d marks and %0d drops, so the programs were not exercised",
          verdict_count[0], verdict_count[1], verdict_count[2]));
  endfunction

  // Leaky bucket, jumping window and shift-register programs
  task automatic test_programs(int kind);
    pick_meters(8);
    foreach (program_meters[i]) begin
      bit          frames = i % 2;
      int unsigned shift = $urandom_range(0, 4);
      meter_cfg_t  entry;
      case (kind)
        0: entry = program_leaky(frames, shift, $urandom_range(1, 5),
                                 frames ? $urandom_range(2, 6) : $urandom_range(1500, 6000));
        1: entry = program_jumping(frames, shift, $urandom_range(0, 5),
                                   frames ? $urandom_range(2, 6) : $urandom_range(1500, 6000));
        default: entry = program_srts(frames, shift, frames ? 1 : 1000);
      endcase
      configure(program_meters[i], entry);
      read_back_meter(0, program_meters[i]);
    end
    fork
      random_traffic(4000, program_meters, 24, 100, 5);
      repeat (4) begin
        wait_cycles($urandom_range(200, 2000));
        read_ring(program_meters[$urandom_range(0, program_meters.size() - 1)]);
      end
    join
    drain(4000);
    foreach (program_meters[i]) read_ring(program_meters[i]);
    expect_verdict_mix();
  endtask

  // Random programs, marks, hold mode, bank swaps and ring reads under traffic
  task automatic test_random(bit backpressure);
    pick_meters(12);
    foreach (program_meters[i]) begin
      meter_cfg_t entry = program_random($urandom_range(0, 3) == 0);
      write_meter(0, program_meters[i], entry);
      entry = program_random($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 3) != 0) entry.shift = meter_cfg[0][program_meters[i]].shift;
      write_meter(1, program_meters[i], entry);
    end
    if (backpressure) begin
      out_ready_permille     = 600;
      discard_ready_permille = 500;
      in_gap_max             = 3;
      check_gap_max          = 5;
    end
    for (int phase = 0; phase < 6; phase++) begin
      fork
        random_traffic(1200, program_meters, 40, 200, 3);
        repeat (3) begin
          wait_cycles($urandom_range(100, 1500));
          read_ring(program_meters[$urandom_range(0, program_meters.size() - 1)]);
        end
      join
      @(negedge clk);
      csr.active_bank = !csr.active_bank;
    end
    drain(8000);
    expect_verdict_mix();
    check(verdict_count[1] > 0, "no mark verdict in random traffic");
  endtask

  // Idle gaps of 1 to 5,000 granules between bursts
  task automatic test_lag();
    int gaps[$] = '{1, 31, 32, 33, 40, 100, 5000};
    pick_meters(4);
    foreach (program_meters[i])
    configure(program_meters[i], program_srts(i % 2, i, i % 2 ? 1 : 800));
    foreach (gaps[g]) begin
      foreach (program_meters[i])
      repeat (10) send_queue.push_back(make_record(program_meters[i], 1, random_length(), now));
      drain(2000);
      wait_cycles(gaps[g] << 3);
    end
    drain(2000);
    foreach (program_meters[i]) read_ring(program_meters[i]);
    expect_verdict_mix();
  endtask

  // Local time runs 4,096 ticks per cycle, so it wraps twice while some
  // meters stay untouched and the sweeper alone keeps their lag
  task automatic test_sweeper_wrap();
    int shifts[$] = '{0, 8, 16, 20, 25};
    pick_meters(shifts.size() * 2);
    foreach (program_meters[i])
    configure(program_meters[i], program_leaky(0, shifts[i%shifts.size()], 5, 5000));
    foreach (program_meters[i])
    repeat (6) send_queue.push_back(make_record(program_meters[i], 1, 1518, now));
    drain(2000);
    tick_step = 4096;
    for (int lap = 0; lap < 6; lap++) begin
      wait_cycles(1 << 19);
      foreach (program_meters[i])
      if (i % 6 == lap)
        repeat (3) send_queue.push_back(make_record(program_meters[i], 1, 1518, now));
      drain(2000);
    end
    foreach (program_meters[i]) begin
      repeat (4) send_queue.push_back(make_record(program_meters[i], 1, 1518, now));
      drain(2000);
      read_ring(program_meters[i]);
    end
    check(now_wide > (64'd3 << 32), "local time did not wrap");
    check(visit_worst > 0, "no meter was visited twice");
  endtask

  // One meter checked in every slot, with head checks of it in between
  task automatic test_back_to_back();
    int meter = 6;
    configure(meter, program_leaky(1, 3, 2, 12));
    configure(meter + 2, program_srts(0, 2, 900));
    for (int n = 0; n < 3000; n++) begin
      while (send_queue.size() > 8) @(posedge clk);
      if (n % 5 == 4) queue_head_check(meter, 200, now + 32'($urandom_range(0, 16)));
      send_queue.push_back(make_record(n % 7 == 6 ? meter + 2 : meter, 1, random_length(), now));
    end
    drain(8000);
    expect_verdict_mix();
  endtask

  // Design review M-1: three frames per 32 granules, a check dated in
  // granule 94 followed by checks dated in granule 62
  task automatic test_dated_before();
    int          meter = 9;
    int unsigned k = 4;
    longint      base;
    configure(meter, program_leaky(1, k, 5, 3));
    base = ((now_wide >>> k) + 4) << k;
    while (now_wide < base + (62 << k) - 20) @(posedge clk);
    verdict_count = '{0, 0, 0};
    for (int f = 0; f < 3; f++) send_queue.push_back(make_record(meter, 1, 64, 32'(base + (62 << k))));
    drain(500);
    queue_head_check(meter, 64, 32'(base + (94 << k)));
    drain(500);
    for (int f = 0; f < 3; f++) send_queue.push_back(make_record(meter, 1, 64, 32'(base + (62 << k) + 3)));
    drain(500);
    check(verdict_count[0] == 6 && verdict_count[2] == 1, $sformatf(
          "F1 to F7 gave %0d passes and %0d drops, expected 6 and 1", verdict_count[0],
          verdict_count[2]));
  endtask

  // Design review M-2: a pass dated at the start of the next granule, then
  // a sweeper visit of that meter, then a check that must still count it
  task automatic test_lookahead_visit();
    int unsigned k = 4;
    pick_meters(3);
    foreach (program_meters[i]) configure(program_meters[i], program_leaky(1, k, 5, 2));
    foreach (program_meters[i]) begin
      int     meter = program_meters[i];
      longint visited;
      while (((now_wide + 12) & ((64'd1 << k) - 1)) != 0) @(posedge clk);
      queue_head_check(meter, 64, 32'(now_wide + 12));
      drain(500);
      visited = last_visit[meter];
      while (last_visit[meter] == visited) @(posedge clk);
      send_queue.push_back(make_record(meter, 1, 64, now));
      send_queue.push_back(make_record(meter, 1, 64, now));
      drain(500);
      check(history[meter].size() >= 3, "checks of the M-2 case were not traced");
    end
    expect_verdict_mix();
  endtask

  function automatic int check_count(int meter);
    int count = 0;
    foreach (history[meter][i]) if (history[meter][i].kind == 0) count++;
    return count;
  endfunction

  // Core reset in mid-traffic, a record and a head check waiting from the
  // first cycle after initialization
  task automatic test_reset();
    pick_meters(6);
    foreach (program_meters[i]) configure(program_meters[i], program_random(0));
    for (int round = 0; round < 3; round++) begin
      fork
        random_traffic(1500, program_meters, 20, 150, 0);
      join_none
      wait_cycles($urandom_range(300, 2500));
      disable fork;
      reset_dut($urandom_range(2, 6), 1, program_meters[0], program_meters[1]);
      drain(1000);
      check(check_count(program_meters[0]) == 1 && check_count(program_meters[1]) == 1,
            "the checks waiting at reset were not traced once each after it");
      foreach (program_meters[i]) configure(program_meters[i], program_random(0));
      foreach (program_meters[i]) read_ring(program_meters[i]);
    end
    random_traffic(1000, program_meters, 20, 150, 0);
    drain(4000);
  endtask

  // Largest granule and window with one largest descriptor per slot
  task automatic test_large_granule();
    int meter = 3;
    meter_cfg_t entry = program_leaky(0, 25, 5, 64'h0800_0000_0000);
    entry.window[1] = window_sliding(0, 1, 64'h0000_4000_0000);
    entry.window[2] = window_jumping(5, 64'h0800_0000_0000);
    entry.admit[2]  = 1;
    configure(meter, entry);
    for (int n = 0; n < 20000; n++) begin
      while (send_queue.size() > 8) @(posedge clk);
      send_queue.push_back(make_record(meter, 1, 16383, now));
    end
    drain(4000);
    read_ring(meter);
    $display("MEASURED largest-granule run: %0d records of 16,383 bytes on one meter, S = %0d",
             enqueue_traces, state_of(meter).sum);
  endtask

  // Local time jumps by 2^31 + 2^24 ticks while the meter is idle, as a
  // time load may do
  task automatic test_time_jump();
    pick_meters(4);
    foreach (program_meters[i]) configure(program_meters[i], program_leaky(1, 4 * i, 5, 4));
    foreach (program_meters[i])
    repeat (6) send_queue.push_back(make_record(program_meters[i], 1, 64, now));
    drain(1000);
    jump_ticks = (64'd1 << 31) + (64'd1 << 24);
    wait_cycles(4);
    foreach (program_meters[i])
    repeat (3) send_queue.push_back(make_record(program_meters[i], 1, 64, now));
    drain(1000);
    wait_cycles(int'(VISIT_PERIOD) + 200);
    foreach (program_meters[i])
    repeat (3) send_queue.push_back(make_record(program_meters[i], 1, 64, now));
    drain(1000);
  endtask

  // Table window: read-back, reserved bits, ranges and foreign tables
  task automatic test_tables();
    logic [127:0] data;
    logic [127:0] saved;
    int           meter;
    for (int n = 0; n < 40; n++) begin
      meter_cfg_t entry = program_random($urandom_range(0, 1));
      int         bank = $urandom_range(0, 1);
      meter = $urandom_range(0, METERS - 1);
      entry.shift = $urandom_range(0, 31);
      write_meter(bank, meter, entry);
      read_back_meter(bank, meter);
      read_back_meter(!bank, meter);
    end

    // Reserved bits and the fourth index are written as ones
    meter = 17;
    write_meter(0, meter, program_random(0));
    for (int part = 0; part < 4; part++) begin
      table_access(1, TBL_METER_CFG, 0, 4 * meter + part, {128{1'b1}}, data,
                   CONFIG_ACCESS_BOUND + 2);
    end
    meter_cfg[0][meter] = program_base(1, 31);
    meter_cfg[0][meter].hold = 1;
    meter_cfg[0][meter].hold_limit = 32'h3FFF_FFFF;
    for (int x = 0; x < 16; x++) meter_cfg[0][meter].admit[x] = 3;
    for (int w = 0; w < 4; w++) begin
      meter_cfg[0][meter].window[w].threshold   = SUM_MASK;
      meter_cfg[0][meter].window[w].near_offset = 63;
      meter_cfg[0][meter].window[w].far_offset  = 63;
      meter_cfg[0][meter].window[w].enable      = 1;
      meter_cfg[0][meter].window[w].jumping     = 1;
      meter_cfg[0][meter].window[w].period      = 7;
    end
    read_back_meter(0, meter);

    // Indexes past the last meter
    table_access(1, TBL_METER_CFG, 0, 4 * METERS, {128{1'b1}}, data, CONFIG_ACCESS_BOUND + 2);
    table_access(0, TBL_METER_CFG, 0, 4 * METERS, '0, data, CONFIG_ACCESS_BOUND + 2);
    check(data == '0, $sformatf("configuration index %0d reads %h", 4 * METERS, data));
    read_back_meter(0, 0);
    if (32 * METERS < 65536) begin
      table_access(0, TBL_METER_RING, 0, 32 * METERS + 16, '0, data, RING_READ_BOUND + 2);
      check(data == '0, $sformatf("ring index %0d reads %h", 32 * METERS + 16, data));
    end
    for (int p = 17; p < 32; p += 7) begin
      table_access(0, TBL_METER_RING, 0, 32 * 5 + p, '0, data, RING_READ_BOUND + 2);
      check(data == '0, $sformatf("ring index %0d reads %h", 32 * 5 + p, data));
    end

    // A ring write outside the state word is answered and changes nothing
    configure(5, program_leaky(0, 2, 5, 4000));
    repeat (5) send_queue.push_back(make_record(5, 1, 700, now));
    drain(500);
    read_ring(5);
    table_access(0, TBL_METER_RING, 0, 32 * 5 + 16, '0, saved, RING_READ_BOUND + 2);
    table_access(1, TBL_METER_RING, 0, 32 * 5 + 7, {128{1'b1}}, data, RING_READ_BOUND + 2);
    check(data == '0, $sformatf("ring write answered with %h", data));
    table_access(0, TBL_METER_RING, 0, 32 * 5 + 16, '0, data, RING_READ_BOUND + 2);
    check(data[75:0] == saved[75:0] && data[127:108] == saved[127:108], $sformatf(
          "ring write changed the state word from %h to %h", saved, data));
    read_ring(5);

    // Tables of other owners get no answer
    foreach (table_ids[i]) begin
      @(negedge clk);
      tbl_req          = '0;
      tbl_req.valid    = 1'b1;
      tbl_req.table_id = table_ids[i];
      tbl_req.index    = 16'd3;
      repeat (600) begin
        @(posedge clk);
        check(tbl_rsp == '0, $sformatf("table %0d answered by the meter engine", table_ids[i]));
      end
      @(negedge clk);
      tbl_req = '0;
    end
  endtask

  table_e table_ids[$] = '{TBL_STREAM, TBL_REGULATOR, TBL_OCCUPANCY, TBL_REG_STATE};

  // Load S through the state word of the ring. The load is not traced, so it
  // is issued right after a visit of the meter and with no check of it in
  // flight, which leaves no other operation of the meter to order it against.
  task automatic load_sum(int meter, longint unsigned value);
    logic   [127:0] data;
    state_t         state = state_of(meter);
    longint         visited = last_visit[meter];
    op_t            op;
    table_access(1, TBL_METER_RING, 0, 32 * meter + 16, 128'(value), data, RING_READ_BOUND + 2);
    check(data == '0, $sformatf("sum load of meter %0d answered with %h", meter, data));
    op.kind   = 2;
    op.e      = 0;
    op.shift  = 31;
    op.amount = 0;
    op.total  = value;
    op.sum    = value & SUM_MASK;
    op.epoch  = state.epoch + 1;
    op.loads  = state.loads;
    history[meter].push_back(op);
    wait_cycles(TRACE_DELAY + 2);
    check(last_visit[meter] == visited, $sformatf(
          "meter %0d visited while its sum load was in flight", meter));
  endtask

  function automatic meter_cfg_t program_wrap(bit frames, bit jumping, int unsigned shift,
                                              longint unsigned below);
    longint unsigned unit = frames ? 1 : 800;
    meter_cfg_t      entry = program_base(frames, shift);
    for (int x = 0; x < 16; x++) entry.admit[x] = x[0] ? 2'd2 : x == 0 ? 2'd0 : 2'd1;
    if (jumping) entry.window[0] = window_jumping($urandom_range(2, 5), 2 * below + 4 * unit);
    else entry.window[0] = window_sliding(0, 1 << $urandom_range(1, 5), 2 * below + 4 * unit);
    entry.window[1] = window_sliding($urandom_range(1, 4), $urandom_range(8, 32), 3 * unit);
    entry.window[2] = window_jumping($urandom_range(0, 5), 6 * unit);
    entry.window[2].enable = 0;
    entry.window[3] = window_sliding(0, 32, SUM_MASK);
    return entry;
  endfunction

  // S loaded a little below 2^44 on meters of both modes, both window kinds
  // and small and large k, then carried across 2^44 by random traffic
  task automatic test_sum_wrap();
    int unsigned     shifts[8] = '{0, 2, 3, 1, 10, 12, 11, 25};
    longint unsigned below[$];
    bit              loaded[$];
    longint          start;
    int              remaining;
    pick_meters(8);
    foreach (program_meters[i]) begin
      bit frames = i % 2;
      below.push_back(frames ? $urandom_range(1, 80) : $urandom_range(1, 60000));
      configure(program_meters[i], program_wrap(frames, (i / 2) % 2, shifts[i], below[i]));
      loaded.push_back(0);
    end

    // Some history ahead of the loads
    random_traffic(400, program_meters, 24, 100, 0);
    drain(4000);

    // One load per meter after its next visit
    start     = cycle;
    remaining = program_meters.size();
    while (remaining != 0) begin
      @(negedge clk);
      check(cycle - start <= 2 * VISIT_GAP_BOUND, "meters not visited for their sum loads");
      foreach (program_meters[i])
      if (!loaded[i] && last_visit[program_meters[i]] > start) begin
        load_sum(program_meters[i], SUM_MOD - below[i]);
        loaded[i] = 1;
        remaining--;
      end
    end
    foreach (program_meters[i]) read_ring(program_meters[i]);

    // Traffic across the wrap
    foreach (wrap_counts[m]) wrap_counts[m] = 0;
    fork
      random_traffic(5000, program_meters, 24, 100, 2);
      repeat (6) begin
        wait_cycles($urandom_range(200, 2000));
        read_ring(program_meters[$urandom_range(0, program_meters.size() - 1)]);
      end
    join
    drain(4000);
    foreach (program_meters[i]) read_ring(program_meters[i]);

    foreach (program_meters[i]) begin
      int meter = program_meters[i];
      check(total_at(meter, history[meter].size() - 1) >= SUM_MOD, $sformatf(
            "S of meter %0d stayed below 2^44 (%0d loaded below it)", meter, below[i]));
      check(wrap_counts[meter] > 0, $sformatf(
            "no window of meter %0d spanned the wrap of S", meter));
      $display("meter %0d: %s mode, k %0d, S loaded %0d below 2^44, ends at %0d, %0d window counts across the wrap",
               meter, i % 2 ? "frame" : "byte", shifts[i], below[i], state_of(meter).sum,
               wrap_counts[meter]);
    end
    check(verdict_count[0] > 0 && verdict_count[1] + verdict_count[2] > 0, $sformatf(
          "traffic gave %0d passes, %0d marks and %0d drops", verdict_count[0],
          verdict_count[1], verdict_count[2]));
  endtask

  // One record per slot to random meters
  task automatic test_throughput();
    longint start;
    int     count = 4000;
    pick_meters(16);
    foreach (program_meters[i]) configure(program_meters[i], program_leaky(0, 3, 5, 64'd1 << 40));
    for (int n = 0; n < 24; n++)
    send_queue.push_back(make_record(program_meters[n%16], 1, 64, now));
    drain(1000);
    start = cycle;
    for (int n = 0; n < count; n++) begin
      while (send_queue.size() > 8) @(posedge clk);
      send_queue.push_back(make_record(program_meters[$urandom_range(0, 15)], 1, 64, now));
    end
    while (send_queue.size() != 0) @(posedge clk);
    $display("MEASURED enqueue rate: %0d records in %0d cycles, %.3f cycles per record [make test, meter_unit_throughput_%s]",
             count, cycle - start, real'(cycle - start) / real'(count), BUILD);
    // One record per 2-cycle slot, less the sweeper's one issue cycle in 32
    check(real'(cycle - start) <= 2.0 * real'(count) * 32.0 / 31.0 + 40.0, $sformatf(
          "%0d records took %0d cycles, more than one per slot", count, cycle - start));
    drain(2000);
  endtask

  // ===========================================================================
  // Reset-time outputs
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!in_ready && !out_valid && !discard_valid && !check_req_ready && !check_rsp_valid &&
            !trace_valid && !tbl_rsp.done, "an output is active during reset");
    end else if (!init_done) begin
      check(!in_ready && !check_req_ready && !tbl_rsp.done,
            "a request is taken before init_done");
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // The simulator ignores the seed argument of $urandom, so each process is
    // seeded through its handle
    process::self().srandom(seed);
    // Reset falls before the first clock edge, so every flop with an
    // asynchronous reset leaves its random initial value
    rst_n                  = 1'b1;
    in_reset               = 1;
    csr                    = '0;
    tbl_req                = '0;
    time_loaded            = 1'b0;
    in_valid               = 1'b0;
    in_rec                 = '0;
    check_req_valid        = 1'b0;
    check_req              = '0;
    out_ready              = 1'b0;
    discard_ready          = 1'b0;
    cycle                  = 0;
    now_wide               = 64'h1_0000_0000 + longint'($urandom_range(0, 32'h00FF_FFFF));
    if (test_name == "sweeper_wrap") now_wide = 64'h1_FFFF_0000;
    now                    = 32'(now_wide);
    tick_step              = 1;
    jump_ticks             = 0;
    out_ready_permille     = 1000;
    discard_ready_permille = 1000;
    in_gap_max             = 0;
    check_gap_max          = 0;
    visit_worst            = 0;
    handle_next            = 0;
    verdict_count          = '{0, 0, 0};
    #0.5 rst_n = 1'b0;
    $display("test %s, %s build, seed %0d", test_name, BUILD, seed);
    wait_cycles(3);
    reset_dut(4);

    case (test_name)
      "leaky":           test_programs(0);
      "jumping":         test_programs(1);
      "srts":            test_programs(2);
      "random":          test_random(0);
      "backpressure":    test_random(1);
      "lag":             test_lag();
      "sweeper_wrap":    test_sweeper_wrap();
      "back_to_back":    test_back_to_back();
      "dated_before":    test_dated_before();
      "lookahead_visit": test_lookahead_visit();
      "reset":           test_reset();
      "large_granule":   test_large_granule();
      "time_jump":       test_time_jump();
      "tables":          test_tables();
      "throughput":      test_throughput();
      "sum_wrap":        test_sum_wrap();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase
    drain(8000);

    $display("traces: %0d enqueue checks, %0d head checks, %0d visits; verdicts %0d pass, %0d mark, %0d drop",
             enqueue_traces, head_traces, visit_traces, verdict_count[0], verdict_count[1],
             verdict_count[2]);
    $display("MEASURED head check answer %0d cycles at most, check_req_ready low %0d cycles at most, longest visit interval %0d cycles [make test, meter_unit_%s_%s]",
             head_latency_worst, ready_low_worst, visit_worst, test_name, BUILD);
    check(results.size() == 0 && trace_wait.size() == 0, "records left without a result");
    check(test_name == "tables" || enqueue_traces + head_traces > 0, "no check was traced");
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 8_000_000;
    wait (cycle > limit);
    fail($sformatf("watchdog: %0d cycles", limit));
  end

endmodule
