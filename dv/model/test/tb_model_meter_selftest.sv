// =============================================================================
// tb_model_meter_selftest.sv : meter model against hand-worked examples
// =============================================================================

module tb_model_meter_selftest;

  import "DPI-C" function chandle cht_dpi_meter_create();
  import "DPI-C" function void cht_dpi_meter_destroy(chandle meter);
  import "DPI-C" function void cht_dpi_meter_config(
    chandle meter,
    bit frames,
    int unsigned granule_shift,
    bit hold
  );
  import "DPI-C" function void cht_dpi_meter_shift(
    chandle meter,
    int unsigned granule_shift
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
  import "DPI-C" function void cht_dpi_meter_preload(
    chandle meter,
    longint unsigned sum,
    longint granule,
    longint unsigned entry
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
  import "DPI-C" function longint unsigned cht_dpi_meter_sum(chandle meter);

  localparam int unsigned PASS = 0;
  localparam int unsigned MARK = 1;
  localparam int unsigned DROP = 2;
  localparam longint unsigned SUM_LIMIT = 64'd1 << 44;
  localparam longint unsigned NEVER = SUM_LIMIT - 1;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned checks;
  int unsigned failures;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $display("meter selftest: FAIL %s", text);
    end
  endfunction

  // Check one frame against the verdict and counts worked out by hand
  function automatic void step(chandle meter, string name, longint time_value,
                               int unsigned length, int unsigned verdict,
                               longint unsigned count0, longint count1 = -1);
    longint unsigned seen[4];
    longint          granule;
    int unsigned     next_key;
    int unsigned     result;
    result = cht_dpi_meter_check(meter, time_value, length, seen[0], seen[1], seen[2], seen[3],
                                 granule, next_key);
    check(result == verdict, $sformatf("%s: verdict %0d, expected %0d", name, result, verdict));
    check(seen[0] == count0 && (count1 < 0 || seen[1] == count1), $sformatf(
          "%s: counts %0d %0d, expected %0d %0d", name, seen[0], seen[1], count0, count1));
  endfunction

  function automatic void unused_windows(chandle meter, int unsigned first);
    for (int unsigned w = first; w < 4; w++) cht_dpi_meter_window(meter, w, 0, 0, 1, 0, 0, 0);
  endfunction

  // ===========================================================================
  // Leaky bucket as one sliding window of frames
  // ===========================================================================
  // Granules of 16 ticks, window (0, 4), at most 3 frames. Entry n of the
  // ring holds the sum at the end of granule n.

  task automatic test_sliding();
    chandle meter = cht_dpi_meter_create();
    cht_dpi_meter_config(meter, 1, 4, 0);
    cht_dpi_meter_window(meter, 0, 1, 0, 4, 0, 0, 3);
    unused_windows(meter, 1);
    for (int unsigned i = 0; i < 16; i++) cht_dpi_meter_admit(meter, i, (i & 1) ? DROP : PASS);

    step(meter, "sliding t=0", 0, 64, PASS, 0);
    step(meter, "sliding t=5", 5, 64, PASS, 1);
    step(meter, "sliding t=17", 17, 64, PASS, 2);
    step(meter, "sliding t=20", 20, 64, DROP, 3);
    step(meter, "sliding t=64", 64, 64, PASS, 1);  // entry 0 = 2, S = 3
    step(meter, "sliding t=1000", 1000, 64, PASS, 0);  // lag 58, ring reads as S
    step(meter, "sliding t=900 dated before G", 900, 64, PASS, 1);
    step(meter, "sliding t=1001", 1001, 64, PASS, 2);
    step(meter, "sliding t=1002", 1002, 64, DROP, 3);
    cht_dpi_meter_destroy(meter);
  endtask

  // ===========================================================================
  // Jumping window with a sliding cap
  // ===========================================================================
  // One-tick granules. Window 0 jumps with a period of 4 granules and marks
  // above 1,000 bytes, window 1 is (0, 8) and drops above 1,500 bytes.

  task automatic test_jumping();
    chandle meter = cht_dpi_meter_create();
    cht_dpi_meter_config(meter, 0, 0, 0);
    cht_dpi_meter_window(meter, 0, 1, 0, 0, 1, 2, 1000);
    cht_dpi_meter_window(meter, 1, 1, 0, 8, 0, 0, 1500);
    unused_windows(meter, 2);
    for (int unsigned i = 0; i < 16; i++)
    cht_dpi_meter_admit(meter, i, (i & 2) ? DROP : (i & 1) ? MARK : PASS);

    step(meter, "jumping t=4", 4, 600, PASS, 0, 0);
    step(meter, "jumping t=5", 5, 600, MARK, 600, 600);
    step(meter, "jumping t=7", 7, 100, MARK, 1200, 1200);
    step(meter, "jumping t=8 new period", 8, 300, DROP, 0, 1300);
    step(meter, "jumping t=9", 9, 100, PASS, 0, 1300);
    step(meter, "jumping t=13", 13, 200, PASS, 0, 200);  // entry 5 = 1200
    step(meter, "jumping t=14", 14, 700, PASS, 200, 400);
    step(meter, "jumping t=15", 15, 200, MARK, 900, 1000);
    cht_dpi_meter_destroy(meter);
  endtask

  // ===========================================================================
  // Running sum across 2^44
  // ===========================================================================

  task automatic test_wrap();
    chandle meter = cht_dpi_meter_create();
    cht_dpi_meter_config(meter, 0, 0, 0);
    cht_dpi_meter_window(meter, 0, 1, 0, 2, 0, 0, 1000);
    unused_windows(meter, 1);
    for (int unsigned i = 0; i < 16; i++) cht_dpi_meter_admit(meter, i, (i & 1) ? DROP : PASS);
    cht_dpi_meter_preload(meter, SUM_LIMIT - 100, 10, SUM_LIMIT - 100);

    step(meter, "wrap t=10", 10, 64, PASS, 0);
    step(meter, "wrap t=11", 11, 64, PASS, 64);
    check(cht_dpi_meter_sum(meter) == 28, $sformatf(
          "wrap: running sum %0d after crossing 2^44, expected 28", cht_dpi_meter_sum(meter)));
    step(meter, "wrap t=12", 12, 64, PASS, 64);
    step(meter, "wrap t=12 over", 12, 1000, DROP, 128);
    cht_dpi_meter_destroy(meter);
  endtask

  // ===========================================================================
  // Restart, reversed window, disabled window and verdict 3
  // ===========================================================================

  task automatic test_restart();
    chandle meter = cht_dpi_meter_create();
    cht_dpi_meter_config(meter, 1, 4, 0);
    cht_dpi_meter_window(meter, 0, 1, 0, 4, 0, 0, 2);
    cht_dpi_meter_window(meter, 1, 0, 4, 0, 0, 0, 0);  // reversed and disabled
    unused_windows(meter, 2);
    for (int unsigned i = 0; i < 16; i++) cht_dpi_meter_admit(meter, i, (i & 1) ? 3 : PASS);

    step(meter, "restart t=160", 160, 64, PASS, 0, 0);  // first check, kS = 31
    step(meter, "restart t=161", 161, 64, PASS, 1, NEVER);
    step(meter, "restart t=177", 177, 64, DROP, 2, NEVER - 1);  // verdict 3 reads as drop
    // The drop moved G to granule 11, so a check dated in granule 10 counts there
    step(meter, "restart t=170 dated before G", 170, 64, DROP, 2, NEVER - 1);
    step(meter, "restart t=240", 240, 64, PASS, 0, 0);
    // A new k restarts the ring at the check's own granule, here 241 >> 3
    cht_dpi_meter_shift(meter, 3);
    step(meter, "restart t=241 k=3", 241, 64, PASS, 0, 0);
    step(meter, "restart t=250 k=3", 250, 64, PASS, 1, NEVER);
    cht_dpi_meter_destroy(meter);
  endtask

  // ===========================================================================
  // Random programs against a recount
  // ===========================================================================
  // The recount keeps every admitted frame with its granule and sums the
  // window by brute force, which shares no arithmetic with the ring.

  typedef struct {
    longint      granule;
    int unsigned amount;
  } admitted_t;

  task automatic test_recount(int unsigned seed);
    chandle          meter;
    admitted_t       history      [$];
    int unsigned     near_offset         [4];
    int unsigned     far_offset          [4];
    bit              jumping      [4];
    int unsigned     period_shift [4];
    bit              frames;
    int unsigned     shift;
    longint          time_value;
    longint          last_granule;
    longint unsigned sum;
    longint unsigned threshold    [4];
    int unsigned     admit        [16];
    bit        [3:0] index;
    int unsigned     mismatches;
    int unsigned     wrong_verdicts;

    void'($urandom(seed));
    meter  = cht_dpi_meter_create();
    frames = 1'($urandom_range(0, 1));
    shift  = $urandom_range(0, 3);
    cht_dpi_meter_config(meter, frames, shift, 0);
    for (int unsigned w = 0; w < 4; w++) begin
      near_offset[w]         = $urandom_range(0, 20);
      far_offset[w]          = $urandom_range(near_offset[w] + 1, 32);
      jumping[w]      = $urandom_range(0, 3) == 0;
      period_shift[w] = $urandom_range(0, 5);
      threshold[w]    = frames ? $urandom_range(2, 12) : $urandom_range(500, 9000);
      cht_dpi_meter_window(meter, w, 1, near_offset[w], far_offset[w], jumping[w],
                           period_shift[w], threshold[w]);
    end
    for (int unsigned i = 0; i < 16; i++) begin
      admit[i] = $urandom_range(0, 3);
      cht_dpi_meter_admit(meter, i, admit[i]);
    end
    sum = SUM_LIMIT - 5000;
    cht_dpi_meter_preload(meter, sum, 0, sum);
    history.push_back('{granule: -1000, amount: 0});

    time_value   = 0;
    last_granule = 0;
    mismatches   = 0;
    wrong_verdicts = 0;
    for (int unsigned frame = 0; frame < 4000; frame++) begin
      longint unsigned seen     [4];
      longint unsigned recount  [4];
      longint          granule;
      longint          g;
      int unsigned     next_key;
      int unsigned     length = $urandom_range(64, 1518);
      int unsigned     verdict;

      case ($urandom_range(0, 9))
        0: time_value += $urandom_range(0, 80) << shift;  // long idle, lag up to 80
        1: time_value -= $urandom_range(0, 3) << shift;  // dated before G
        default: time_value += $urandom_range(0, 3);
      endcase
      if (time_value < 0) time_value = 0;
      verdict = cht_dpi_meter_check(meter, time_value, length, seen[0], seen[1], seen[2], seen[3],
                                    granule, next_key);

      g = time_value >>> shift;
      if (g < last_granule) g = last_granule;
      check(granule == g, $sformatf("recount %0d frame %0d: evaluated at granule %0d, expected %0d",
                                    seed, frame, granule, g));
      for (int unsigned w = 0; w < 4; w++) begin
        longint low;
        longint high;
        if (jumping[w]) begin
          high = g;
          low  = g - (g & ((64'd1 << period_shift[w]) - 1));
        end else begin
          high = g - near_offset[w];
          low  = g - far_offset[w] + 1;
        end
        recount[w] = 0;
        foreach (history[i])
        if (history[i].granule >= low && history[i].granule <= high)
          recount[w] += history[i].amount;
        if (seen[w] != recount[w]) mismatches++;
      end
      index = 0;
      for (int unsigned w = 0; w < 4; w++)
      if (recount[w] + (frames ? 1 : length) > threshold[w]) index |= 4'(1 << w);
      if (verdict != (admit[index] == 3 ? DROP : admit[index])) wrong_verdicts++;
      last_granule = g;
      if (verdict != DROP) begin
        history.push_back('{granule: g, amount: frames ? 1 : length});
        sum = (sum + (frames ? 1 : length)) % SUM_LIMIT;
      end
      while (history.size() > 1 && history[0].granule < last_granule - 40) void'(history.pop_front());
    end
    check(mismatches == 0, $sformatf("recount seed %0d: %0d window counts differ", seed,
                                     mismatches));
    check(wrong_verdicts == 0, $sformatf("recount seed %0d: %0d verdicts differ", seed,
                                         wrong_verdicts));
    check(cht_dpi_meter_sum(meter) == sum, $sformatf(
          "recount seed %0d: running sum %0d, expected %0d", seed, cht_dpi_meter_sum(meter), sum));
    cht_dpi_meter_destroy(meter);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    checks   = 0;
    failures = 0;
    test_sliding();
    test_jumping();
    test_wrap();
    test_restart();
    for (int unsigned seed = 1; seed <= 8; seed++) test_recount(seed);
    if (failures != 0) begin
      $display("TEST FAILED checks=%0d failures=%0d", checks, failures);
      $fatal(1, "meter model self-test failed");
    end
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
