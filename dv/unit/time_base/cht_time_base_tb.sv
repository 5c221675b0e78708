// =============================================================================
// cht_time_base_tb.sv : self-checking unit testbench of the time base
// =============================================================================

module cht_time_base_tb;
  import cht_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  localparam int LOOKAHEAD = CFG.lookahead_cycles;
  localparam int COPIES = calendar_groups(CFG);
  localparam int CYCLES = 6000;
  localparam int WATCHDOG = 20000;
  localparam int HISTORY = 4096;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                  clk;
  logic                  rst_n;
  logic     [      15:0] prescale;
  cht_ctl_t              ctl;
  logic     [SYNC_W-1:0] sync_time;
  logic                  sync_time_valid;
  time_t                 now;
  time_t    [COPIES-1:0] lookahead;
  logic                  tick;
  logic                  time_loaded;
  time_t                 capture_local;
  logic     [SYNC_W-1:0] capture_sync;
  logic                  capture_sync_valid;

  cht_time_base #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .prescale          (prescale),
      .ctl               (ctl),
      .sync_time         (sync_time),
      .sync_time_valid   (sync_time_valid),
      .now               (now),
      .lookahead         (lookahead),
      .tick              (tick),
      .time_loaded       (time_loaded),
      .capture_local     (capture_local),
      .capture_sync      (capture_sync),
      .capture_sync_valid(capture_sync_valid)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Written from the time base section: a tick scheduled in cycle c counts in
  // lookahead from c + 2 and in now from c + 2 + L.

  int unsigned              model_count;
  bit                       model_schedule      [HISTORY];
  time_t                    model_now;
  time_t                    model_lookahead;
  bit                       model_tick;
  bit                       model_loaded;
  time_t                    model_capture_local;
  logic        [SYNC_W-1:0] model_capture_sync;
  bit                       model_capture_valid;
  int                       cycle;

  function automatic bit scheduled_at(int at);
    if (at < 0) return 1'b0;
    return model_schedule[at%HISTORY];
  endfunction

  task automatic model_reset();
    model_count         = 0;
    model_now           = '0;
    model_lookahead     = '0;
    model_tick          = 1'b0;
    model_loaded        = 1'b0;
    model_capture_local = '0;
    model_capture_sync  = '0;
    model_capture_valid = 1'b0;
    cycle               = 0;
    foreach (model_schedule[index]) model_schedule[index] = 1'b0;
  endtask

  // One clock edge with the inputs of the current cycle
  task automatic model_step();
    int unsigned period;
    int unsigned in_flight;
    bit          schedule;

    period = (prescale == 0) ? 1 : int'(prescale);
    schedule = (model_count + 1 >= period);
    model_count = schedule ? 0 : model_count + 1;
    model_schedule[cycle%HISTORY] = schedule;

    if (ctl.capture) begin
      model_capture_local = model_now;
      model_capture_sync  = sync_time;
      model_capture_valid = sync_time_valid;
    end

    model_loaded = ctl.time_load;
    if (ctl.time_load) begin
      in_flight = 0;
      for (int back = 1; back <= LOOKAHEAD; back++) in_flight += scheduled_at(cycle - back);
      model_tick      = 1'b0;
      model_now       = ctl.time_value;
      model_lookahead = ctl.time_value + in_flight;
    end else begin
      model_tick      = scheduled_at(cycle - 1 - LOOKAHEAD);
      model_now       = model_now + model_tick;
      model_lookahead = model_lookahead + scheduled_at(cycle - 1);
    end
    cycle++;
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned checks;
  int unsigned errors;
  time_t       seen_now         [HISTORY];
  time_t       seen_lookahead   [HISTORY];
  bit          seen_load        [HISTORY];
  int          last_reset_cycle;
  bit          wrapped;

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED cycle %0d: %s", cycle, what);
    $fatal(1, "time base mismatch");
  endtask

  task automatic compare(string name, longint unsigned actual, longint unsigned expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", name, actual, expected));
    end
  endtask

  task automatic check_outputs();
    compare("now", now, model_now);
    for (int copy = 0; copy < COPIES; copy++) begin
      compare($sformatf("lookahead[%0d]", copy), lookahead[copy], model_lookahead);
    end
    compare("tick", tick, model_tick);
    compare("time_loaded", time_loaded, model_loaded);
    compare("capture_local", capture_local, model_capture_local);
    compare("capture_sync", capture_sync, model_capture_sync);
    compare("capture_sync_valid", capture_sync_valid, model_capture_valid);

    // Look-ahead exactness, taken from the outputs alone
    seen_now[cycle%HISTORY]       = now;
    seen_lookahead[cycle%HISTORY] = lookahead[0];
    if (cycle - LOOKAHEAD >= 0) begin
      bit loaded;
      loaded = 1'b0;
      for (int back = 1; back <= LOOKAHEAD; back++) loaded |= seen_load[(cycle-back)%HISTORY];
      if (!loaded) begin
        compare("lookahead L cycles earlier", seen_lookahead[(cycle-LOOKAHEAD)%HISTORY], now);
      end
    end

    if (cycle > 0 && seen_now[(cycle-1)%HISTORY] == 32'hFFFF_FFFF && now == 32'h0 && tick) begin
      wrapped = 1'b1;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  int unsigned prescale_hold;
  int unsigned resets;

  localparam int PRESCALE_CHOICES = 14;
  int unsigned prescale_choice[PRESCALE_CHOICES] = '{
      0,
      1,
      2,
      3,
      4,
      5,
      7,
      15,
      16,
      17,
      18,
      31,
      100,
      1000
  };

  function automatic logic [15:0] pick_prescale(int unsigned limit);
    logic [15:0] value;
    do value = 16'(prescale_choice[$urandom_range(PRESCALE_CHOICES-1)]); while (value > limit);
    return value;
  endfunction

  task automatic drive_cycle();
    ctl             = '0;
    ctl.swap        = 1'($urandom_range(1));
    ctl.time_value  = $urandom;
    sync_time       = {$urandom, $urandom};
    sync_time_valid = 1'($urandom_range(1));

    case (test_name)
      "prescale": begin
        if (prescale_hold == 0) begin
          prescale = pick_prescale(1000);
          prescale_hold = ($urandom_range(3) == 0) ? $urandom_range(1, 8) : $urandom_range(20, 400);
        end
      end
      "lookahead": begin
        if (prescale_hold == 0) begin
          prescale      = pick_prescale(31);
          prescale_hold = $urandom_range(1, 24);
        end
        ctl.time_load = ($urandom_range(199) == 0);
      end
      "wrap": begin
        if (prescale_hold == 0) begin
          prescale      = 16'($urandom_range(1, 3));
          prescale_hold = $urandom_range(100, 300);
        end
        ctl.time_load  = ($urandom_range(149) == 0);
        ctl.time_value = 32'hFFFF_FFFF - $urandom_range(40);
      end
      "load": begin
        if (prescale_hold == 0) begin
          prescale      = pick_prescale(17);
          prescale_hold = $urandom_range(50, 300);
        end
        // Bursts of back-to-back loads as well as single ones
        ctl.time_load = ($urandom_range(19) == 0) || (time_loaded && $urandom_range(1));
      end
      "capture": begin
        if (prescale_hold == 0) begin
          prescale      = pick_prescale(17);
          prescale_hold = $urandom_range(50, 300);
        end
        ctl.capture   = ($urandom_range(7) == 0);
        ctl.time_load = ($urandom_range(29) == 0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (prescale_hold != 0) prescale_hold--;
  endtask

  task automatic apply_reset();
    ctl   = '0;
    rst_n = 1'b0;
    repeat ($urandom_range(2, 5)) @(negedge clk);
    compare("now in reset", now, 0);
    for (int copy = 0; copy < COPIES; copy++) begin
      compare($sformatf("lookahead[%0d] in reset", copy), lookahead[copy], 0);
    end
    compare("tick in reset", tick, 0);
    compare("capture_local in reset", capture_local, 0);
    rst_n = 1'b1;
    model_reset();
    foreach (seen_load[index]) seen_load[index] = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "prescale";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks          = 0;
    errors          = 0;
    resets          = 0;
    wrapped         = 1'b0;
    prescale        = 16'd1;
    prescale_hold   = 0;
    ctl             = '0;
    sync_time       = '0;
    sync_time_valid = 1'b0;

    @(negedge clk);
    apply_reset();

    // Check, drive and step in every cycle, starting at cycle 0 after reset
    for (int step = 0; step < CYCLES; step++) begin
      check_outputs();
      drive_cycle();
      seen_load[cycle%HISTORY] = ctl.time_load;
      model_step();
      @(negedge clk);

      // A reset in mid-run, then the same profile again
      if (step == CYCLES / 2) begin
        resets++;
        apply_reset();
      end
    end

    if (test_name == "wrap") begin
      checks++;
      if (!wrapped) fail("local time never wrapped through 0xFFFF_FFFF");
    end
    if (resets != 1) fail("mid-run reset was not applied");

    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
