// =============================================================================
// tb_cht_stats.sv : statistics unit testbench with its own event log
// =============================================================================

`timescale 1ps / 1ps

module tb_cht_stats;

  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int CLK_HALF_PS = 1042;
  localparam longint CYCLE_WATCHDOG = 2_000_000;
  localparam int DONE_BOUND = 8;

  localparam int STREAMS = CFG.streams;
  localparam int SHAPER_QUEUES = shaper_queues(CFG);
  localparam int TX_QUEUES = tx_queues(CFG);

  // Counter layout of the specification, as {lsb, width} per table
  localparam int ADMIT_LSB[4] = '{0, 32, 72, 100};
  localparam int ADMIT_W[4] = '{32, 40, 28, 28};
  localparam int SQ_LSB[4] = '{0, 32, 64, 96};
  localparam int SQ_W[4] = '{32, 32, 32, 32};
  localparam int TQ_LSB[4] = '{0, 32, 0, 0};
  localparam int TQ_W[4] = '{32, 48, 0, 0};

  typedef logic [63:0] counts_t[4];

  logic             clk;
  logic             rst_n;
  logic             init_done;
  logic             admit_valid;
  cht_admit_event_t admit;
  logic             drop_valid;
  cht_discard_t     drop;
  logic             release_valid;
  sq_t              release_sq;
  logic             late_valid;
  sq_t              late_sq;
  logic             recheck_valid;
  sq_t              recheck_sq;
  logic             job_valid;
  cht_job_t         job;
  cht_tbl_req_t     tbl_req;
  cht_tbl_rsp_t     tbl_rsp;

  cht_stats #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .admit_valid  (admit_valid),
      .admit        (admit),
      .drop_valid   (drop_valid),
      .drop         (drop),
      .release_valid(release_valid),
      .release_sq   (release_sq),
      .late_valid   (late_valid),
      .late_sq      (late_sq),
      .recheck_valid(recheck_valid),
      .recheck_sq   (recheck_sq),
      .job_valid    (job_valid),
      .job          (job),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp)
  );

  // ===========================================================================
  // Clock, watchdog and checks
  // ===========================================================================

  longint      cycle;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_WATCHDOG) begin
      $display("TEST FAILED cycle watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      $display("TEST FAILED at cycle %0d: %s", cycle, message);
      $fatal(1, "check failed");
    end
  endfunction

  // ===========================================================================
  // Reference counts, kept from the testbench's own event log
  // ===========================================================================
  // Counts are kept at 64 bits and reduced to the counter width when compared.

  logic [63:0] admit_expected[int][4];
  logic [63:0] sq_expected[int][4];
  logic [63:0] tq_expected[int][4];
  int unsigned events_logged;

  function automatic void count(ref logic [63:0] table_counts[int][4], input int index,
                                input int field, input logic [63:0] amount);
    if (!table_counts.exists(index)) begin
      for (int k = 0; k < 4; k++) table_counts[index][k] = '0;
    end
    table_counts[index][field] += amount;
    events_logged++;
  endfunction

  function automatic logic [63:0] field_of(logic [TBL_DATA_W-1:0] entry, int lsb, int width);
    logic [63:0] value;
    value = '0;
    for (int b = 0; b < width; b++) value[b] = entry[lsb+b];
    return value;
  endfunction

  function automatic logic [63:0] wrap(logic [63:0] value, int width);
    return (width >= 64) ? value : value & ((64'd1 << width) - 1);
  endfunction

  function automatic void expected_of(int table_id, int index, output counts_t counts);
    for (int k = 0; k < 4; k++) counts[k] = '0;
    unique case (table_id)
      TBL_STAT_ADMIT: if (admit_expected.exists(index)) counts = admit_expected[index];
      TBL_STAT_SQ:    if (sq_expected.exists(index)) counts = sq_expected[index];
      default:        if (tq_expected.exists(index)) counts = tq_expected[index];
    endcase
  endfunction

  function automatic int field_lsb(int table_id, int field);
    unique case (table_id)
      TBL_STAT_ADMIT: return ADMIT_LSB[field];
      TBL_STAT_SQ:    return SQ_LSB[field];
      default:        return TQ_LSB[field];
    endcase
  endfunction

  function automatic int field_width(int table_id, int field);
    unique case (table_id)
      TBL_STAT_ADMIT: return ADMIT_W[field];
      TBL_STAT_SQ:    return SQ_W[field];
      default:        return TQ_W[field];
    endcase
  endfunction

  function automatic int table_size(int table_id);
    unique case (table_id)
      TBL_STAT_ADMIT: return STREAMS;
      TBL_STAT_SQ:    return SHAPER_QUEUES;
      default:        return TX_QUEUES;
    endcase
  endfunction

  // ===========================================================================
  // Event drivers
  // ===========================================================================

  bit          traffic_on;
  int unsigned event_percent;
  int unsigned hot_indexes;
  bit          admit_phase;

  function automatic int pick(int size);
    if (hot_indexes != 0 && $urandom_range(3) != 0) return $urandom_range(hot_indexes - 1);
    return $urandom_range(size - 1);
  endfunction

  function automatic bit fire();
    return $urandom_range(99) < event_percent;
  endfunction

  // Events are driven at the negedge and logged for the cycle that samples them
  task automatic drive_events();
    forever begin
      @(negedge clk);
      admit_valid   = 1'b0;
      drop_valid    = 1'b0;
      release_valid = 1'b0;
      late_valid    = 1'b0;
      recheck_valid = 1'b0;
      job_valid     = 1'b0;
      admit         = cht_admit_event_t'({$urandom, $urandom, $urandom});
      drop          = cht_discard_t'({$urandom, $urandom});
      job           = cht_job_t'({$urandom, $urandom, $urandom});
      admit_phase   = !admit_phase;

      if (traffic_on && rst_n) begin
        // Admission events come at most once per two-cycle slot
        if (admit_phase && fire()) begin
          admit_valid        = 1'b1;
          admit.admitted     = $urandom_range(3) != 0;
          admit.stream_valid = $urandom_range(9) != 0;
          admit.stream       = stream_t'(($urandom_range(7) == 0) ? $urandom : pick(STREAMS));
          admit.shaped       = $urandom_range(1);
          admit.sq           = sq_t'(pick(SHAPER_QUEUES));
          admit.length       = len_t'($urandom_range(64, 16383));
          admit.marked       = $urandom_range(1);
          if (admit.admitted && admit.stream_valid && 32'(admit.stream) < STREAMS) begin
            count(admit_expected, int'(admit.stream), 0, 1);
            count(admit_expected, int'(admit.stream), 1, 64'(admit.length));
            if (admit.marked) count(admit_expected, int'(admit.stream), 2, 1);
          end
          if (admit.admitted && admit.shaped) count(sq_expected, int'(admit.sq), 0, 1);
        end

        if (fire()) begin
          drop_valid        = 1'b1;
          drop.stream_valid = $urandom_range(9) != 0;
          drop.stream       = stream_t'(($urandom_range(7) == 0) ? $urandom : pick(STREAMS));
          if (drop.stream_valid && 32'(drop.stream) < STREAMS) begin
            count(admit_expected, int'(drop.stream), 3, 1);
          end
        end

        if (fire()) begin
          release_valid = 1'b1;
          release_sq    = sq_t'(pick(SHAPER_QUEUES));
          count(sq_expected, int'(release_sq), 1, 1);
        end

        if (fire()) begin
          late_valid = 1'b1;
          late_sq    = sq_t'(pick(SHAPER_QUEUES));
          count(sq_expected, int'(late_sq), 2, 1);
        end

        if (fire()) begin
          recheck_valid = 1'b1;
          recheck_sq    = sq_t'(pick(SHAPER_QUEUES));
          count(sq_expected, int'(recheck_sq), 3, 1);
        end

        if (fire()) begin
          int tq;
          job_valid         = 1'b1;
          tq                = pick(TX_QUEUES);
          job.port          = port_t'(tq / 8);
          job.traffic_class = tc_t'(tq % 8);
          job.length        = len_t'($urandom_range(64, 16383));
          count(tq_expected, tq, 0, 1);
          count(tq_expected, tq, 1, 64'(job.length));
        end
      end
    end
  endtask

  // ===========================================================================
  // Table bus
  // ===========================================================================

  // Snapshots of the reference at the rise of the request and at done
  counts_t snapshot_rise;
  counts_t snapshot_done;

  task automatic table_op(input bit write, input table_e table_id, input int index,
                          input logic [TBL_DATA_W-1:0] wdata, output logic [TBL_DATA_W-1:0] rdata);
    int waited;

    @(negedge clk);
    // Events of this cycle are already logged, so the snapshot counts them
    // as events before the rise, which is the conservative side
    expected_of(table_id, index, snapshot_rise);
    tbl_req.valid    = 1'b1;
    tbl_req.write    = write;
    tbl_req.table_id = table_id;
    tbl_req.bank     = 1'($urandom);
    tbl_req.index    = 16'(index);
    tbl_req.wdata    = wdata;
    waited           = 0;
    forever begin
      @(posedge clk);
      #1;
      waited++;
      if (tbl_rsp.done) break;
      check(tbl_rsp.rdata == '0, "rdata not zero outside done");
      check(waited <= DONE_BOUND, $sformatf("no done within %0d cycles", DONE_BOUND));
    end
    rdata = tbl_rsp.rdata;
    if (write) check(rdata == '0, "write answered with data");
    expected_of(table_id, index, snapshot_done);
    // The request falls with the edge that ends the done cycle
    @(posedge clk);
    #1;
    tbl_req = '0;
    check(!tbl_rsp.done, "second done for one request");
  endtask

  // A read with no traffic must match the log exactly
  task automatic check_entry(table_e table_id, int index);
    logic    [TBL_DATA_W-1:0] rdata;
    counts_t                  expected;
    table_op(1'b0, table_id, index, '0, rdata);
    expected_of(table_id, index, expected);
    for (int k = 0; k < 4; k++) begin
      int width;
      width = field_width(table_id, k);
      if (width == 0) continue;
      check(field_of(rdata, field_lsb(table_id, k), width) == wrap(expected[k], width), $sformatf(
            "table %0d index %0d counter %0d: read %h, expected %h",
            table_id,
            index,
            k,
            field_of(
                rdata, field_lsb(table_id, k), width
            ),
            wrap(
                expected[k], width
            )
            ));
    end
    if (table_id == TBL_STAT_TQ) check(rdata[127:80] == '0, "reserved bits of a TQ entry");
  endtask

  // A read under traffic lies between the counts at the rise and at done
  task automatic check_entry_running(table_e table_id, int index);
    logic [TBL_DATA_W-1:0] rdata;
    table_op(1'b0, table_id, index, '0, rdata);
    for (int k = 0; k < 4; k++) begin
      int          width;
      logic [63:0] value;
      logic [63:0] low;
      logic [63:0] high;
      width = field_width(table_id, k);
      if (width == 0) continue;
      value = field_of(rdata, field_lsb(table_id, k), width);
      low   = wrap(snapshot_rise[k], width);
      high  = wrap(snapshot_done[k], width);
      // The window is short, so the counts stay far from a wrap here
      check(value >= low && value <= high, $sformatf(
            "run-time read table %0d index %0d counter %0d: %h outside %h to %h",
            table_id,
            index,
            k,
            value,
            low,
            high
            ));
    end
  endtask

  task automatic check_all_touched();
    int admit_indexes[$];
    int sq_indexes[$];
    int tq_indexes[$];
    foreach (admit_expected[index]) admit_indexes.push_back(index);
    foreach (sq_expected[index]) sq_indexes.push_back(index);
    foreach (tq_expected[index]) tq_indexes.push_back(index);
    foreach (admit_indexes[k]) check_entry(TBL_STAT_ADMIT, admit_indexes[k]);
    foreach (sq_indexes[k]) check_entry(TBL_STAT_SQ, sq_indexes[k]);
    foreach (tq_indexes[k]) check_entry(TBL_STAT_TQ, tq_indexes[k]);
    for (int k = 0; k < 8; k++) begin
      check_entry(TBL_STAT_ADMIT, $urandom_range(STREAMS - 1));
      check_entry(TBL_STAT_SQ, $urandom_range(SHAPER_QUEUES - 1));
      check_entry(TBL_STAT_TQ, $urandom_range(TX_QUEUES - 1));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic reset_and_init();
    longint rise;
    rst_n = 1'b0;
    admit_expected.delete();
    sq_expected.delete();
    tq_expected.delete();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    rise  = cycle;
    while (!init_done) begin
      @(posedge clk);
      #1;
      check(cycle - rise <= longint'(STREAMS) + 4, "init_done late");
    end
    check(cycle - rise >= longint'(STREAMS), $sformatf(
          "init_done after %0d cycles, before every index was cleared", cycle - rise));
  endtask

  // Every path gets an event in every slot, admission in every other cycle
  task automatic test_line_rate(int unsigned cycles);
    event_percent = 100;
    hot_indexes   = 4;
    traffic_on    = 1'b1;
    repeat (cycles) @(negedge clk);
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
    check_all_touched();
  endtask

  // Reads meet updates of the same entries
  task automatic test_meet(int unsigned reads);
    event_percent = 100;
    hot_indexes   = 2;
    traffic_on    = 1'b1;
    repeat (20) @(negedge clk);
    for (int k = 0; k < int'(reads); k++) begin
      check_entry_running(TBL_STAT_ADMIT, $urandom_range(1));
      check_entry_running(TBL_STAT_SQ, $urandom_range(1));
      check_entry_running(TBL_STAT_TQ, $urandom_range(1));
    end
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
    check_all_touched();
  endtask

  // Loads near the top of every counter, then events carry them over
  task automatic test_wrap();
    logic   [TBL_DATA_W-1:0] rdata;
    table_e                  tables[3];
    tables = '{TBL_STAT_ADMIT, TBL_STAT_SQ, TBL_STAT_TQ};
    foreach (tables[t]) begin
      for (int index = 0; index < 2; index++) begin
        logic    [TBL_DATA_W-1:0] entry;
        counts_t                  loaded;
        entry = {$urandom, $urandom, $urandom, $urandom};
        for (int k = 0; k < 4; k++) begin
          int width;
          width = field_width(tables[t], k);
          loaded[k] = '0;
          if (width == 0) continue;
          loaded[k] = wrap(64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(3)), width);
          for (int b = 0; b < width; b++) entry[field_lsb(tables[t], k)+b] = loaded[k][b];
        end
        table_op(1'b1, tables[t], index, entry, rdata);
        unique case (tables[t])
          TBL_STAT_ADMIT: admit_expected[index] = loaded;
          TBL_STAT_SQ:    sq_expected[index] = loaded;
          default:        tq_expected[index] = loaded;
        endcase
        check_entry(tables[t], index);
      end
    end
    event_percent = 100;
    hot_indexes   = 2;
    traffic_on    = 1'b1;
    repeat (400) @(negedge clk);
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
    check_all_touched();
  endtask

  // Indexes beyond each table and a write there
  task automatic test_range();
    logic   [TBL_DATA_W-1:0] rdata;
    table_e                  tables[3];
    tables = '{TBL_STAT_ADMIT, TBL_STAT_SQ, TBL_STAT_TQ};
    foreach (tables[t]) begin
      int size;
      size = table_size(tables[t]);
      table_op(1'b1, tables[t], size, '1, rdata);
      table_op(1'b0, tables[t], size, '0, rdata);
      check(rdata == '0, "read beyond the table returned data");
      table_op(1'b0, tables[t], 16'hFFFF, '0, rdata);
      check(rdata == '0, "read at index 0xFFFF returned data");
      check_entry(tables[t], size - 1);
      check_entry(tables[t], 0);
    end
    // Other tables are left to their owners
    tbl_req.valid    = 1'b1;
    tbl_req.table_id = TBL_STREAM;
    repeat (20) begin
      @(posedge clk);
      #1;
      check(!tbl_rsp.done && tbl_rsp.rdata == '0, "answered another table");
    end
    @(negedge clk);
    tbl_req = '0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string       test_name;
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));

    tbl_req       = '0;
    traffic_on    = 1'b0;
    event_percent = 0;
    hot_indexes   = 0;
    admit_phase   = 1'b0;
    fork
      drive_events();
    join_none

    reset_and_init();
    $display("test %s, seed %0d", test_name, seed);

    // Every counter reads 0 after initialization
    for (int k = 0; k < 16; k++) begin
      check_entry(TBL_STAT_ADMIT, $urandom_range(STREAMS - 1));
      check_entry(TBL_STAT_SQ, $urandom_range(SHAPER_QUEUES - 1));
      check_entry(TBL_STAT_TQ, $urandom_range(TX_QUEUES - 1));
    end

    case (test_name)
      "line_rate": test_line_rate(20000);
      "meet":      test_meet(200);
      "wrap":      test_wrap();
      "range":     test_range();
      "all": begin
        test_line_rate(5000);
        test_meet(50);
        test_wrap();
        test_range();
        reset_and_init();
        check_entry(TBL_STAT_ADMIT, 0);
        check_entry(TBL_STAT_SQ, 0);
      end
      default: begin
        $display("TEST FAILED unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    $display("events logged %0d", events_logged);
    check(events_logged > 0 || test_name == "range", "no event was counted");
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
