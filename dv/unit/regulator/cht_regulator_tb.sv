// =============================================================================
// cht_regulator_tb.sv : directed unit testbench of the regulator stage
// =============================================================================

module cht_regulator_tb;
  import cht_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  localparam int PORTS = CFG.ports;
  localparam int STREAMS = CFG.streams;
  localparam int QUEUES = shaper_queues(CFG);
  localparam int TABLE_BOUND = 512;
  localparam int WATCHDOG = 400000;
  localparam time_t SPAN_30 = time_t'(1) << 30;
  localparam time_t SPAN_31 = time_t'(1) << 31;

  // Rates in Q8.16 ticks per byte
  localparam logic [RATE_W-1:0] RATE_ONE = 24'h01_0000;
  localparam logic [RATE_W-1:0] RATE_HALF = 24'h00_8000;
  localparam logic [RATE_W-1:0] RATE_ONE_AND_HALF = 24'h01_8000;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  time_t        now;
  logic         time_loaded;
  logic         init_done;
  logic         in_valid;
  logic         in_ready;
  cht_enq_t     in;
  logic         out_valid;
  logic         out_ready;
  cht_enq_t     out;
  logic         discard_valid;
  logic         discard_ready;
  cht_discard_t discard;
  logic         late_valid;
  sq_t          late_sq;
  cht_tbl_req_t tbl_req;
  cht_tbl_rsp_t tbl_rsp;

  cht_regulator #(
      .CFG      (CFG),
      .enq_t    (cht_enq_t),
      .discard_t(cht_discard_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .time_loaded  (time_loaded),
      .init_done    (init_done),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in           (in),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out          (out),
      .discard_valid(discard_valid),
      .discard_ready(discard_ready),
      .discard      (discard),
      .late_valid   (late_valid),
      .late_sq      (late_sq),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Checking
  // ===========================================================================

  int unsigned checks;
  int unsigned cycle;

  task automatic fail(string what);
    $display("TEST FAILED cycle %0d: %s", cycle, what);
    $fatal(1, "regulator mismatch");
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  // Every accepted record, every result and every late event, in order
  cht_enq_t     sent         [$];
  cht_enq_t     passed       [$];
  cht_discard_t dropped      [$];
  sq_t          late_seen    [$];
  int unsigned  accept_cycles[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_ready) begin
        sent.push_back(in);
        accept_cycles.push_back(cycle);
      end
      if (out_valid && out_ready) passed.push_back(out);
      if (discard_valid && discard_ready) dropped.push_back(discard);
      if (late_valid) late_seen.push_back(late_sq);
      checks++;
      if (!tbl_rsp.done && tbl_rsp.rdata != '0) fail("tbl_rsp.rdata not 0 without done");
      checks++;
      if (in_ready && !init_done) fail("in_ready before init_done");
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic sq_t queue_of(int egress, int ingress, int latency_class);
    return sq_t'((egress * PORTS + ingress) * 4 + latency_class);
  endfunction

  // A shaped frame of bank 0 with a valid tag of zero and t3 = t5
  function automatic cht_enq_t frame(int handle, bit regulated, int regulator, bit damped,
                                     int egress, int ingress, int latency_class, int length,
                                     time_t arrival);
    cht_enq_t record;
    record                   = '0;
    record.desc.stream_valid = 1'b1;
    record.desc.stream       = stream_t'(handle % STREAMS);
    record.desc.ingress_port = port_t'(ingress);
    record.desc.egress_port  = port_t'(egress);
    record.desc.length       = len_t'(length);
    record.desc.rx_time      = arrival;
    record.desc.proc_time    = arrival;
    record.desc.handle       = handle_t'(handle);
    record.desc.tag_present  = 1'b1;
    record.desc.tag_delay    = '0;
    record.shaped            = 1'b1;
    record.latency_class     = lc_t'(latency_class);
    record.traffic_class     = tc_t'(4 + latency_class);
    record.regulator_valid   = regulated;
    record.regulator         = regulated ? stream_t'(regulator) : '0;
    record.damp              = damped;
    record.share             = count_t'(16);
    record.eligibility       = arrival;
    record.deadline          = arrival;
    return record;
  endfunction

  task automatic send(cht_enq_t record);
    @(negedge clk);
    in_valid = 1'b1;
    in       = record;
    do @(posedge clk); while (!in_ready);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Frames offered back to back, one in every cycle while ready
  task automatic send_burst(cht_enq_t records[$]);
    foreach (records[index]) begin
      @(negedge clk);
      in_valid = 1'b1;
      in       = records[index];
      do @(posedge clk); while (!in_ready);
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic table_access(table_e table_id, bit write, bit bank, int index,
                              logic [TBL_DATA_W-1:0] wdata, output logic [TBL_DATA_W-1:0] rdata);
    int unsigned waited;
    @(negedge clk);
    tbl_req          = '0;
    tbl_req.valid    = 1'b1;
    tbl_req.write    = write;
    tbl_req.table_id = table_id;
    tbl_req.bank     = bank;
    tbl_req.index    = TBL_INDEX_W'(index);
    tbl_req.wdata    = wdata;
    waited           = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > TABLE_BOUND)
        fail($sformatf("table %0d index %0d not answered", table_id, index));
    end while (!tbl_rsp.done);
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic write_regulator(int index, logic [RATE_W-1:0] rate, int burst, int residence);
    logic [TBL_DATA_W-1:0] entry;
    logic [TBL_DATA_W-1:0] readback;
    entry                 = '0;
    entry[RATE_W-1:0]     = rate;
    entry[32+:BURST_W]    = BURST_W'(burst);
    entry[64+:DURATION_W] = DURATION_W'(residence);
    table_access(TBL_REGULATOR, 1'b1, 1'b0, index, entry, readback);
    check(readback == '0, "regulator write returns rdata 0");
    table_access(TBL_REGULATOR, 1'b0, 1'b0, index, '0, readback);
    check(readback == entry, $sformatf("regulator %0d read back %h", index, readback));
  endtask

  task automatic write_damper(int index, int value);
    logic [TBL_DATA_W-1:0] readback;
    table_access(TBL_DAMPER, 1'b1, 1'b0, index, TBL_DATA_W'(value), readback);
    table_access(TBL_DAMPER, 1'b0, 1'b0, index, '0, readback);
    check(readback == TBL_DATA_W'(value), $sformatf("damper %0d read back %h", index, readback));
  endtask

  task automatic read_state(int index, output time_t bet, output time_t ge);
    logic [TBL_DATA_W-1:0] readback;
    table_access(TBL_REG_STATE, 1'b0, 1'b0, index, '0, readback);
    check(readback[TBL_DATA_W-1:64] == '0, "state read upper words 0");
    bet = readback[31:0];
    ge  = readback[63:32];
  endtask

  task automatic expect_bet(int regulator, time_t want);
    time_t bet;
    time_t ge;
    read_state(regulator, bet, ge);
    check(bet == want, $sformatf("BET[%0d] = %h, want %h", regulator, bet, want));
  endtask

  task automatic expect_ge(sq_t queue, time_t want);
    time_t bet;
    time_t ge;
    read_state(int'(queue), bet, ge);
    check(ge == want, $sformatf("GE[%0d] = %h, want %h", queue, ge, want));
  endtask

  task automatic settle();
    repeat (40) @(posedge clk);
  endtask

  // Results in acceptance order, one expectation per frame
  task automatic expect_pass(int handle, time_t eligibility);
    cht_enq_t want;
    check(passed.size() != 0, $sformatf("frame %0d passes", handle));
    check(sent.size() != 0, "frame was accepted");
    want             = sent.pop_front();
    want.eligibility = eligibility;
    check(int'(want.desc.handle) == handle, $sformatf("accepted frame %0d in order", handle));
    check(passed[0] == want, $sformatf("frame %0d\n  got  %p\n  want %p", handle, passed[0], want));
    void'(passed.pop_front());
  endtask

  task automatic expect_drop(int handle, drop_reason_e reason);
    cht_discard_t want;
    cht_enq_t     record;
    check(dropped.size() != 0, $sformatf("frame %0d is discarded", handle));
    record            = sent.pop_front();
    want              = '0;
    want.handle       = record.desc.handle;
    want.stream_valid = record.desc.stream_valid;
    want.stream       = record.desc.stream;
    want.reason       = reason;
    check(int'(record.desc.handle) == handle, $sformatf("accepted frame %0d in order", handle));
    check(dropped[0] == want, $sformatf(
          "discard of %0d\n  got  %p\n  want %p", handle, dropped[0], want));
    void'(dropped.pop_front());
  endtask

  task automatic expect_drained();
    check(passed.size() == 0, $sformatf("%0d unexpected results", passed.size()));
    check(dropped.size() == 0, $sformatf("%0d unexpected discards", dropped.size()));
    check(sent.size() == 0, $sformatf("%0d frames without a result", sent.size()));
  endtask

  task automatic expect_late(sq_t queues[$]);
    check(late_seen.size() == queues.size(), $sformatf(
          "%0d late events, want %0d", late_seen.size(), queues.size()));
    foreach (queues[index]) begin
      check(late_seen[index] == queues[index], $sformatf(
            "late event %0d on queue %0d", index, late_seen[index]));
    end
    late_seen.delete();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Expected eligibility times and states are worked out by hand from the
  // arithmetic of the specification, in the comments next to each frame.

  // Idle gap beyond 2^31 ticks on a regulated stream (design review DR-2)
  task automatic test_idle();
    sq_t   queue;
    time_t after_gap;

    queue = queue_of(1, 2, 0);
    write_regulator(5, RATE_ONE, 200, 1000);
    now = 1000;

    // LRD = 100, EFD = 200, bucket full after reset
    send(frame(1, 1, 5, 0, 1, 2, 0, 100, 1000));  // E = 1000, BET = 1000 - 200 + 100 = 900
    send(frame(2, 1, 5, 0, 1, 2, 0, 100, 1010));  // SET 1000 < t5, E = 1010, BET = 1000
    send(frame(3, 1, 5, 0, 1, 2, 0, 100, 1020));  // SET = 1100 = E, BET = 1100
    settle();
    expect_pass(1, 1000);
    expect_pass(2, 1010);
    expect_pass(3, 1100);
    expect_bet(5, 1100);
    expect_ge(queue, 1100);

    // Local time runs 2^16 ticks per cycle here, so one sweep pass at idle
    // (2 x CFG.streams cycles) still sees less than 2^30 ticks go by.
    repeat ((SPAN_31 >> 16) + 64) begin
      @(negedge clk);
      now = now + 32'h0001_0000;
    end
    after_gap = now;
    check(after_gap - 32'd1100 > SPAN_31, "gap is beyond 2^31 ticks");

    // A stale BET of 1100 would read as 2^31 ticks ahead and fail residence
    send(frame(4, 1, 5, 0, 1, 2, 0, 100, after_gap));  // E = t5, BET = t5 - 100
    send(frame(5, 1, 5, 0, 1, 2, 0, 100, after_gap));  // SET = t5 = E, BET = t5
    send(frame(6, 1, 5, 0, 1, 2, 0, 100, after_gap));  // SET = t5 + 100 = E
    settle();
    expect_pass(4, after_gap);
    expect_pass(5, after_gap);
    expect_pass(6, after_gap + 100);
    expect_bet(5, after_gap + 100);
    expect_ge(queue, after_gap + 100);
    expect_drained();
    check(late_seen.size() == 0, "no late event");
  endtask

  // Tags of 0, delta - 1, delta, 2^31 + 1 and all ones (design review DR-9)
  task automatic test_tags();
    sq_t      queue;
    sq_t      other_queue;
    cht_enq_t record;

    queue       = queue_of(2, 1, 1);
    other_queue = queue_of(2, 3, 1);
    write_damper(2 * 4 + 1, 5000);  // delta of egress 2, class 1
    write_damper(64 + 1, 0);  // link delay of ingress 1
    write_damper(64 + 3, 100);  // link delay of ingress 3

    // A = tag, t3 = t5, no regulator; frames spaced past the previous E
    now = 10000;
    record = frame(11, 0, 0, 1, 2, 1, 1, 64, 10000);
    send(record);  // A = 0, t7 = 15000
    now = 20000;
    record = frame(12, 0, 0, 1, 2, 1, 1, 64, 20000);
    record.desc.tag_delay = 4999;
    send(record);  // A = delta - 1, t7 = 20001
    now = 30000;
    record = frame(13, 0, 0, 1, 2, 1, 1, 64, 30000);
    record.desc.tag_delay = 5000;
    send(record);  // A = delta, late, E = t5
    now = 40000;
    record = frame(14, 0, 0, 1, 2, 1, 1, 64, 40000);
    record.desc.tag_delay = SPAN_31 + 1;
    send(record);  // late, E = t5
    now = 50000;
    record = frame(15, 0, 0, 1, 2, 1, 1, 64, 50000);
    record.desc.tag_delay = '1;
    send(record);  // late, E = t5

    // Ingress 3: link delay 100, t5 - t3 = 40, so A = tag + 140
    now                     = 60000;
    record                  = frame(16, 0, 0, 1, 2, 3, 1, 64, 60000);
    record.desc.rx_time     = 60000 - 40;
    record.desc.tag_present = 1'b0;
    record.desc.tag_delay   = '1;
    send(record);  // missing tag counts 0, A = 140, t7 = 64860
    now = 70000;
    record = frame(17, 0, 0, 1, 2, 3, 1, 64, 70000);
    record.desc.rx_time = 70000 - 40;
    record.desc.tag_delay = 32'hFFFF_FFC0;
    send(record);  // sum saturates, late, E = t5
    now = 80000;
    record = frame(18, 0, 0, 0, 2, 3, 1, 64, 80000);
    record.desc.tag_delay = 32'hFFFF_FFC0;
    send(record);  // not damped, E = t5

    settle();
    expect_pass(11, 15000);
    expect_pass(12, 20001);
    expect_pass(13, 30000);
    expect_pass(14, 40000);
    expect_pass(15, 50000);
    expect_pass(16, 64860);
    expect_pass(17, 70000);
    expect_pass(18, 80000);
    expect_ge(queue, 50000);
    expect_ge(other_queue, 80000);
    expect_drained();
    expect_late({queue, queue, queue, other_queue});
  endtask

  // Residence and nonconforming discards leave BET and GE unchanged
  task automatic test_discard();
    sq_t      queue;
    sq_t      damped_queue;
    cht_enq_t record;

    queue        = queue_of(3, 0, 2);
    damped_queue = queue_of(4, 0, 3);
    write_regulator(7, RATE_ONE, 300, 500);
    write_regulator(8, RATE_ONE, 200, 100000);
    write_damper(4 * 4 + 3, 1000);
    write_damper(64 + 0, 0);

    // Residence: LRD = EFD = 300, M = 500, all at t5 = 100000
    now = 100000;
    send(frame(21, 1, 7, 0, 3, 0, 2, 300, 100000));  // E = 100000, BET = 100000
    send(frame(22, 1, 7, 0, 3, 0, 2, 300, 100000));  // SET = 100300 = E, BET = 100300
    send(frame(23, 1, 7, 0, 3, 0, 2, 300, 100000));  // SET - t5 = 600 > M
    settle();
    expect_pass(21, 100000);
    expect_pass(22, 100300);
    expect_drop(23, DROP_RESIDENCE);
    expect_bet(7, 100300);
    expect_ge(queue, 100300);
    send(frame(24, 1, 7, 0, 3, 0, 2, 100, 100000));  // SET = 100400, 400 <= M, BET = SET
    settle();
    expect_pass(24, 100400);
    expect_bet(7, 100400);
    expect_ge(queue, 100400);

    // Nonconforming: delta = 1000, A = 0, so u = 1000, EFD = 200
    now = 200000;
    send(frame(31, 1, 8, 1, 4, 0, 3, 500, 200000));  // E = 201000, BET = 201000 - 200 + 500
    send(frame(32, 1, 8, 1, 4, 0, 3, 500, 200000));  // SET - t5 = 1800 > u + 2
    settle();
    expect_pass(31, 201000);
    expect_drop(32, DROP_NONCONFORM);
    expect_bet(8, 201300);
    expect_ge(damped_queue, 201000);

    // A conforming queue-mate is not delayed by the refused frame
    send(frame(33, 0, 0, 1, 4, 0, 3, 64, 200000));  // E = max(t7, GE) = 201000
    now = 200500;
    send(frame(34, 1, 8, 1, 4, 0, 3, 200, 200500));  // SET = 201500 = t7, E = 201500
    send(frame(35, 1, 8, 1, 4, 0, 3, 3, 200500));  // SET = 201503 = t7 + 3
    now = 200501;
    send(frame(36, 1, 8, 1, 4, 0, 3, 2, 200501));  // SET = 201502 = t7 + 1, E = t7, BET = SET
    settle();
    expect_pass(33, 201000);
    expect_pass(34, 201500);
    expect_drop(35, DROP_NONCONFORM);
    expect_pass(36, 201501);
    expect_bet(8, 201502);
    expect_ge(damped_queue, 201501);

    // Residence from the damper time alone, then a queue-mate unaffected
    write_regulator(9, RATE_ONE, 100, 50);
    now = 300000;
    send(frame(37, 1, 9, 1, 4, 0, 3, 100, 300000));  // u = 1000 > M = 50
    settle();
    expect_drop(37, DROP_RESIDENCE);
    send(frame(38, 0, 0, 1, 4, 0, 3, 64, 300000));  // E = t7 = 301000
    settle();
    expect_pass(38, 301000);
    expect_ge(damped_queue, 301000);

    // Both checks hold: nonconforming is reported, on queue (4, 1, 3)
    write_regulator(13, RATE_ONE, 100, 1500);
    send(frame(39, 1, 13, 1, 4, 1, 3, 1000, 300000));  // E = t7 = 301000, BET = 301900
    send(frame(40, 1, 13, 1, 4, 1, 3, 1000, 300000));  // SET - t5 = 2900, above u + 2 and M
    settle();
    expect_pass(39, 301000);
    expect_drop(40, DROP_NONCONFORM);
    expect_bet(13, 301900);
    expect_ge(queue_of(4, 1, 3), 301000);
    expect_drained();
    check(late_seen.size() == 0, "no late event");
  endtask

  // Damped frames inside the 2-tick allowance leave at t7, and so do their
  // queue-mates. Stream A has regulator 14, stream B none, both share one
  // queue with delta = 1000 and A = 0, so u = 1000 for every frame.
  task automatic test_allowance();
    cht_enq_t burst       [$];
    sq_t      queue;
    sq_t      other_queue;

    queue       = queue_of(7, 0, 2);
    other_queue = queue_of(7, 1, 2);
    write_regulator(14, RATE_ONE, 100, 100000);
    write_regulator(15, RATE_ONE, 100, 1001);
    write_damper(7 * 4 + 2, 1000);

    // LRD = EFD = 100, bucket full before frame 51
    now = 700000;
    burst.push_back(frame(51, 1, 14, 1, 7, 0, 2, 100, 700000));  // E = t7, BET = 701000
    burst.push_back(frame(52, 0, 0, 1, 7, 0, 2, 64, 700000));  // E = t7 = 701000
    burst.push_back(frame(53, 1, 14, 1, 7, 0, 2, 100, 700099));  // d(SET) = 1001 = u + 1
    burst.push_back(frame(54, 0, 0, 1, 7, 0, 2, 64, 700099));  // own t7 = 701099
    burst.push_back(frame(55, 1, 14, 1, 7, 0, 2, 100, 700198));  // d(SET) = 1002 = u + 2
    burst.push_back(frame(56, 0, 0, 1, 7, 0, 2, 64, 700198));  // own t7 = 701198
    send_burst(burst);
    settle();

    // 53: E = t7 = 701099, d(BFT) = 1001 > e, BET = SET = 701100
    // 55: E = t7 = 701198, d(BFT) = 1002 > e, BET = SET = 701200
    expect_pass(51, 701000);
    expect_pass(52, 701000);
    expect_pass(53, 701099);
    expect_pass(54, 701099);
    expect_pass(55, 701198);
    expect_pass(56, 701198);
    expect_bet(14, 701200);
    expect_ge(queue, 701198);

    // 57: d(SET) = 1003 = u + 3 is refused, state unchanged.
    // 59: LRD = 103, d(SET) = 1002, d(BFT) = 999 <= e = 1000, so
    // BET = E - EFD + LRD = 701301 - 100 + 103.
    burst.delete();
    burst.push_back(frame(57, 1, 14, 1, 7, 0, 2, 100, 700297));
    burst.push_back(frame(58, 0, 0, 1, 7, 0, 2, 64, 700297));  // own t7 = 701297
    burst.push_back(frame(59, 1, 14, 1, 7, 0, 2, 103, 700301));
    burst.push_back(frame(60, 0, 0, 1, 7, 0, 2, 64, 700301));  // own t7 = 701301
    send_burst(burst);
    settle();
    expect_drop(57, DROP_NONCONFORM);
    expect_pass(58, 701297);
    expect_pass(59, 701301);
    expect_pass(60, 701301);
    expect_bet(14, 701304);
    expect_ge(queue, 701301);

    // Residence takes e, not SET: M = 1001 and d(SET) = 1002 still pass
    now = 800000;
    burst.delete();
    burst.push_back(frame(61, 1, 15, 1, 7, 1, 2, 100, 800000));  // E = 801000, BET = 801000
    burst.push_back(frame(62, 1, 15, 1, 7, 1, 2, 100, 800098));  // E = t7 = 801098
    send_burst(burst);
    settle();
    expect_pass(61, 801000);
    expect_pass(62, 801098);
    expect_bet(15, 801100);
    expect_ge(other_queue, 801098);
    expect_drained();
    check(late_seen.size() == 0, "no late event");
  endtask

  // Back-to-back frames of one stream and of one queue, one per slot (DR-3)
  task automatic test_b2b();
    cht_enq_t    burst [$];
    sq_t         queue;
    time_t       want;
    int unsigned first;

    queue = queue_of(5, 6, 0);

    // LRD = ceil(101 / 2) = 51, EFD = 500, all at t5 = 300000
    write_regulator(9, RATE_HALF, 1000, 100000);
    now = 300000;
    for (int index = 0; index < 12; index++) begin
      burst.push_back(frame(100 + index, 1, 9, 0, 5, 6, 0, 101, 300000));
    end
    send_burst(burst);
    settle();

    // BET after frame n (from 1) is 299551 + 51 (n - 1); SET passes t5 at n = 10
    for (int index = 0; index < 12; index++) begin
      want = (index < 9) ? 300000 : 299551 + 51 * index;
      expect_pass(100 + index, want);
    end
    expect_bet(9, 299551 + 51 * 11);
    expect_ge(queue, 299551 + 51 * 11);

    // One per slot: every acceptance two cycles after the previous one
    first = accept_cycles[0];
    foreach (accept_cycles[index]) begin
      check(accept_cycles[index] == first + 2 * index, "one frame per slot");
    end
    accept_cycles.delete();

    // Two streams on one queue, interleaved, and only stream A regulated.
    // LRD = EFD = ceil(43 x 1.5) = 65.
    write_regulator(10, RATE_ONE_AND_HALF, 43, 100000);
    queue = queue_of(5, 7, 1);
    burst.delete();
    now = 400000;
    for (int index = 0; index < 4; index++) begin
      burst.push_back(frame(200 + 2 * index, 1, 10, 0, 5, 7, 1, 43, 400000));
      burst.push_back(frame(201 + 2 * index, 0, 0, 0, 5, 7, 1, 64, 400000));
    end
    send_burst(burst);
    settle();

    // A(n) = 400000 + 65 (n - 1), and each B takes the A ahead of it
    for (int index = 0; index < 4; index++) begin
      expect_pass(200 + 2 * index, 400000 + 65 * index);
      expect_pass(201 + 2 * index, 400000 + 65 * index);
    end
    expect_bet(10, 400000 + 65 * 3);
    expect_ge(queue, 400000 + 65 * 3);
    foreach (accept_cycles[index]) begin
      check(accept_cycles[index] == accept_cycles[0] + 2 * index, "one frame per slot");
    end
    accept_cycles.delete();
    expect_drained();
  endtask

  // Shaped frames in every slot: the sweep takes one slot after 16,384
  task automatic test_busy();
    cht_enq_t    burst[$];
    int unsigned gaps;
    int unsigned frames;

    frames = 20000;
    now    = 600000;
    for (int index = 0; index < frames; index++) begin
      burst.push_back(frame(1000 + index, 0, 0, 0, 6, 2, 0, 64, 600000));
    end
    send_burst(burst);
    settle();
    for (int index = 0; index < frames; index++) begin
      expect_pass(1000 + index, 600000);
    end
    gaps = 0;
    for (int index = 1; index < frames; index++) begin
      if (accept_cycles[index] != accept_cycles[index-1] + 2) begin
        gaps++;
        check(accept_cycles[index] == accept_cycles[index-1] + 4, $sformatf(
              "intake gap of %0d cycles", accept_cycles[index] - accept_cycles[index-1]));
      end
    end
    check(gaps == 1, $sformatf("%0d slots taken from %0d frames, want 1", gaps, frames));
    accept_cycles.delete();
    expect_drained();
  endtask

  // Time load between two bursts of one stream
  task automatic test_load();
    sq_t         queue;
    time_t       loaded;
    time_t       bet;
    time_t       ge;
    int unsigned closed;

    queue = queue_of(0, 1, 2);
    write_regulator(12, RATE_ONE, 100, 1000);
    now = 500000;
    send(frame(41, 1, 12, 0, 0, 1, 2, 100, 500000));  // E = 500000, BET = 500000
    send(frame(42, 1, 12, 0, 0, 1, 2, 100, 500000));  // SET = 500100 = E
    settle();
    expect_pass(41, 500000);
    expect_pass(42, 500100);
    expect_bet(12, 500100);

    // Load near the wrap and hold local time still through the fill
    loaded = 32'hFFFF_FF00;
    @(negedge clk);
    now         = loaded;
    time_loaded = 1'b1;
    @(negedge clk);
    time_loaded = 1'b0;
    in_valid    = 1'b1;
    in          = frame(43, 1, 12, 0, 0, 1, 2, 100, loaded + 16);
    closed      = 0;
    while (!in_ready) begin
      @(negedge clk);
      closed++;
      if (closed == 20) begin
        // A state read during the fill returns the fill value now - 2^30
        fork
          begin
            read_state(12, bet, ge);
            check(bet == loaded - SPAN_30, $sformatf("BET during fill %h", bet));
            check(ge == loaded - SPAN_30, $sformatf("GE during fill %h", ge));
          end
        join_none
      end
    end
    check(closed >= STREAMS, $sformatf("intake held %0d cycles for the fill", closed));
    check(closed <= STREAMS + 16, $sformatf("intake held %0d cycles", closed));
    @(negedge clk);
    in_valid = 1'b0;
    wait fork;

    // A stale BET of 500100 would read as ahead of t5 and fail residence.
    // Frame 43: E = t5, BET = t5. Frame 44: SET = t5 + 300 = E, past 2^32,
    // and BET = E - EFD + LRD = t5 + 500.
    now = loaded + 16;
    send(frame(44, 1, 12, 0, 0, 1, 2, 300, loaded + 16));
    settle();
    expect_pass(43, loaded + 16);
    expect_pass(44, loaded + 316);
    expect_bet(12, loaded + 516);
    expect_ge(queue, loaded + 316);
    expect_drained();
  endtask

  // Table map corners
  task automatic test_tables();
    logic [TBL_DATA_W-1:0] readback;
    table_access(TBL_REGULATOR, 1'b0, 1'b1, 5, '0, readback);
    check(readback == '0, "bank 1 of the regulator table is cleared");
    table_access(TBL_REGULATOR, 1'b1, 1'b0, STREAMS, '1, readback);
    table_access(TBL_REGULATOR, 1'b0, 1'b0, STREAMS, '0, readback);
    check(readback == '0, "regulator index out of range reads 0");
    table_access(TBL_DAMPER, 1'b1, 1'b0, 64 + PORTS, '1, readback);
    table_access(TBL_DAMPER, 1'b0, 1'b0, 64 + PORTS, '0, readback);
    check(readback == '0, "damper index out of range reads 0");
    table_access(TBL_DAMPER, 1'b1, 1'b1, 64 + PORTS - 1, 32'h3FFF_FFFF, readback);
    table_access(TBL_DAMPER, 1'b0, 1'b1, 64 + PORTS - 1, '0, readback);
    check(readback == TBL_DATA_W'(32'h3FFF_FFFF), "link delay in bank 1");
    table_access(TBL_REG_STATE, 1'b1, 1'b0, 0, '1, readback);
    check(readback == '0, "state write answered with 0");

    // Delta writes in one bank leave the link delays of both banks alone
    for (int index = 0; index < 4 * PORTS; index++) begin
      table_access(TBL_DAMPER, 1'b1, 1'b0, index, TBL_DATA_W'(32'h0123_4567), readback);
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        table_access(TBL_DAMPER, 1'b0, 1'(bank), 64 + port, '0, readback);
        check(readback == ((bank == 1 && port == PORTS - 1) ? TBL_DATA_W'(32'h3FFF_FFFF) : '0),
              $sformatf(
              "link delay %0d of bank %0d reads %h after delta writes", port, bank, readback));
      end
    end
    for (int index = 0; index < 4 * PORTS; index++) begin
      table_access(TBL_DAMPER, 1'b1, 1'b0, index, '0, readback);
    end
  endtask

  // A state read during a burst with idle slots takes an idle slot, not intake
  // State reads past the regulators or the shaper queues, during a fill and
  // after it, return 0 in the word that has no entry
  task automatic check_state_word(int index, time_t fill, bit filling);
    time_t bet;
    time_t ge;
    read_state(index, bet, ge);
    if (index >= STREAMS) check(bet == '0, $sformatf("BET word of index %0d is %h", index, bet));
    else if (filling) check(bet == fill, $sformatf("BET[%0d] during fill %h", index, bet));
    if (index >= QUEUES) check(ge == '0, $sformatf("GE word of index %0d is %h", index, ge));
    else if (filling) check(ge == fill, $sformatf("GE[%0d] during fill %h", index, ge));
  endtask

  task automatic test_fill_reads();
    time_t loaded;
    int    indices[3];
    indices[0] = (STREAMS < QUEUES) ? STREAMS : QUEUES;
    indices[1] = (STREAMS < QUEUES) ? QUEUES - 1 : STREAMS - 1;
    indices[2] = (STREAMS < QUEUES) ? QUEUES : STREAMS;

    // The fill of a time load answers every read with its value
    loaded = 32'h4000_1000;
    @(negedge clk);
    now         = loaded;
    time_loaded = 1'b1;
    @(negedge clk);
    time_loaded = 1'b0;
    foreach (indices[i]) check_state_word(indices[i], loaded - SPAN_30, 1'b1);
    check(!in_ready, "fill over before the reads");
    wait (in_ready);

    foreach (indices[i]) check_state_word(indices[i], '0, 1'b0);
  endtask

  task automatic test_table_slot();
    cht_enq_t                     burst    [$];
    cht_enq_t                     record;
    logic        [TBL_DATA_W-1:0] readback;
    int unsigned                  frames;

    frames = 4000;
    now    = 600000;
    for (int index = 0; index < frames; index++) begin
      record = frame(1000 + index, 0, 0, 0, 6, 2, 0, 64, 600000);
      if (index % 4 == 3) record.shaped = 1'b0;
      burst.push_back(record);
    end
    fork
      send_burst(burst);
      begin
        repeat (400) @(posedge clk);
        for (int read = 0; read < 8; read++) begin
          table_access(TBL_REG_STATE, 1'b0, 1'b0, read, '0, readback);
          repeat (100) @(posedge clk);
        end
      end
    join
    settle();
    for (int index = 0; index < frames; index++) begin
      expect_pass(1000 + index, 600000);
    end
    for (int index = 1; index < frames; index++) begin
      check(accept_cycles[index] == accept_cycles[index-1] + 2, $sformatf(
            "intake gap of %0d cycles before frame %0d with idle slots available",
            accept_cycles[index] - accept_cycles[index-1],
            index
            ));
    end
    accept_cycles.delete();
    expect_drained();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  string       test_name;
  int unsigned restart_cycle;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "idle";
    rst_n         = 1'b0;
    now           = '0;
    time_loaded   = 1'b0;
    in_valid      = 1'b0;
    in            = '0;
    out_ready     = 1'b1;
    discard_ready = 1'b1;
    tbl_req       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // A time load in the middle of the first fill starts it again
    if (test_name == "fill_reads") begin
      repeat (100) @(negedge clk);
      check(!init_done, "init_done before the fill ended");
      restart_cycle = cycle;
      now           = 32'h2000_0400;
      time_loaded   = 1'b1;
      @(negedge clk);
      time_loaded = 1'b0;
      wait (init_done);
      check(cycle >= restart_cycle + STREAMS, $sformatf(
            "init_done %0d cycles after the time load", cycle - restart_cycle));
      check(cycle <= restart_cycle + STREAMS + 16, $sformatf(
            "init_done %0d cycles after the time load", cycle - restart_cycle));
      expect_bet(1, 32'h2000_0400 - SPAN_30);
    end

    wait (init_done);
    check(cycle >= STREAMS, $sformatf("init_done after %0d cycles", cycle));

    test_tables();
    case (test_name)
      "idle":       test_idle();
      "tags":       test_tags();
      "discard":    test_discard();
      "b2b":        test_b2b();
      "load":       test_load();
      "busy":       test_busy();
      "allowance":  test_allowance();
      "table_slot": test_table_slot();
      "fill_reads": test_fill_reads();
      default:      fail($sformatf("unknown test %s", test_name));
    endcase

    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
