// =============================================================================
// cht_tb_three_hop.sv : links, forwarding and talkers of the three-hop chain
// =============================================================================

class cht_tb_three_hop;

  localparam int HOPS = 3;

  // Paper times in microseconds are taken as ticks, and one tick is 16
  // cycles, so a 250-byte frame lasts 26 ticks on a 2.5 Gb/s port
  localparam int PRESCALE = 16;
  localparam int FRAME_LENGTH = 250;
  localparam int PERIOD_MIN = 240;
  localparam int PERIOD_MAX = 260;
  localparam int PROCESSING_MIN = 1;
  localparam int PROCESSING_MAX = 5;
  localparam int LINK_TICKS = 2;
  localparam int SPREAD_LIMIT = 2;

  // Stream 0 is observed. Streams 1 to 3 enter at the first bridge and
  // streams 4 to 6 at the second, all on ports 2 to 4. Every stream crosses
  // the links from bridge to bridge on port 0 and enters the next bridge on
  // port 1. At the last bridge the interferers leave by ports 2 to 7.
  localparam int OBSERVED = 0;
  localparam int STREAMS = 7;

  typedef struct {
    longint unsigned when;
    longint unsigned arrival;
    cht_tb_frame     frame;
  } pending_t;

  cht_tb_tests_regulator hop                   [HOPS];
  virtual cht_tb_if      vif                   [HOPS];
  cht_cfg_t              cfg;
  string                 build;
  string                 test_name;
  int unsigned           periods;
  int unsigned           delta;
  int unsigned           tb_checks;

  int unsigned           history               [HOPS] [$];
  pending_t              pending               [HOPS] [$];
  longint unsigned       cycle;

  int                    delay_ticks           [   $];
  longint                delay_cycles          [   $];
  int unsigned           interferers_delivered;

  function new(virtual cht_tb_if vif0, virtual cht_tb_if vif1, virtual cht_tb_if vif2,
               cht_cfg_t cfg, string build, string test_name, int unsigned seed,
               cht_tb_frame_lib lib);
    vif[0]         = vif0;
    vif[1]         = vif1;
    vif[2]         = vif2;
    this.cfg       = cfg;
    this.build     = build;
    this.test_name = test_name;
    if (!$value$plusargs("periods=%d", periods)) periods = 50;
    for (int h = 0; h < HOPS; h++) begin
      hop[h] = new(vif[h], cfg, build, $sformatf("%s, bridge %0d", test_name, h), seed, lib);
      hop[h].watchdog_cycles = 40_000_000;
      hop[h].keep_delivered = 1;
      hop[h].priority_check.dut_path = $sformatf("tb_three_hop.u_hop%0d.u_dut", h);
      hop[h].priority_check.expect_nothing(
          "every stream of the chain is shaped in latency class 0, which leaves from class 7");
      history[h].push_back(0);
    end
  endfunction

  function void check(bit condition, string message);
    tb_checks++;
    if (!condition) hop[0].fail(message);
  endfunction

  function int unsigned checks();
    int unsigned total = tb_checks;
    for (int h = 0; h < HOPS; h++) total += hop[h].tb_checks + hop[h].sb.checks();
    return total;
  endfunction

  // ===========================================================================
  // Delta from Equation 7 of the traffic damping paper
  // ===========================================================================
  // The busiest link carries all seven streams of one class, each with a
  // burst of one frame, and no lower-priority traffic. The bound is taken in
  // wire bytes (frame, preamble and gap) and one port byte limit is added.
  // The damper also counts the link delay and the processing time, which
  // the bound leaves out, so both are added at their largest.

  function int unsigned choose_delta();
    real line = real'(cfg.line_rate_mbps) / 8.0 * real'(PRESCALE) / 480.0;  // bytes per tick
    real shortest = real'(MIN_FRAME + WIRE_OVERHEAD);
    real bursts = real'(STREAMS) * real'(FRAME_LENGTH + WIRE_OVERHEAD);
    real bound = (bursts - shortest) / line + shortest / line;
    real limit = real'(cht_tb_const("PORT_BYTE_LIMIT_RESET")) / line;
    int unsigned chosen = int'($ceil(bound + limit)) + LINK_TICKS + PROCESSING_MAX;
    $display(
        "three-hop delta: Equation 7 bound %.1f ticks, port byte limit %.1f ticks, link %0d, processing %0d, delta %0d ticks",
        bound, limit, LINK_TICKS, PROCESSING_MAX, chosen);
    return chosen;
  endfunction

  // ===========================================================================
  // Routes and configuration
  // ===========================================================================

  function int unsigned route(int unsigned bridge, int unsigned stream);
    if (bridge < HOPS - 1 || stream == OBSERVED) return 0;
    return 1 + stream;
  endfunction

  function void configure(int unsigned bridge);
    cht_tb_tests_regulator env = hop[bridge];
    env.default_streams();
    for (int s = 0; s < STREAMS; s++) begin
      env.stream_cfg[s].latency_class = 0;
      env.stream_cfg[s].damp          = 1;
    end
    for (int p = 0; p < cfg.ports; p++) begin
      env.set_delta(p, 0, delta);
      env.set_link_delay(p, LINK_TICKS);
    end
  endfunction

  // ===========================================================================
  // Talkers
  // ===========================================================================
  // Every talker sends a 250-byte frame every 240 to 260 ticks and skips
  // every fifth frame, as in the paper's evaluation. All talkers of a
  // bridge start in the same tick, and those of the second bridge one delta
  // later, so their frames meet the observed stream's at each bridge.

  function longint unsigned wire_cycles(int unsigned length);
    return longint'(real'(length + 8) * 8.0 * 480.0 / real'(cfg.line_rate_mbps));
  endfunction

  function void add_pending(int unsigned bridge, pending_t entry);
    int position = pending[bridge].size();
    while (position > 0 && pending[bridge][position-1].when > entry.when) position--;
    pending[bridge].insert(position, entry);
  endfunction

  function void talker(int unsigned bridge, int unsigned stream, int unsigned ingress,
                       longint unsigned start);
    longint unsigned sent = start;
    for (int i = 0; i < periods; i++) begin
      if (i % 5 != 4) begin
        cht_tb_env::frame_spec_t spec = hop[bridge].spec_default(ingress, route(bridge, stream));
        cht_tb_frame frame;
        pending_t    entry;
        spec.stream_valid = 1;
        spec.stream       = stream;
        spec.tag          = 0;
        spec.length_max   = 1514;
        frame             = hop[bridge].make_frame(spec);
        hop[bridge].resize_frame(frame, FRAME_LENGTH);
        frame.expect_reason = 0;
        frame.origin = 32'(sent);
        entry.arrival = sent + LINK_TICKS * PRESCALE;
        entry.when = entry.arrival + wire_cycles(FRAME_LENGTH) +
            PRESCALE * $urandom_range(PROCESSING_MAX, PROCESSING_MIN);
        entry.frame = frame;
        add_pending(bridge, entry);
      end
      sent += PRESCALE * $urandom_range(PERIOD_MAX, PERIOD_MIN);
    end
  endfunction

  // ===========================================================================
  // Links and forwarding
  // ===========================================================================
  // A frame sent on port 0 reaches port 1 of the next bridge two ticks after
  // the MAC took its first beat. The forwarding model stamps t3 at that
  // arrival and t5 after the last byte and the processing time, and passes
  // the delay tag on in the descriptor as the parser would.

  function void forward(int unsigned bridge, cht_tb_frame sent);
    cht_tb_frame next = new();
    pending_t    entry;
    int unsigned length = sent.sent.size();
    bit          has_tag;

    foreach (sent.sent[i]) next.data.push_back(sent.sent[i]);
    has_tag = length >= 20 && {sent.sent[12], sent.sent[13]} == 16'(hop[bridge+1].tag_ethertype);
    next.desc = '0;
    next.desc.stream_valid = 1;
    next.desc.stream = sent.desc.stream;
    next.desc.ingress_port = 1;
    next.desc.egress_port = port_t'(route(bridge + 1, sent.desc.stream));
    next.desc.pcp = sent.desc.pcp;
    next.desc.length = len_t'(length);
    next.desc.tag_present = has_tag;
    next.desc.tag_delay    = has_tag ? {sent.sent[16], sent.sent[17], sent.sent[18], sent.sent[19]} : 0;
    next.expect_reason = 0;
    next.origin = sent.origin;
    entry.arrival = sent.t2_cycle + LINK_TICKS * PRESCALE;
    entry.when = entry.arrival + wire_cycles(length) +
        PRESCALE * $urandom_range(PROCESSING_MAX, PROCESSING_MIN);
    if (entry.when <= cycle) entry.when = cycle + 1;
    entry.frame = next;
    add_pending(bridge + 1, entry);
  endfunction

  function void listener(cht_tb_frame frame);
    if (frame.desc.stream != OBSERVED) begin
      interferers_delivered++;
      return;
    end
    delay_cycles.push_back(longint'(frame.t2_cycle) - longint'(frame.origin));
    delay_ticks.push_back(int'(history[HOPS-1][frame.t2_cycle] - history[HOPS-1][frame.origin]));
  endfunction

  function void on_clock();
    for (int h = 0; h < HOPS; h++) hop[h].on_clock();
    cycle = hop[0].cycle;
    for (int h = 0; h < HOPS; h++) history[h].push_back(vif[h].local_time);

    for (int h = 0; h < HOPS; h++) begin
      while (hop[h].delivered_log.size() != 0) begin
        cht_tb_frame frame = hop[h].delivered_log.pop_front();
        if (h == HOPS - 1) listener(frame);
        else forward(h, frame);
      end
    end

    // Descriptors whose processing time has come
    for (int h = 0; h < HOPS; h++) begin
      while (pending[h].size() != 0 && pending[h][0].when <= cycle) begin
        pending_t entry = pending[h].pop_front();
        entry.frame.fixed_times     = 1;
        entry.frame.fixed_rx_time   = history[h][entry.arrival];
        entry.frame.fixed_proc_time = vif[h].local_time;
        hop[h].queue_frame(entry.frame);
      end
    end
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  function bit busy();
    for (int h = 0; h < HOPS; h++) begin
      if (pending[h].size() != 0 || hop[h].send_queue.size() != 0 || hop[h].presenting != null ||
          hop[h].live.size() != 0 || !hop[h].pbuf.idle() || !hop[h].mac_idle())
        return 1;
    end
    return 0;
  endfunction

  task run();
    longint unsigned start;
    longint unsigned limit;
    int              low;
    int              high;
    longint          low_cycles;
    longint          high_cycles;
    int unsigned     loads        [HOPS] = '{0, 32'h1234_5678, 32'hFFFF_FFFF - 6000};
    string           variant = "";

    void'($value$plusargs("variant=%s", variant));
    delta = choose_delta();
    for (int h = 0; h < HOPS; h++) configure(h);
    fork
      hop[0].bring_up();
      hop[1].bring_up();
      hop[2].bring_up();
    join
    for (int h = 0; h < HOPS; h++) begin
      hop[h].apb_write("PRESCALE", 0, PRESCALE);
      for (int p = 0; p < cfg.ports; p++) hop[h].set_edit_mode(p, EDIT_INSERT);
      if (loads[h] != 0) hop[h].load_time(loads[h]);
    end

    start = cycle + 2000;
    for (int s = 0; s < 4; s++) talker(0, s, s == 0 ? 1 : 1 + s, start);
    for (int s = 4; s < STREAMS; s++) talker(1, s, s - 2, start + delta * PRESCALE);

    limit = cycle + longint'(periods + 20) * PERIOD_MAX * PRESCALE;
    while (busy()) begin
      @(posedge vif[0].clk);
      if (cycle > limit) hop[0].fail("the chain did not drain");
    end
    hop[0].wait_cycles(8);
    for (int h = 0; h < HOPS; h++) begin
      hop[h].priority_final();
      hop[h].channel_final();
      hop[h].sb.final_check();
      hop[h].check_counters();
      hop[h].report_traffic();
      $display("bridge %0d: %0d late tags in the shared queue (model)", h, hop[h].sb.late_count(
               hop[h].shaper_queue(0, 1, 0)));
    end

    // End-to-end delay of the observed stream, read in the listener's ticks
    check(delay_ticks.size() == periods - periods / 5, $sformatf(
          "%0d frames of the observed stream reached the listener", delay_ticks.size()));
    low         = delay_ticks[0];
    high        = delay_ticks[0];
    low_cycles  = delay_cycles[0];
    high_cycles = delay_cycles[0];
    foreach (delay_ticks[i]) begin
      if (delay_ticks[i] < low) low = delay_ticks[i];
      if (delay_ticks[i] > high) high = delay_ticks[i];
      if (delay_cycles[i] < low_cycles) low_cycles = delay_cycles[i];
      if (delay_cycles[i] > high_cycles) high_cycles = delay_cycles[i];
    end
    $display(
        "MEASURED three-hop end-to-end delay of the observed stream: %0d frames, %0d to %0d ticks, spread %0d ticks (target %0d), %0d to %0d cycles, delta %0d ticks per hop, %0d interfering frames at other listeners [make test, top_three_hop%s_%s]",
        delay_ticks.size(), low, high, high - low, SPREAD_LIMIT, low_cycles, high_cycles, delta,
        interferers_delivered, variant, build);
    check(high - low <= SPREAD_LIMIT, $sformatf(
          "end-to-end delay spread %0d ticks, target %0d", high - low, SPREAD_LIMIT));
  endtask

endclass
