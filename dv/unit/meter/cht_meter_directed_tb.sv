// =============================================================================
// cht_meter_directed_tb.sv : directed bring-up cases of the meter engine
// =============================================================================

module cht_meter_directed_tb;
  import cht_pkg::*;
  import cht_meter_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  localparam int WATCHDOG = 400000;
  localparam int PASS = 0;
  localparam int MARK = 1;
  localparam int DROP = 2;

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
  cht_enq_t            in;
  logic                out_valid;
  logic                out_ready;
  cht_enq_t            out;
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
      .CFG      (CFG),
      .enq_t    (cht_enq_t),
      .discard_t(cht_discard_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .now            (now),
      .time_loaded    (time_loaded),
      .init_done      (init_done),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in             (in),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out            (out),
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

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $display("ERROR %s: expected %0d, seen %0d", what, expected, seen);
    end
  endtask

  // ===========================================================================
  // Configuration helpers, field positions of the table layout
  // ===========================================================================

  function automatic logic [127:0] general_entry(bit frames, bit hold, int k, int hold_limit,
                                                 logic [31:0] admit);
    logic [127:0] entry;
    entry        = '0;
    entry[0]     = frames;
    entry[1]     = hold;
    entry[6:2]   = 5'(k);
    entry[36:7]  = 30'(hold_limit);
    entry[95:64] = admit;
    return entry;
  endfunction

  function automatic logic [63:0] window_entry(longint threshold, int near, int far, bit enable,
                                               bit jumping, int period);
    logic [63:0] entry;
    entry        = '0;
    entry[43:0]  = 44'(threshold);
    entry[49:44] = 6'(near);
    entry[55:50] = 6'(far);
    entry[56]    = enable;
    entry[57]    = jumping;
    entry[60:58] = 3'(period);
    return entry;
  endfunction

  // Admit table with one verdict per index
  function automatic logic [31:0] admit_table(int verdict[16]);
    logic [31:0] table_bits;
    for (int index = 0; index < 16; index++) begin
      table_bits[2*index+:2] = 2'(verdict[index]);
    end
    return table_bits;
  endfunction

  task automatic table_access(bit write, table_e table_id, int index, logic [127:0] wdata,
                              output logic [127:0] rdata);
    @(negedge clk);
    tbl_req.valid    = 1'b1;
    tbl_req.write    = write;
    tbl_req.table_id = table_id;
    tbl_req.bank     = 1'b0;
    tbl_req.index    = 16'(index);
    tbl_req.wdata    = wdata;
    do @(posedge clk); while (!tbl_rsp.done);
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
  endtask

  task automatic write_meter(int meter, logic [127:0] general, logic [63:0] window[4]);
    logic [127:0] unused;
    table_access(1'b1, TBL_METER_CFG, 4 * meter, general, unused);
    table_access(1'b1, TBL_METER_CFG, 4 * meter + 1, {window[1], window[0]}, unused);
    table_access(1'b1, TBL_METER_CFG, 4 * meter + 2, {window[3], window[2]}, unused);
  endtask

  // ===========================================================================
  // Enqueue driver and monitor
  // ===========================================================================

  cht_enq_t sent[$];
  typedef struct {
    bit       dropped;
    cht_enq_t record;
  } outcome_t;
  outcome_t seen            [$];
  int       handle_next = 1;

  function automatic cht_enq_t record_for(bit metered, int meter, time_t t5, int length);
    cht_enq_t record;
    record                   = '0;
    record.desc.stream_valid = 1'b1;
    record.desc.stream       = stream_t'(meter);
    record.desc.length       = len_t'(length);
    record.desc.proc_time    = t5;
    record.desc.handle       = handle_t'(handle_next);
    record.meter_valid       = metered;
    record.meter             = metered ? meter_t'(meter) : '0;
    record.eligibility       = t5;
    record.deadline          = t5;
    handle_next++;
    return record;
  endfunction

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      void'(sent.pop_front());
    end
  end

  always @(negedge clk) begin
    in_valid <= (sent.size() != 0) && rst_n;
    in       <= (sent.size() != 0) ? sent[0] : '0;
  end

  always @(posedge clk) begin
    if (out_valid && out_ready) begin
      seen.push_back('{dropped: 1'b0, record: out});
    end
    if (discard_valid && discard_ready) begin
      outcome_t outcome;
      outcome.dropped = 1'b1;
      outcome.record = '0;
      outcome.record.desc.handle = discard.handle;
      expect_equal("discard reason", discard.reason, DROP_METER);
      seen.push_back(outcome);
    end
  end

  // Send records back to back and compare each verdict in order
  task automatic run_records(cht_enq_t records[$], int verdicts[$]);
    int first;
    first = seen.size();
    foreach (records[index]) sent.push_back(records[index]);
    wait (seen.size() == first + records.size());
    foreach (records[index]) begin
      outcome_t outcome;
      outcome = seen[first+index];
      expect_equal($sformatf("record %0d handle", index), outcome.record.desc.handle,
                   records[index].desc.handle);
      expect_equal($sformatf("record %0d dropped", index), outcome.dropped,
                   verdicts[index] == DROP);
      if (!outcome.dropped) begin
        expect_equal($sformatf("record %0d marked", index), outcome.record.marked,
                     verdicts[index] == MARK);
      end
    end
  endtask

  // ===========================================================================
  // Head checks
  // ===========================================================================

  task automatic head_check(int sq, int meter, time_t key, int length, output bit pass,
                            output bit mark, output time_t next_key);
    @(negedge clk);
    check_req_valid  = 1'b1;
    check_req.sq     = sq_t'(sq);
    check_req.meter  = meter_t'(meter);
    check_req.key    = key;
    check_req.length = len_t'(length);
    do @(posedge clk); while (!check_req_ready);
    @(negedge clk);
    check_req_valid = 1'b0;
    do @(posedge clk); while (!(check_rsp_valid && check_rsp.sq == sq_t'(sq)));
    pass     = check_rsp.pass;
    mark     = check_rsp.mark;
    next_key = check_rsp.next_key;
  endtask

  // ===========================================================================
  // Trace of sweeper visits
  // ===========================================================================

  bit     sweep_seen;
  int     sweep_meter;
  time_t  sweep_granule;
  int     traces;
  int     sum_meter = -1;
  sum_t   sum_before     [$];
  longint sum_cycle      [$];

  bit     show_trace;
  initial show_trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_valid) begin
      traces++;
      if (show_trace && trace.kind != KIND_SWEEP) begin
        $display(
            "[%0d] trace kind %0d meter %0d t %0d e %0d S %0d counts %0d %0d index %0d verdict %0d",
            cycle, trace.kind, trace.meter, trace.check_time, trace.granule, trace.sum,
            trace.count[0], trace.count[1], trace.index, trace.verdict);
      end
      if (trace.kind == KIND_ENQUEUE && 32'(trace.meter) == sum_meter) begin
        sum_before.push_back(trace.sum);
        sum_cycle.push_back(cycle);
      end
      if (trace.kind == KIND_SWEEP && 32'(trace.meter) == sweep_meter) begin
        sweep_seen    = 1'b1;
        sweep_granule = trace.granule;
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  int all_pass[16] = '{default: PASS};

  // Leaky bucket of 300 bytes over 4 granules of 16 ticks
  task automatic case_leaky_bucket();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];
    logic [127:0] rdata;

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(300, 0, 4, 1'b1, 1'b0, 0);
    write_meter(0, general_entry(1'b0, 1'b0, 4, 0, admit_table(admit)), window);

    now = 160;
    records = '{
        record_for(1, 0, 160, 100),
        record_for(1, 0, 161, 100),
        record_for(1, 0, 165, 100),
        record_for(1, 0, 170, 100)
    };
    verdicts = '{PASS, PASS, PASS, DROP};
    run_records(records, verdicts);

    now = 210;
    records = '{record_for(1, 0, 208, 64)};
    verdicts = '{DROP};
    run_records(records, verdicts);

    now = 226;
    records = '{record_for(1, 0, 224, 100)};
    verdicts = '{PASS};
    run_records(records, verdicts);

    // Ring read at granule 14: S = 400, slots 10 to 13 hold 300
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 16, '0, rdata);
    expect_equal("ring S", rdata[43:0], 400);
    expect_equal("ring G", rdata[75:44], 14);
    expect_equal("ring e", rdata[107:76], 14);
    expect_equal("ring kS", rdata[112:108], 4);
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 4, '0, rdata);
    expect_equal("slot 8", rdata[43:0], 0);
    expect_equal("slot 9", rdata[87:44], 0);
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 5, '0, rdata);
    expect_equal("slot 10", rdata[43:0], 300);
    expect_equal("slot 11", rdata[87:44], 300);
    expect_equal("slot e", rdata[119:88], 14);
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 6, '0, rdata);
    expect_equal("slot 12", rdata[43:0], 300);
    expect_equal("slot 13", rdata[87:44], 300);
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 7, '0, rdata);
    expect_equal("slot 14", rdata[43:0], 0);
    table_access(1'b0, TBL_METER_RING, 32 * 0 + 17, '0, rdata);
    expect_equal("reserved ring part", rdata != '0, 0);
  endtask

  // Jumping window of 2 frames per period of 4 granules of 4 ticks
  task automatic case_jumping_window();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(2, 0, 0, 1'b1, 1'b1, 2);
    write_meter(3, general_entry(1'b1, 1'b0, 2, 0, admit_table(admit)), window);

    now = 32;
    records = '{record_for(1, 3, 32, 64), record_for(1, 3, 33, 64), record_for(1, 3, 34, 64)};
    verdicts = '{PASS, PASS, DROP};
    run_records(records, verdicts);

    now = 45;
    records = '{
        record_for(1, 3, 44, 64),
        record_for(1, 3, 48, 64),
        record_for(1, 3, 49, 64),
        record_for(1, 3, 50, 64)
    };
    verdicts = '{DROP, PASS, PASS, DROP};
    run_records(records, verdicts);
  endtask

  // Two windows: over 1 frame in 2 granules marks, over 3 in 8 drops
  task automatic case_multi_window();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];

    admit = all_pass;
    admit[1] = MARK;
    admit[2] = DROP;
    admit[3] = DROP;
    window = '{default: '0};
    window[0] = window_entry(1, 0, 2, 1'b1, 1'b0, 0);
    window[1] = window_entry(3, 0, 8, 1'b1, 1'b0, 0);
    write_meter(4, general_entry(1'b1, 1'b0, 0, 0, admit_table(admit)), window);

    now = 100;
    records = '{
        record_for(1, 4, 100, 64),
        record_for(1, 4, 100, 64),
        record_for(1, 4, 101, 64),
        record_for(1, 4, 102, 64),
        record_for(1, 4, 103, 64),
        record_for(1, 4, 110, 64)
    };
    verdicts = '{PASS, MARK, MARK, DROP, DROP, PASS};
    run_records(records, verdicts);
  endtask

  // Four frames per 32 granules, then lags of 31, 32, 40 and 1,000 granules
  task automatic case_long_lag();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(4, 0, 32, 1'b1, 1'b0, 0);
    write_meter(6, general_entry(1'b1, 1'b0, 3, 0, admit_table(admit)), window);

    now = 50 * 8;
    records = '{
        record_for(1, 6, 400, 64),
        record_for(1, 6, 401, 64),
        record_for(1, 6, 402, 64),
        record_for(1, 6, 403, 64),
        record_for(1, 6, 404, 64)
    };
    verdicts = '{PASS, PASS, PASS, PASS, DROP};
    run_records(records, verdicts);

    now = 81 * 8;
    records = '{
        record_for(1, 6, 81 * 8, 64),
        record_for(1, 6, 82 * 8, 64),
        record_for(1, 6, 82 * 8 + 1, 64),
        record_for(1, 6, 82 * 8 + 2, 64),
        record_for(1, 6, 82 * 8 + 3, 64),
        record_for(1, 6, 122 * 8, 64),
        record_for(1, 6, 1122 * 8, 64)
    };
    verdicts = '{DROP, PASS, PASS, PASS, PASS, PASS, PASS};
    run_records(records, verdicts);
  endtask

  // A head check dated before G is evaluated at G, three frames per 32 granules
  task automatic case_dated_before_last_granule();
    logic [63:0] window[4];
    int admit[16];
    bit pass;
    bit mark;
    time_t next_key;
    cht_enq_t records[$];
    int verdicts[$];

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(3, 0, 32, 1'b1, 1'b0, 0);
    write_meter(9, general_entry(1'b1, 1'b1, 1, 1000, admit_table(admit)), window);

    // Hold mode: no check at enqueue, deadline t5 + hold limit
    now = 124;
    records = '{record_for(1, 9, 124, 64)};
    sent.push_back(records[0]);
    wait (seen.size() != 0 && seen[$].record.desc.handle == records[0].desc.handle);
    expect_equal("hold flag", seen[$].record.hold, 1);
    expect_equal("hold deadline", seen[$].record.deadline, 1124);
    expect_equal("hold not dropped", seen[$].dropped, 0);

    for (int frame = 1; frame <= 3; frame++) begin
      head_check(frame, 9, 124, 64, pass, mark, next_key);
      expect_equal($sformatf("F%0d pass", frame), pass, 1);
    end
    head_check(4, 9, 124, 64, pass, mark, next_key);
    expect_equal("F4 held", pass, 0);
    expect_equal("F4 next key", next_key, 63 * 2);
    now = 160;
    head_check(4, 9, 160, 64, pass, mark, next_key);
    expect_equal("F4 held at 80", pass, 0);
    expect_equal("F4 next key at 80", next_key, 81 * 2);
    now = 188;
    head_check(4, 9, 188, 64, pass, mark, next_key);
    expect_equal("F4 passes at 94", pass, 1);
    for (int frame = 5; frame <= 7; frame++) begin
      head_check(frame, 9, 124, 64, pass, mark, next_key);
      expect_equal($sformatf("F%0d pass", frame), pass, frame != 7);
    end
    expect_equal("F7 next key", next_key, 95 * 2);
  endtask

  // A pass dated in the next granule survives a sweeper visit
  task automatic case_sweep_after_lookahead();
    logic [63:0] window[4];
    int admit[16];
    bit pass;
    bit mark;
    time_t next_key;
    cht_enq_t records[$];
    int verdicts[$];
    int meter;

    meter = 10;
    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(1, 0, 1, 1'b1, 1'b0, 0);
    write_meter(meter, general_entry(1'b1, 1'b1, 4, 5000, admit_table(admit)), window);

    now = 62 * 16 + 14;
    head_check(20, meter, 63 * 16, 64, pass, mark, next_key);
    expect_equal("look-ahead pass", pass, 1);

    sweep_seen  = 1'b0;
    sweep_meter = meter;
    wait (sweep_seen);
    expect_equal("sweep keeps G", sweep_granule, 63);

    write_meter(meter, general_entry(1'b1, 1'b0, 4, 5000, admit_table(admit)), window);
    records  = '{record_for(1, meter, 63 * 16 + 1, 64)};
    verdicts = '{DROP};
    run_records(records, verdicts);
  endtask

  // A sweeper visit far behind moves G and changes no count
  task automatic case_sweep_moves();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];
    int meter;
    time_t later;

    meter = 12;
    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(1, 0, 32, 1'b1, 1'b0, 0);
    write_meter(meter, general_entry(1'b1, 1'b0, 4, 0, admit_table(admit)), window);

    now = 1000;
    records = '{record_for(1, meter, 1000, 64), record_for(1, meter, 1001, 64)};
    verdicts = '{PASS, DROP};
    run_records(records, verdicts);

    later = 32'h1000_0000 + 40 * 16 + 1000;
    now   = later;
    // Visits issued before the time change are still in the pipeline
    repeat (16) @(posedge clk);
    sweep_seen  = 1'b0;
    sweep_meter = meter;
    wait (sweep_seen);
    expect_equal("sweep moves G", sweep_granule, ((later - 32'h1000_0000) >> 4) - 32);

    records  = '{record_for(1, meter, later, 64)};
    verdicts = '{PASS};
    run_records(records, verdicts);
  endtask

  // Frames of one meter at one per slot: the first three pass
  task automatic case_back_to_back();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];
    longint start;
    longint accepted_last;

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(3, 0, 32, 1'b1, 1'b0, 0);
    write_meter(14, general_entry(1'b1, 1'b0, 10, 0, admit_table(admit)), window);
    write_meter(15, general_entry(1'b1, 1'b0, 10, 0, admit_table(admit)), window);

    now = 5000;
    records = {};
    verdicts = {};
    for (int frame = 0; frame < 24; frame++) begin
      int meter;
      meter = (frame % 3 == 2) ? 15 : 14;
      records.push_back(record_for(1, meter, 5000, 64));
    end
    // Meter 14 takes frames 0, 1, 3, 4, ... and meter 15 frames 2, 5, 8, ...
    for (int frame = 0; frame < 24; frame++) begin
      int position;
      position = (frame % 3 == 2) ? frame / 3 : (frame / 3) * 2 + frame % 3;
      verdicts.push_back(position < 3 ? PASS : DROP);
    end
    records.push_back(record_for(0, 0, 5000, 64));
    verdicts.push_back(PASS);

    start = cycle;
    run_records(records, verdicts);
    accepted_last = cycle - start;
    checks++;
    if (accepted_last > 2 * records.size() + 20) begin
      errors++;
      $display("ERROR back-to-back records took %0d cycles", accepted_last);
    end
  endtask

  // Every record in lane 0 beside head checks of both lanes and ring reads
  task automatic case_lane_pressure();
    logic [63:0] window[4];
    localparam int RECORDS = 300;
    localparam int HEADS = 60;
    localparam int READS = 8;
    longint accept_cycle[int];
    int answered;
    int answer_count[int];
    longint worst_answer;
    int low_run;
    int worst_low;
    longint worst_read;
    int first;

    window = '{default: '0};
    write_meter(16, general_entry(1'b1, 1'b0, 4, 0, '0), window);
    write_meter(18, general_entry(1'b1, 1'b0, 4, 0, '0), window);
    write_meter(20, general_entry(1'b1, 1'b1, 4, 100, '0), window);
    write_meter(21, general_entry(1'b1, 1'b1, 4, 100, '0), window);

    now = 7000;
    first = seen.size();
    answered = 0;
    worst_answer = 0;
    worst_low = 0;
    low_run = 0;
    worst_read = 0;
    fork
      begin
        for (int index = 0; index < RECORDS; index++) begin
          sent.push_back(record_for(1, (index % 2 == 1) ? 18 : 16, 7000, 64));
        end
      end
      begin
        for (int index = 0; index < HEADS; index++) begin
          @(negedge clk);
          check_req_valid  = 1'b1;
          check_req.sq     = sq_t'(index);
          check_req.meter  = meter_t'((index % 3 == 2) ? 21 : 20);
          check_req.key    = 7000;
          check_req.length = 64;
          do @(posedge clk); while (!check_req_ready);
          accept_cycle[index] = cycle;
        end
        @(negedge clk);
        check_req_valid = 1'b0;
      end
      begin
        while (answered < HEADS) begin
          @(posedge clk);
          if (check_rsp_valid) begin
            int sq;
            sq = int'(check_rsp.sq);
            answer_count[sq] = answer_count.exists(sq) ? answer_count[sq] + 1 : 1;
            if (cycle - accept_cycle[sq] > worst_answer) worst_answer = cycle - accept_cycle[sq];
            answered++;
          end
          if (check_req_valid && !check_req_ready) begin
            low_run++;
          end else begin
            low_run = 0;
          end
          if (low_run > worst_low) worst_low = low_run;
        end
      end
      begin
        for (int index = 0; index < READS; index++) begin
          logic [127:0] rdata;
          longint start;
          start = cycle;
          table_access(1'b0, TBL_METER_RING, 32 * 16 + 16, '0, rdata);
          if (cycle - start > worst_read) worst_read = cycle - start;
        end
      end
    join
    wait (seen.size() == first + RECORDS);

    for (int index = 0; index < HEADS; index++) begin
      expect_equal($sformatf("answers of head check %0d", index), answer_count.exists(index
                   ) ? answer_count[index] : 0, 1);
    end
    $display(
        "lane pressure: worst head answer %0d cycles, worst ready-low run %0d, worst ring read %0d",
        worst_answer, worst_low, worst_read);
    checks += 3;
    if (worst_answer > 56) begin
      errors++;
      $display("ERROR head check answered after %0d cycles", worst_answer);
    end
    if (worst_low > 24) begin
      errors++;
      $display("ERROR check_req_ready low for %0d cycles", worst_low);
    end
    if (worst_read > 40) begin
      errors++;
      $display("ERROR ring read took %0d cycles", worst_read);
    end
  endtask

  // Random meters at one record per slot lose no slot
  task automatic case_random_rate();
    logic [63:0] window[4];
    localparam int RECORDS = 2000;
    int first;
    longint start;
    longint taken;

    window = '{default: '0};
    for (int meter = 32; meter < 64; meter++) begin
      write_meter(meter, general_entry(1'b0, 1'b0, 6, 0, '0), window);
    end
    now   = 9000;
    first = seen.size();
    for (int index = 0; index < RECORDS; index++) begin
      sent.push_back(record_for(1, 32 + int'($urandom_range(31)), 9000, 64));
    end
    start = cycle;
    wait (seen.size() == first + RECORDS);
    taken = cycle - start;
    $display("random rate: %0d records in %0d cycles", RECORDS, taken);
    checks++;
    if (taken > 2 * RECORDS + 40) begin
      errors++;
      $display("ERROR %0d records took %0d cycles", RECORDS, taken);
    end
  endtask

  // Sum loaded 1,000 below the wrap, then frames across it
  task automatic case_sum_wrap();
    localparam int METER = 24;
    localparam longint LOADED = (64'(1) << 44) - 1000;
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];
    logic [127:0] rdata;
    sum_t slot_14;
    longint load_done;
    sum_t recount;

    // Over 3,000 bytes in 4 granules drops, over 1,500 in granules e - 2 and e - 1 marks
    admit = all_pass;
    admit[1] = DROP;
    admit[2] = MARK;
    admit[3] = DROP;
    window = '{default: '0};
    window[0] = window_entry(3000, 0, 4, 1'b1, 1'b0, 0);
    window[1] = window_entry(1500, 1, 3, 1'b1, 1'b0, 0);
    write_meter(METER, general_entry(1'b0, 1'b0, 4, 0, admit_table(admit)), window);

    // Load the top value and read back at granule 625. Upper wdata bits are ignored.
    now = 10000;
    table_access(1'b1, TBL_METER_RING, 32 * METER + 16, '1, rdata);
    expect_equal("load rdata", rdata != '0, 0);
    table_access(1'b0, TBL_METER_RING, 32 * METER + 16, '0, rdata);
    expect_equal("loaded S", rdata[43:0], (64'(1) << 44) - 1);
    expect_equal("loaded upper bits", rdata[127:115], 0);
    expect_equal("loaded G", rdata[75:44], 0);
    expect_equal("loaded e", rdata[107:76], 625);
    expect_equal("loaded kS", rdata[112:108], 31);
    expect_equal("loaded TS", rdata[114:113], 0);

    // Load S0 with the first record right behind it, so its S is forwarded
    records = '{
        record_for(1, METER, 10000, 600),
        record_for(1, METER, 10001, 600),
        record_for(1, METER, 10016, 1000),
        record_for(1, METER, 10032, 900),
        record_for(1, METER, 10033, 100),
        record_for(1, METER, 10080, 500)
    };
    verdicts = '{PASS, PASS, MARK, DROP, MARK, PASS};
    sum_meter = METER;
    sum_before.delete();
    sum_cycle.delete();
    fork
      begin
        table_access(1'b1, TBL_METER_RING, 32 * METER + 16, 128'(LOADED), rdata);
        load_done = cycle;
        expect_equal("second load rdata", rdata != '0, 0);
      end
      begin
        repeat (3) @(negedge clk);
        run_records(records, verdicts);
      end
    join
    sum_meter = -1;

    expect_equal("checks traced", sum_before.size(), 6);
    if (sum_before.size() == 6) begin
      expect_equal("S before F1", sum_before[0], LOADED);
      expect_equal("S before F2", sum_before[1], LOADED + 600);
      expect_equal("S before F3", sum_before[2], 200);
      expect_equal("S before F4", sum_before[3], 1200);
      expect_equal("S before F5", sum_before[4], 1200);
      expect_equal("S before F6", sum_before[5], 1300);

      // The load answers 10 cycles after its issue and a check traces 9 after
      // its issue, so 0 to 7 here means F1 issued within 4 slots of the load
      $display("sum wrap: F1 traced %0d cycles after the load answer", sum_cycle[0] - load_done);
      checks++;
      if (sum_cycle[0] - load_done < 0 || sum_cycle[0] - load_done > 7) begin
        errors++;
        $display("ERROR F1 traced %0d cycles after the load answer, not forwarded",
                 sum_cycle[0] - load_done);
      end
    end

    // Ring at granule 630: slot 16 S0, 17 200, 18 1200, 19 to 21 1300, 22 and 23 S0
    now = 10080;
    table_access(1'b0, TBL_METER_RING, 32 * METER + 16, '0, rdata);
    expect_equal("S at 630", rdata[43:0], 1800);
    expect_equal("G at 630", rdata[75:44], 630);
    expect_equal("e at 630", rdata[107:76], 630);
    expect_equal("kS at 630", rdata[112:108], 4);
    expect_equal("TS at 630", rdata[114:113], 0);
    for (int part = 7; part <= 11; part++) begin
      table_access(1'b0, TBL_METER_RING, 32 * METER + part, '0, rdata);
      expect_equal($sformatf("part %0d e", part), rdata[119:88], 630);
      case (part)
        7: begin
          slot_14 = rdata[43:0];
          expect_equal("slot 14", rdata[43:0], LOADED);
          expect_equal("slot 15", rdata[87:44], LOADED);
        end
        8: begin
          expect_equal("slot 16", rdata[43:0], LOADED);
          expect_equal("slot 17", rdata[87:44], 200);
        end
        9: begin
          expect_equal("slot 18", rdata[43:0], 1200);
          expect_equal("slot 19", rdata[87:44], 1300);
        end
        10: begin
          expect_equal("slot 20", rdata[43:0], 1300);
          expect_equal("slot 21", rdata[87:44], 1300);
        end
        default: begin
          expect_equal("slot 22", rdata[43:0], LOADED);
          expect_equal("slot 23", rdata[87:44], LOADED);
        end
      endcase
    end

    // Eight granules back from S across the wrap: 600 + 600 + 1000 + 100 + 500
    recount = sum_t'(1800) - slot_14;
    expect_equal("recount R(0) - R(8)", recount, 2800);

    // Writes of other parts are answered with 0 and change nothing
    table_access(1'b1, TBL_METER_RING, 32 * METER + 9, '1, rdata);
    expect_equal("part 9 write rdata", rdata != '0, 0);
    table_access(1'b1, TBL_METER_RING, 32 * METER + 17, '1, rdata);
    expect_equal("part 17 write rdata", rdata != '0, 0);
    table_access(1'b1, TBL_METER_RING, 32 * CFG.meters + 16, '1, rdata);
    expect_equal("out of range write rdata", rdata != '0, 0);
    table_access(1'b0, TBL_METER_RING, 32 * METER + 9, '0, rdata);
    expect_equal("slot 18 after writes", rdata[43:0], 1200);
    expect_equal("slot 19 after writes", rdata[87:44], 1300);
    table_access(1'b0, TBL_METER_RING, 32 * METER + 16, '0, rdata);
    expect_equal("S after writes", rdata[43:0], 1800);
    expect_equal("kS after writes", rdata[112:108], 4);
  endtask

  // Core reset in mid-traffic, then a table read in the first cycle of init_done
  task automatic case_reset();
    logic [127:0] rdata;
    longint released;
    int closed;

    now = 12345;
    for (int index = 0; index < 40; index++) begin
      sent.push_back(record_for(1, index % 4, 12345, 64));
    end
    repeat (25) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    sent.delete();
    closed = 0;
    repeat (4) begin
      @(posedge clk);
      closed += (!in_ready && !out_valid && !discard_valid && !check_req_ready
                 && !check_rsp_valid && !trace_valid && !tbl_rsp.done && !init_done);
    end
    expect_equal("closed during reset", closed, 4);
    @(negedge clk);
    seen.delete();
    rst_n = 1'b1;
    released = cycle;
    @(posedge init_done);
    expect_equal("init_done cycle", cycle - released, CFG.meters);

    // Request presented in the first cycle of init_done
    tbl_req.valid    = 1'b1;
    tbl_req.write    = 1'b0;
    tbl_req.table_id = TBL_METER_RING;
    tbl_req.bank     = 1'b0;
    tbl_req.index    = 16'(32 * 3 + 16);
    tbl_req.wdata    = '0;
    do @(posedge clk); while (!tbl_rsp.done);
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
    expect_equal("S after reset", rdata[43:0], 0);
    expect_equal("G after reset", rdata[75:44], 0);
    expect_equal("e after reset", rdata[107:76], 12345);
    expect_equal("kS after reset", rdata[112:108], 31);
    table_access(1'b0, TBL_METER_CFG, 4 * 3, '0, rdata);
    expect_equal("configuration cleared", rdata != '0, 0);

    records_after_reset();
  endtask

  task automatic records_after_reset();
    cht_enq_t records[$];
    int verdicts[$];
    records  = '{record_for(1, 3, 12345, 64), record_for(0, 0, 12345, 64)};
    verdicts = '{PASS, PASS};
    run_records(records, verdicts);
  endtask

  // A time load past half the time range restarts the meter
  task automatic case_time_load();
    logic [63:0] window[4];
    int admit[16];
    cht_enq_t records[$];
    int verdicts[$];
    time_t loaded;

    admit = all_pass;
    admit[1] = DROP;
    window = '{default: '0};
    window[0] = window_entry(1, 0, 32, 1'b1, 1'b0, 0);
    write_meter(22, general_entry(1'b1, 1'b0, 0, 0, admit_table(admit)), window);

    now = 20000;
    records = '{record_for(1, 22, 20000, 64), record_for(1, 22, 20001, 64)};
    verdicts = '{PASS, DROP};
    run_records(records, verdicts);

    loaded = 20000 + 32'h8100_0000;
    @(negedge clk);
    time_loaded = 1'b1;
    now = loaded;
    @(negedge clk);
    time_loaded = 1'b0;
    records = '{record_for(1, 22, loaded, 64), record_for(1, 22, loaded, 64)};
    verdicts = '{PASS, DROP};
    run_records(records, verdicts);
  endtask

  // Configuration read back
  task automatic case_table();
    logic [127:0] rdata;
    logic [127:0] general;
    logic [63:0] window[4];
    int admit[16];

    admit = all_pass;
    admit[5] = MARK;
    admit[15] = DROP;
    general = general_entry(1'b1, 1'b1, 17, 30'h2ABC_DEF1, admit_table(admit));
    window[0] = window_entry(44'hABC_1234_5678, 3, 9, 1'b1, 1'b0, 0);
    window[1] = window_entry(44'h123_4567_89AB, 0, 0, 1'b0, 1'b1, 5);
    window[2] = window_entry(7, 31, 32, 1'b1, 1'b1, 1);
    window[3] = window_entry(8, 1, 2, 1'b0, 1'b0, 7);
    write_meter(CFG.meters - 1, general, window);
    table_access(1'b0, TBL_METER_CFG, 4 * (CFG.meters - 1), '0, rdata);
    expect_equal("general low", rdata[63:0], general[63:0]);
    expect_equal("general high", rdata[127:64], general[127:64]);
    table_access(1'b0, TBL_METER_CFG, 4 * (CFG.meters - 1) + 1, '0, rdata);
    expect_equal("window 0", rdata[63:0], window[0]);
    expect_equal("window 1", rdata[127:64], window[1]);
    table_access(1'b0, TBL_METER_CFG, 4 * (CFG.meters - 1) + 2, '0, rdata);
    expect_equal("window 2", rdata[63:0], window[2]);
    expect_equal("window 3", rdata[127:64], window[3]);
    table_access(1'b0, TBL_METER_CFG, 4 * (CFG.meters - 1) + 3, '0, rdata);
    expect_equal("reserved part", rdata != '0, 0);
    table_access(1'b0, TBL_METER_CFG, 4 * CFG.meters, '0, rdata);
    expect_equal("out of range", rdata != '0, 0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n           = 1'b0;
    csr             = '0;
    now             = '0;
    time_loaded     = 1'b0;
    in_valid        = 1'b0;
    in              = '0;
    out_ready       = 1'b1;
    discard_ready   = 1'b1;
    check_req_valid = 1'b0;
    check_req       = '0;
    tbl_req         = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);

    case_table();
    case_leaky_bucket();
    case_jumping_window();
    case_multi_window();
    case_long_lag();
    case_dated_before_last_granule();
    case_back_to_back();
    case_sweep_after_lookahead();
    case_sweep_moves();
    case_lane_pressure();
    case_random_rate();
    case_sum_wrap();
    case_time_load();
    case_reset();

    repeat (20) @(posedge clk);
    if (traces == 0) begin
      errors++;
      $display("ERROR no trace pulse seen");
    end
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
