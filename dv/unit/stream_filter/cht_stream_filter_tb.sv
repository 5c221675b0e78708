// =============================================================================
// cht_stream_filter_tb.sv : self-checking unit testbench of the stream filter
// =============================================================================

module cht_stream_filter_tb;
  import cht_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  localparam int STREAMS = CFG.streams;
  localparam int PORTS = CFG.ports;
  localparam int ENTRY_W = $bits(cht_stream_entry_t);
  localparam int WATCHDOG = 400000;
  localparam int POOL = 24;
  localparam int CHECK_COUNT = 5;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  logic         enable;
  cht_csr_t     csr;
  logic         init_done;
  logic         desc_valid;
  logic         desc_ready;
  cht_desc_t    desc;
  cht_tbl_req_t tbl_req;
  cht_tbl_rsp_t tbl_rsp;
  logic         enq_valid;
  logic         enq_ready;
  cht_enq_t     enq;
  logic         discard_valid;
  logic         discard_ready;
  cht_discard_t discard;

  cht_stream_filter #(
      .CFG      (CFG),
      .desc_t   (cht_desc_t),
      .enq_t    (cht_enq_t),
      .discard_t(cht_discard_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .csr          (csr),
      .init_done    (init_done),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc         (desc),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq          (enq),
      .discard_valid(discard_valid),
      .discard_ready(discard_ready),
      .discard      (discard)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Written from the stream filter section of the specification.

  logic [ENTRY_W-1:0] table_model[2][STREAMS];

  typedef struct {
    drop_reason_e       reason;
    cht_enq_t           record;
    bit [CHECK_COUNT:1] fails;
  } prediction_t;

  function automatic prediction_t predict(cht_desc_t d, logic bank);
    prediction_t       result;
    cht_stream_entry_t entry;
    cht_port_csr_t     port;
    bit                shaped;
    tc_t               traffic_class;
    int unsigned       limit;

    port  = csr.port[d.egress_port];
    entry = '0;
    if (d.stream_valid && int'(d.stream) < STREAMS) entry = table_model[bank][d.stream];

    limit = csr.max_frame;
    result.fails[1] = (int'(d.ingress_port) >= PORTS) || (int'(d.egress_port) >= PORTS)
                   || (d.length < 64) || (d.length > limit)
                   || (port.edit_mode == EDIT_INSERT && !d.tag_present
                       && int'(d.length) + 8 > limit);
    result.fails[2] = d.stream_valid && (int'(d.stream) >= STREAMS || !entry.enable);
    result.fails[3] = d.stream_valid && entry.pcp_check && (d.pcp != entry.pcp);
    result.fails[4] = d.stream_valid && (d.length > entry.max_sdu);

    shaped = d.stream_valid && entry.shaped;
    if (shaped) traffic_class = port.lc_tc_map[entry.latency_class*3+:3];
    else traffic_class = port.pcp_tc_map[d.pcp*3+:3];
    result.fails[5] = (port.tc_shaped[traffic_class] != shaped);

    result.reason   = DROP_NONE;
    for (int check = CHECK_COUNT; check >= 1; check--) begin
      if (result.fails[check]) result.reason = drop_reason_e'(check);
    end

    if (!d.stream_valid) entry = '0;
    result.record                 = '0;
    result.record.desc            = d;
    result.record.bank            = bank;
    result.record.shaped          = shaped;
    result.record.latency_class   = shaped ? entry.latency_class : 2'd0;
    result.record.traffic_class   = traffic_class;
    result.record.meter_valid     = entry.meter_valid;
    result.record.meter           = entry.meter_valid ? entry.meter : '0;
    result.record.hold            = 1'b0;
    result.record.regulator_valid = entry.regulator_valid;
    result.record.regulator       = entry.regulator_valid ? entry.regulator : '0;
    result.record.damp            = entry.damp;
    result.record.share           = entry.share;
    result.record.marked          = 1'b0;
    result.record.eligibility     = d.proc_time;
    result.record.deadline        = d.proc_time;
    return result;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  cht_enq_t     expected_enq    [               $];
  cht_discard_t expected_discard[               $];
  int unsigned  accept_cycle    [               $];

  int unsigned  checks;
  int unsigned  cycle;
  int unsigned  accepted;
  int unsigned  reason_seen     [NUM_DROP_REASONS];
  bit           order_seen      [   CHECK_COUNT+1] [CHECK_COUNT+1];
  bit           desc_taken;
  int unsigned  last_accept;
  int unsigned  latency_min;
  int unsigned  latency_max;
  bit           measure_latency;
  int unsigned  init_done_cycle;
  logic         enable_before;

  task automatic fail(string what);
    $display("TEST FAILED cycle %0d: %s", cycle, what);
    $fatal(1, "stream filter mismatch");
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_taken    = 1'b0;
      enable_before = 1'b0;
    end else begin
      if (init_done && init_done_cycle == 0) init_done_cycle = cycle;
      desc_taken = 1'b0;

      // Port rules seen from outside
      checks++;
      // enable is taken one cycle late
      if (desc_ready && (!enable_before || !init_done)) begin
        fail("desc_ready high before enable and init");
      end
      enable_before = enable;
      checks++;
      if (!tbl_rsp.done && tbl_rsp.rdata != '0) fail("tbl_rsp.rdata not 0 without done");

      if (desc_valid && desc_ready) begin
        prediction_t  expected;
        cht_discard_t record;
        expected = predict(desc, csr.active_bank);
        reason_seen[int'(expected.reason)]++;
        for (int later = 1; later <= CHECK_COUNT; later++) begin
          if (expected.reason != DROP_NONE && later > int'(expected.reason)
              && expected.fails[later]) begin
            order_seen[int'(expected.reason)][later] = 1'b1;
          end
        end
        if (expected.reason == DROP_NONE) begin
          expected_enq.push_back(expected.record);
        end else begin
          record              = '0;
          record.handle       = desc.handle;
          record.stream_valid = desc.stream_valid;
          record.stream       = desc.stream;
          record.reason       = expected.reason;
          expected_discard.push_back(record);
        end
        if (measure_latency) accept_cycle.push_back(cycle);
        accepted++;
        last_accept = cycle;
        desc_taken  = 1'b1;
      end

      if (enq_valid && enq_ready) begin
        checks++;
        if (expected_enq.size() == 0) fail("unexpected enqueue record");
        else begin
          cht_enq_t want;
          want = expected_enq.pop_front();
          if (enq !== want) fail($sformatf("enqueue record\n  got  %p\n  want %p", enq, want));
        end
      end

      if (discard_valid && discard_ready) begin
        checks++;
        if (expected_discard.size() == 0) fail("unexpected discard");
        else begin
          cht_discard_t want;
          want = expected_discard.pop_front();
          if (discard !== want) fail($sformatf("discard\n  got  %p\n  want %p", discard, want));
        end
      end

      // Lone descriptors into ready outputs, one result per handshake
      if (measure_latency && (enq_valid && enq_ready || discard_valid && discard_ready)) begin
        int unsigned latency;
        if (accept_cycle.size() == 0) fail("result without a timed descriptor");
        else begin
          latency = cycle - accept_cycle.pop_front();
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end

      cycle++;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  stream_t     pool                  [POOL];
  int unsigned enq_ready_percent;
  int unsigned discard_ready_percent;
  int unsigned gap_percent;
  int unsigned bank_flip_percent;
  bit          traffic_on;

  always @(negedge clk) begin
    enq_ready     = ($urandom_range(99) < enq_ready_percent);
    discard_ready = ($urandom_range(99) < discard_ready_percent);
    if (traffic_on && ($urandom_range(99) < bank_flip_percent)) begin
      csr.active_bank = !csr.active_bank;
    end
  end

  function automatic cht_stream_entry_t random_entry();
    cht_stream_entry_t entry;
    entry                 = '0;
    entry.enable          = ($urandom_range(99) < 85);
    entry.pcp_check       = $urandom_range(1);
    entry.pcp             = 3'($urandom);
    entry.max_sdu         = len_t'($urandom_range(60, 1600));
    entry.meter_valid     = $urandom_range(1);
    entry.meter           = meter_t'($urandom);
    entry.regulator_valid = $urandom_range(1);
    entry.regulator       = stream_t'($urandom);
    entry.shaped          = $urandom_range(1);
    entry.latency_class   = lc_t'($urandom);
    entry.damp            = $urandom_range(1);
    entry.share           = count_t'($urandom);
    return entry;
  endfunction

  // Most ports get maps that agree with tc_shaped, a few get random maps
  task automatic randomize_csr();
    csr           = '0;
    csr.prescale  = 16'd1;
    csr.max_frame = len_t'($urandom_range(3) == 0 ? $urandom_range(100, 9018) : 1522);
    for (int port = 0; port < MAX_PORTS; port++) begin
      logic [NUM_TC-1:0] shaped_classes;
      shaped_classes                = 8'($urandom) | 8'h80;
      shaped_classes[0]             = 1'b0;
      csr.port[port].edit_mode      = 2'($urandom_range(2));
      csr.port[port].tc_shaped      = shaped_classes;
      csr.port[port].byte_limit     = 16'($urandom);
      csr.port[port].ticks_per_byte = 24'($urandom);
      for (int index = 0; index < NUM_TC; index++) begin
        tc_t pick;
        do pick = 3'($urandom); while (shaped_classes[pick]);
        csr.port[port].pcp_tc_map[index*3+:3] = pick;
      end
      for (int index = 0; index < NUM_LC; index++) begin
        tc_t pick;
        do pick = 3'($urandom); while (!shaped_classes[pick]);
        csr.port[port].lc_tc_map[index*3+:3] = pick;
      end
      if ($urandom_range(3) == 0) begin
        csr.port[port].pcp_tc_map = 24'($urandom);
        csr.port[port].lc_tc_map  = 12'($urandom);
      end
    end
  endtask

  function automatic cht_desc_t random_desc();
    cht_desc_t         d;
    cht_stream_entry_t entry;
    int unsigned       choice;

    d              = '0;
    d.stream_valid = ($urandom_range(99) < 85);
    choice         = $urandom_range(99);
    if (choice < 80) d.stream = pool[$urandom_range(POOL-1)];
    else if (choice < 90) d.stream = stream_t'($urandom_range(STREAMS - 1));
    else d.stream = stream_t'($urandom);

    d.ingress_port = port_t'($urandom_range(99) < 4 ? $urandom : $urandom_range(PORTS - 1));
    d.egress_port  = port_t'($urandom_range(99) < 4 ? $urandom : $urandom_range(PORTS - 1));
    d.pcp          = pcp_t'($urandom);
    d.tag_present  = $urandom_range(1);

    entry          = table_model[csr.active_bank][d.stream%STREAMS];
    choice         = $urandom_range(99);
    if (choice < 5) d.length = len_t'($urandom_range(63));
    else if (choice < 15) d.length = len_t'(int'(csr.max_frame) - 9 + $urandom_range(11));
    else if (choice < 30) d.length = len_t'(int'(entry.max_sdu) - 1 + $urandom_range(2));
    else d.length = len_t'($urandom_range(64, csr.max_frame));

    // Priorities that match the entry often enough to pass
    if (entry.pcp_check && $urandom_range(1)) d.pcp = entry.pcp;

    d.rx_time   = $urandom;
    d.proc_time = $urandom;
    d.handle    = handle_t'($urandom);
    d.tag_delay = $urandom;
    return d;
  endfunction

  // ===========================================================================
  // Table bus driver
  // ===========================================================================

  int unsigned table_ops;

  // Called at a negedge. Returns at the negedge after done with the request
  // dropped, or still valid when the caller chains the next one at once.
  task automatic table_access(input bit write, input table_e table_id, input logic bank,
                              input int unsigned index, input logic [ENTRY_W-1:0] data,
                              input bit chain, output logic [TBL_DATA_W-1:0] rdata);
    int unsigned                  waited;
    bit                           settled;
    logic        [TBL_DATA_W-1:0] want;

    settled          = (init_done_cycle != 0);
    tbl_req.valid    = 1'b1;
    tbl_req.write    = write;
    tbl_req.table_id = table_id;
    tbl_req.bank     = bank;
    tbl_req.index    = TBL_INDEX_W'(index);
    tbl_req.wdata    = {{(TBL_DATA_W - ENTRY_W) {1'b0}}, data};
    waited           = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > STREAMS + 600) fail("table request never answered");
    end while (!tbl_rsp.done);
    rdata = tbl_rsp.rdata;

    // Answer 3 or 4 cycles after valid rose, once initialization has ended
    if (settled) begin
      checks++;
      if (waited < 3 || waited > 4) fail($sformatf("table answer after %0d cycles", waited));
    end

    if (write && index < STREAMS) table_model[bank][index] = data;
    if (!write) begin
      want = (index < STREAMS) ? TBL_DATA_W'(table_model[bank][index]) : '0;
      checks++;
      if (rdata !== want) begin
        fail($sformatf("table read bank %0d index %0d: 0x%0h, want 0x%0h", bank, index, rdata, want
             ));
      end
    end else begin
      checks++;
      if (rdata != '0) fail("table write answered with data");
    end
    table_ops++;

    @(negedge clk);
    if (!chain) tbl_req = '0;
  endtask

  task automatic table_write(logic bank, int unsigned index, logic [ENTRY_W-1:0] data,
                             bit chain = 1'b0);
    logic [TBL_DATA_W-1:0] ignored;
    table_access(1'b1, TBL_STREAM, bank, index, data, chain, ignored);
  endtask

  task automatic table_read(logic bank, int unsigned index, bit chain = 1'b0);
    logic [TBL_DATA_W-1:0] ignored;
    table_access(1'b0, TBL_STREAM, bank, index, '0, chain, ignored);
  endtask

  // Requests for other tables get no answer and leave tbl_rsp at zero
  task automatic foreign_table_request();
    tbl_req          = '0;
    tbl_req.valid    = 1'b1;
    tbl_req.write    = $urandom_range(1);
    tbl_req.table_id = table_e'(4'($urandom_range(1, 15)));
    tbl_req.index    = TBL_INDEX_W'($urandom_range(STREAMS - 1));
    tbl_req.wdata    = {$urandom, $urandom, $urandom, $urandom};
    repeat (12) begin
      @(negedge clk);
      checks++;
      if (tbl_rsp != '0) fail("answer to a request for another table");
    end
    tbl_req = '0;
    @(negedge clk);
  endtask

  task automatic program_pool();
    for (int index = 0; index < POOL; index++) begin
      for (int bank = 0; bank < 2; bank++) begin
        table_write(bank[0], pool[index], random_entry());
      end
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  task automatic send(int unsigned count);
    for (int unsigned sent = 0; sent < count; sent++) begin
      while ($urandom_range(99) < gap_percent) @(negedge clk);
      desc_valid = 1'b1;
      desc       = random_desc();
      do @(negedge clk); while (!desc_taken);
      desc_valid = 1'b0;
    end
  endtask

  task automatic drain();
    int unsigned waited;
    enq_ready_percent     = 100;
    discard_ready_percent = 100;
    waited                = 0;
    while (expected_enq.size() != 0 || expected_discard.size() != 0 || enq_valid
           || discard_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 200) fail("filter did not drain");
    end
  endtask

  task automatic wait_init();
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      waited++;
      if (waited > STREAMS + 10) fail("init_done never rose");
    end
  endtask

  // Initialization time, counted from the first cycle with rst_n high
  task automatic apply_reset(bit probe_table);
    int unsigned start;
    rst_n      = 1'b0;
    desc_valid = 1'b0;
    tbl_req    = '0;
    expected_enq.delete();
    expected_discard.delete();
    accept_cycle.delete();
    repeat (3) @(negedge clk);
    checks++;
    if (desc_ready || enq_valid || discard_valid || tbl_rsp.done) fail("port active in reset");
    foreach (table_model[bank, index]) table_model[bank][index] = '0;
    init_done_cycle = 0;
    rst_n           = 1'b1;
    start           = cycle;
    enable          = 1'b1;
    if (probe_table) begin
      // A read issued during initialization waits and returns the cleared entry
      table_read(1'b1, STREAMS - 1);
      checks++;
      if (init_done_cycle == 0) fail("table answered before init_done");
    end
    wait_init();
    @(negedge clk);
    checks++;
    if (init_done_cycle - start != STREAMS) begin
      fail($sformatf("init_done in cycle %0d after reset", init_done_cycle - start));
    end
  endtask

  // ===========================================================================
  // Test sequences
  // ===========================================================================

  task automatic run_reasons();
    for (int round = 0; round < 6; round++) begin
      drain();
      randomize_csr();
      gap_percent           = $urandom_range(60);
      bank_flip_percent     = 5;
      enq_ready_percent     = 30 + $urandom_range(70);
      discard_ready_percent = 30 + $urandom_range(70);
      traffic_on            = 1'b1;
      send(800);
      traffic_on = 1'b0;
    end
  endtask

  task automatic run_table();
    logic [TBL_DATA_W-1:0] ignored;

    // Edges of the index range and indexes beyond it
    table_write(1'b0, 0, random_entry());
    table_write(1'b1, STREAMS - 1, random_entry());
    table_write(1'b0, STREAMS, random_entry());
    table_write(1'b1, 16'hFFFF, random_entry());
    table_read(1'b0, 0);
    table_read(1'b1, STREAMS - 1);
    table_read(1'b0, STREAMS);
    table_read(1'b1, 16'hFFFF);
    foreign_table_request();

    // Operations on both banks in random order, often back to back with the
    // next request valid in the cycle after done
    for (int step = 0; step < 300; step++) begin
      int unsigned index;
      bit          chain;
      index = ($urandom_range(1)) ? pool[$urandom_range(POOL-1)] : $urandom_range(STREAMS - 1);
      chain = (step != 299) && $urandom_range(1);
      if ($urandom_range(1)) table_write($urandom_range(1), index, random_entry(), chain);
      else table_read($urandom_range(1), index, chain);
      if ($urandom_range(19) == 0) foreign_table_request();
    end

    // Shadow bank traffic while descriptors use the other bank
    for (int round = 0; round < 4; round++) begin
      drain();
      randomize_csr();
      csr.active_bank       = round[0];
      bank_flip_percent     = 0;
      gap_percent           = 20;
      enq_ready_percent     = 80;
      discard_ready_percent = 80;
      traffic_on            = 1'b1;
      fork
        send(400);
        for (int step = 0; step < 150; step++) begin
          int unsigned index;
          index = pool[$urandom_range(POOL-1)];
          if ($urandom_range(2) != 0) table_write(!round[0], index, random_entry(), step != 149);
          else table_read($urandom_range(1), index, step != 149);
        end
      join
      traffic_on = 1'b0;
    end
    table_access(1'b0, TBL_STREAM, 1'b0, 0, '0, 1'b0, ignored);
  endtask

  task automatic run_bank();
    for (int round = 0; round < 6; round++) begin
      drain();
      randomize_csr();
      bank_flip_percent     = (round < 3) ? 50 : 10;
      gap_percent           = 10;
      enq_ready_percent     = 90;
      discard_ready_percent = 90;
      traffic_on            = 1'b1;
      send(600);
      traffic_on = 1'b0;
    end
  endtask

  task automatic run_backpressure();
    for (int round = 0; round < 8; round++) begin
      drain();
      randomize_csr();
      bank_flip_percent = 2;
      gap_percent       = 0;
      traffic_on        = 1'b1;
      case (round % 4)
        0: begin
          enq_ready_percent = 5;
          discard_ready_percent = 100;
        end
        1: begin
          enq_ready_percent = 100;
          discard_ready_percent = 5;
        end
        2: begin
          enq_ready_percent = 20;
          discard_ready_percent = 20;
        end
        default: begin
          enq_ready_percent = 0;
          discard_ready_percent = 0;
        end
      endcase
      if (round % 4 == 3) begin
        // Both outputs stopped. Two in the intake, four results in one queue
        // and at most three in the other.
        window_start = accepted;
        fork
          send(12);
          begin
            repeat (60) @(negedge clk);
            checks++;
            if (accepted_in_window() > 9 || accepted_in_window() < 6) begin
              fail($sformatf(
                   "filter holds %0d descriptors with both outputs stopped", accepted_in_window()));
            end
            enq_ready_percent     = 50;
            discard_ready_percent = 50;
          end
        join
      end else begin
        send(600);
      end
      traffic_on = 1'b0;
    end
  endtask

  int unsigned window_start;
  function automatic int unsigned accepted_in_window();
    return accepted - window_start;
  endfunction

  // Lowest load the filter must carry: one descriptor in every two cycles
  task automatic run_throughput();
    int unsigned first;
    int unsigned count;

    drain();
    randomize_csr();
    bank_flip_percent     = 10;
    gap_percent           = 0;
    enq_ready_percent     = 100;
    discard_ready_percent = 100;
    traffic_on            = 1'b1;
    count                 = 500;
    first                 = 0;
    window_start          = accepted;
    fork
      send(count);
      begin
        wait (accepted > window_start);
        first = last_accept;
      end
    join
    traffic_on = 1'b0;
    checks++;
    if (last_accept - first > 2 * (count - 1)) begin
      fail($sformatf("%0d descriptors took %0d cycles", count, last_accept - first));
    end

    // Latency of a lone descriptor
    drain();
    latency_min     = '1;
    latency_max     = 0;
    measure_latency = 1'b1;
    gap_percent     = 0;
    for (int sample = 0; sample < 40; sample ++) begin
      send(1);
      repeat ($urandom_range(8, 12)) @(negedge clk);
    end
    drain();
    measure_latency = 1'b0;
    checks++;
    if (latency_min < 4 || latency_max > 5) begin
      fail($sformatf("latency %0d to %0d cycles", latency_min, latency_max));
    end
  endtask

  // Reset with descriptors in flight, then the cleared tables must read back
  task automatic run_reset();
    for (int round = 0; round < 3; round++) begin
      drain();
      randomize_csr();
      gap_percent           = 0;
      enq_ready_percent     = 30;
      discard_ready_percent = 30;
      bank_flip_percent     = 5;
      traffic_on            = 1'b1;
      fork
        send(40);
        begin
          repeat ($urandom_range(10, 40)) @(negedge clk);
        end
      join_any
      disable fork;
      traffic_on = 1'b0;
      apply_reset(round == 1);
      for (int index = 0; index < POOL; index++) table_read(index[0], pool[index]);
      program_pool();
      // A descriptor waits while enable is low and is taken once it rises
      enable = 1'b0;
      @(negedge clk);
      desc_valid = 1'b1;
      desc       = random_desc();
      repeat (6) begin
        @(negedge clk);
        checks++;
        if (desc_taken) fail("descriptor taken while enable was low");
      end
      enable = 1'b1;
      do @(negedge clk); while (!desc_taken);
      desc_valid = 1'b0;
      send(200);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reasons";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle                 = 0;
    checks                = 0;
    accepted              = 0;
    window_start          = 0;
    table_ops             = 0;
    measure_latency       = 1'b0;
    traffic_on            = 1'b0;
    enq_ready_percent     = 100;
    discard_ready_percent = 100;
    bank_flip_percent     = 0;
    gap_percent           = 0;
    desc_valid            = 1'b0;
    desc                  = '0;
    tbl_req               = '0;
    enable                = 1'b0;
    randomize_csr();
    foreach (reason_seen[index]) reason_seen[index] = 0;
    foreach (order_seen[first, later]) order_seen[first][later] = 1'b0;

    pool[0] = '0;
    pool[1] = stream_t'(STREAMS - 1);
    for (int index = 2; index < POOL; index++) pool[index] = stream_t'($urandom_range(STREAMS - 1));

    @(negedge clk);
    apply_reset(1'b0);

    // Streams are disabled after initialization
    for (int index = 0; index < 4; index++) table_read(index[0], pool[index]);
    program_pool();

    case (test_name)
      "reasons":      run_reasons();
      "table":        run_table();
      "bank":         run_bank();
      "backpressure": run_backpressure();
      "throughput":   run_throughput();
      "reset":        run_reset();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase
    drain();

    // Coverage that the test must reach to count
    checks++;
    if (accepted == 0) fail("no descriptor accepted");
    if (test_name == "reasons") begin
      for (int reason = 0; reason <= CHECK_COUNT; reason++) begin
        checks++;
        if (reason_seen[reason] == 0) fail($sformatf("reason %0d never produced", reason));
      end
      for (int first = 1; first <= CHECK_COUNT; first++) begin
        for (int later = first + 1; later <= CHECK_COUNT; later++) begin
          checks++;
          if (!order_seen[first][later]) begin
            fail($sformatf("no descriptor failed checks %0d and %0d together", first, later));
          end
        end
      end
    end
    $display("accepted %0d descriptors, %0d table operations", accepted, table_ops);
    $display("reasons none %0d malformed %0d stream %0d priority %0d oversize %0d class %0d",
             reason_seen[0], reason_seen[1], reason_seen[2], reason_seen[3], reason_seen[4],
             reason_seen[5]);
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

  initial begin
    rst_n = 1'b0;
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
