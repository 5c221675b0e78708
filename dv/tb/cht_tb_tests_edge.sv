// =============================================================================
// cht_tb_tests_edge.sv : filter boundaries, byte limit and prescaler
// =============================================================================

import "DPI-C" function void cht_dpi_time_base_start(chandle model);
import "DPI-C" function void cht_dpi_prescale_write(
  chandle model,
  int unsigned value,
  longint unsigned first,
  longint unsigned last
);
import "DPI-C" function void cht_dpi_time_base_sample(
  chandle model,
  longint unsigned cycle,
  int unsigned now
);
import "DPI-C" function void cht_dpi_time_base_stop(chandle model);
import "DPI-C" function int cht_dpi_prescale_applied(
  chandle model,
  int unsigned k,
  output longint unsigned first,
  output longint unsigned last
);

class cht_tb_tests_edge extends cht_tb_tests_ingress;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  int unsigned predicted[NUM_DROP_REASONS];

  function cht_tb_frame edge_frame(bit stream_valid, int unsigned stream, int unsigned ingress,
                                   int unsigned egress, int unsigned pcp, int unsigned length,
                                   bit tag = 0);
    frame_spec_t spec = spec_default(ingress, egress);
    cht_tb_frame frame;
    spec.stream_valid = stream_valid;
    spec.stream       = stream;
    spec.pcp          = pcp;
    spec.tag          = tag;
    spec.length_max   = 1514;
    frame             = make_frame(spec);
    resize_frame(frame, length);
    return frame;
  endfunction

  // The model judges the frame against the active bank. The test states the
  // reason it builds the frame for, so that a stimulus that misses its case
  // fails rather than passes unseen.
  function void queue_judged(cht_tb_frame frame, int intended, string what);
    int reason = filter_in_bank(frame, 1 - shadow_bank);
    check(reason == intended, $sformatf(
          "%s: the model gives reason %0d, the case is built for %0d", what, reason, intended));
    frame.expect_reason = reason;
    frame.gap           = 4;
    predicted[reason]++;
    queue_frame(frame);
  endfunction

  // Every drop counter, also handed to the model, which bounds it by the
  // discards seen so far
  task read_drop_counts(output int unsigned counts[NUM_DROP_REASONS]);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      apb_read("DROP_COUNT", r, counts[r]);
      sb.apb_read(cht_tb_reg("DROP_COUNT", r), counts[r]);
    end
  endtask

  task expect_drop_deltas(int unsigned counts_before[NUM_DROP_REASONS], string when);
    int unsigned after[NUM_DROP_REASONS];
    read_drop_counts(after);
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      check(after[r] - counts_before[r] == predicted[r], $sformatf(
            "DROP_COUNT[%0d] rose by %0d %s, the model predicts %0d discards",
            r,
            after[r] - counts_before[r],
            when,
            predicted[r]
            ));
  endtask

  function void clear_predicted();
    foreach (predicted[r]) predicted[r] = 0;
  endfunction

  // ===========================================================================
  // Maximum SDU boundary
  // ===========================================================================
  // A frame of exactly max_sdu passes and one byte more is dropped with
  // reason oversize, on unshaped and shaped streams and at the smallest
  // limits. The check compares the descriptor length, so on an insert-mode
  // port a frame of max_sdu bytes still passes although it leaves 8 bytes
  // longer. On that port a frame too long to take an inserted tag within
  // MAX_FRAME is sent with a tag, so that it passes the malformed check.

  localparam int unsigned SDU_FIRST = 60;
  localparam int unsigned SDU_PORT_INSERT = 1;

  typedef struct {
    bit          shaped;
    int unsigned latency_class;
    int unsigned max_sdu;
  } sdu_case_t;

  sdu_case_t sdu_cases[5] = '{
      '{0, 0, 64},
      '{0, 0, 777},
      '{1, 1, 300},
      '{1, 2, 1518},
      '{0, 0, 63}
  };

  task test_edge_max_sdu();
    int unsigned counts_before[NUM_DROP_REASONS];

    default_streams();
    foreach (sdu_cases[i]) begin
      stream_cfg_t entry = stream_plain(sdu_cases[i].shaped, sdu_cases[i].latency_class);
      entry.max_sdu            = sdu_cases[i].max_sdu;
      stream_cfg[SDU_FIRST+i] = entry;
    end
    bring_up();
    set_edit_mode(SDU_PORT_INSERT, EDIT_INSERT);
    read_drop_counts(counts_before);
    clear_predicted();

    for (int round = 0; round < 2; round++) begin
      foreach (sdu_cases[i]) begin
        int unsigned limit = sdu_cases[i].max_sdu;
        int unsigned egress = round == 0 ? (i + 2) % P : SDU_PORT_INSERT;
        int unsigned ingress = (i + round) % P;
        bit          tag = round == 1 && limit + 9 > max_frame;
        string       name = $sformatf("stream %0d, max SDU %0d, port %0d", SDU_FIRST + i, limit,
                                      egress);
        if (limit >= MIN_FRAME)
          queue_judged(edge_frame(1, SDU_FIRST + i, ingress, egress, 0, limit, tag), 0, {
                       name, ", length at the limit"});
        queue_judged(edge_frame(1, SDU_FIRST + i, ingress, egress, 0, limit + 1, tag),
                     DROP_OVERSIZE, {name, ", one byte above"});
      end
    end
    drain(200_000);
    expect_drop_deltas(counts_before, "over the boundary frames");
    $display("max SDU: %0d frames at the limit read, %0d one byte above dropped as oversize",
             predicted[0], predicted[DROP_OVERSIZE]);
    finish_test(100_000);
  endtask

  // ===========================================================================
  // Order of the filter checks
  // ===========================================================================
  // Each frame fails several checks of the interface specification's table
  // 4.2 at once and must be dropped with the first of them. Only the
  // counter of that reason may rise.

  localparam int unsigned ORDER_PLAIN = 70;  // unshaped, PCP 5 checked, max SDU 200
  localparam int unsigned ORDER_SHAPED = 71;  // shaped latency class 3, same checks
  localparam int unsigned ORDER_OFF = 72;  // as ORDER_SHAPED but disabled
  localparam int unsigned ORDER_PORT_CLASS = 2;
  localparam int unsigned ORDER_PORT_INSERT = 1;

  task test_edge_filter_order();
    int unsigned counts_before[NUM_DROP_REASONS];
    stream_cfg_t entry;
    int unsigned cm = ORDER_PORT_CLASS;
    int unsigned ins = ORDER_PORT_INSERT;

    default_streams();
    entry                      = stream_plain(0, 0);
    entry.pcp_check            = 1;
    entry.pcp                  = 5;
    entry.max_sdu              = 200;
    stream_cfg[ORDER_PLAIN]    = entry;
    entry                      = stream_plain(1, 3);
    entry.pcp_check            = 1;
    entry.pcp                  = 5;
    entry.max_sdu              = 200;
    stream_cfg[ORDER_SHAPED]   = entry;
    entry.enable               = 0;
    stream_cfg[ORDER_OFF]      = entry;
    bring_up();
    set_edit_mode(ins, EDIT_INSERT);

    // Latency class 3 to unshaped class 2, PCP 7 to shaped class 6
    apb_write("PORT_LC_TC_MAP", cm, (cht_tb_const("PORT_LC_TC_MAP_RESET") & ~32'hE00) | (2 << 9));
    apb_write("PORT_PCP_TC_MAP", cm, (cht_tb_const("PORT_PCP_TC_MAP_RESET"
              ) & ~32'hE0_0000) | (6 << 21));
    read_drop_counts(counts_before);
    clear_predicted();

    // Controls, each failing one check only
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, cm, 5, 200), DROP_CLASS_MAP, "class map alone");
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, 3, 5, 201), DROP_OVERSIZE, "oversize alone");
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, 3, 2, 200), DROP_PRIORITY, "priority alone");
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, 3, 5, 200), 0, "no check failed");

    // Two or more at once
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, cm, 5, 201), DROP_OVERSIZE,
                 "oversize and class map");
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, cm, 2, 201), DROP_PRIORITY,
                 "priority, oversize and class map");
    queue_judged(edge_frame(1, ORDER_PLAIN, 0, cm, 7, 1000), DROP_PRIORITY,
                 "unshaped PCP 7: priority, oversize and class map");
    queue_judged(edge_frame(1, ORDER_OFF, 0, cm, 2, 201), DROP_STREAM,
                 "disabled stream, priority, oversize and class map");
    queue_judged(edge_frame(1, ORDER_OFF, 0, 3, 5, 300), DROP_STREAM, "disabled stream, oversize");
    queue_judged(edge_frame(1, ORDER_OFF, 0, cm, 2, 63), DROP_MALFORMED,
                 "63 bytes on a disabled stream");
    queue_judged(edge_frame(1, ORDER_SHAPED, 0, cm, 2, max_frame + 1), DROP_MALFORMED,
                 "above MAX_FRAME, priority, oversize and class map");

    // The tag rule of insert mode counts as malformed, a tagged frame of the
    // same length goes on to the stream checks
    queue_judged(edge_frame(1, ORDER_PLAIN, 0, ins, 2, max_frame - 7, 0), DROP_MALFORMED,
                 "untagged, 8 bytes short of room for the tag, priority and oversize");
    queue_judged(edge_frame(1, ORDER_PLAIN, 0, ins, 2, max_frame - 7, 1), DROP_PRIORITY,
                 "tagged at the same length, priority and oversize");

    // Port and stream numbers beyond the small build
    if (P < 16) begin
      queue_judged(edge_frame(1, ORDER_OFF, P, 3, 2, 300), DROP_MALFORMED,
                   "ingress port beyond the build on a disabled stream");
      queue_judged(edge_frame(1, ORDER_SHAPED, 0, P + 1, 2, 300), DROP_MALFORMED,
                   "egress port beyond the build, priority and oversize");
    end
    if (cfg.streams < 4096)
      queue_judged(edge_frame(1, cfg.streams + ORDER_PLAIN, 0, cm, 2, 300), DROP_STREAM,
                   "stream beyond the build, PCP 2, 300 bytes");

    drain(200_000);
    expect_drop_deltas(counts_before, "over the multiple-failure frames");
    for (int r = 0; r <= DROP_CLASS_MAP; r++)
      $display("filter order: reason %0d predicted and seen for %0d frames", r, predicted[r]);
    finish_test(100_000);
  endtask

  // ===========================================================================
  // Byte limit of 0
  // ===========================================================================
  // A port whose PORT_BYTE_LIMIT is 0 is never offered, so its frames stay
  // queued while another port carries traffic. Written to 0 again while the
  // port sends, the limit stops the port after the frames already in the
  // APB write's window. The model reports a read of a port whose limit was 0
  // throughout the frame's possible selection. The frames leave once the
  // limit is raised.

  localparam int unsigned LIMIT_PORT = 3;
  localparam int unsigned LIMIT_OTHER = 5;
  localparam int unsigned LIMIT_FRAMES = 12;
  localparam longint unsigned LIMIT_HOLD_CYCLES = 20_000;

  cht_tb_frame limit_frames[$];
  cht_tb_frame other_frames[$];

  function bit others_done();
    foreach (other_frames[i]) if (other_frames[i].state != FRAME_DELIVERED) return 0;
    return 1;
  endfunction

  function int unsigned limit_reads();
    int unsigned reads = 0;
    foreach (limit_frames[i])
      reads += limit_frames[i].state inside {FRAME_READ, FRAME_SENT, FRAME_DELIVERED};
    return reads;
  endfunction

  task limit_hold(string when, output int unsigned reads);
    longint unsigned start = cycle;
    int unsigned     first = limit_reads();
    while (cycle - start < LIMIT_HOLD_CYCLES) @(posedge vif.clk);
    reads = limit_reads();
    $display("byte limit 0 %s: %0d of %0d frames of port %0d read, none in the last %0d cycles",
             when, reads, LIMIT_FRAMES, LIMIT_PORT, LIMIT_HOLD_CYCLES);
    check(reads == first, $sformatf(
          "port %0d read %0d frames in %0d cycles %s", LIMIT_PORT, reads - first, LIMIT_HOLD_CYCLES,
          when));
  endtask

  task test_edge_byte_limit_zero();
    int unsigned reads;
    int unsigned stopped_at;
    int unsigned limit_reset = cht_tb_const("PORT_BYTE_LIMIT_RESET");

    bring_up();
    apb_write("PORT_BYTE_LIMIT", LIMIT_PORT, 0);
    apb_expect("PORT_BYTE_LIMIT", LIMIT_PORT, 0);

    // Every frame of the port waits, the other port drains
    for (int i = 0; i < LIMIT_FRAMES; i++) begin
      frame_spec_t spec = spec_route(i % 3 == 0 ? ROUTE_SHAPED : ROUTE_BEST_EFFORT, i % P,
                                     LIMIT_PORT);
      cht_tb_frame frame;
      spec.length_min    = 500;
      spec.length_max    = 1000;
      spec.proc_lead     = i % 3 == 0 ? 100 : 0;
      spec.expect_reason = 0;
      frame              = make_frame(spec);
      limit_frames.push_back(frame);
      queue_frame(frame);
      spec               = spec_route(ROUTE_BEST_EFFORT, (i + 1) % P, LIMIT_OTHER);
      spec.length_max    = 300;
      spec.expect_reason = 0;
      frame              = make_frame(spec);
      other_frames.push_back(frame);
      queue_frame(frame);
    end
    while (send_queue.size() != 0 || presenting != null || !others_done()) begin
      @(posedge vif.clk);
      if (cycle > 400_000) fail("frames of the other port not delivered");
    end
    limit_hold("from the start", reads);
    check(reads == 0, $sformatf("port %0d read %0d frames with a byte limit of 0", LIMIT_PORT,
                                reads));
    apb_expect("FREE_COUNT", 0, cfg.descriptors - LIMIT_FRAMES);

    // Raised, then 0 again after a few frames
    apb_write("PORT_BYTE_LIMIT", LIMIT_PORT, limit_reset);
    while (limit_reads() < 3) @(posedge vif.clk);
    apb_write("PORT_BYTE_LIMIT", LIMIT_PORT, 0);
    stopped_at = limit_reads();
    limit_hold("after the second write of 0", reads);
    check(reads < LIMIT_FRAMES, $sformatf(
          "all %0d frames of port %0d read, so the second write of 0 was not seen", reads,
          LIMIT_PORT));
    $display("byte limit 0 written again after %0d reads, %0d reads in all before it held",
             stopped_at, reads);

    apb_write("PORT_BYTE_LIMIT", LIMIT_PORT, limit_reset);
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Prescaler change under light traffic
  // ===========================================================================
  // Local time is handed to the model in every cycle, which checks it
  // against the prescaler rule. Each PRESCALE write takes effect in one
  // cycle of its APB transfer, reaches local time 66 cycles later, and a
  // lowered period schedules a tick at once when the count has reached it.
  // One write sets reserved bits, which are ignored. Writes of a zero field
  // are refused and must leave the period as it was.

  bit          time_base_sampling;
  int unsigned prescale_words[5] = '{5, 2, 7, 32'hFFFF_0003, 1};
  int unsigned prescale_refused[2] = '{0, 32'h0001_0000};

  function void on_clock();
    super.on_clock();
    if (time_base_sampling && vif.rst_n === 1'b1)
      cht_dpi_time_base_sample(sb.model, cycle, vif.local_time);
  endfunction

  task test_edge_prescale();
    longint unsigned first;
    longint unsigned last;
    longint unsigned placed_first;
    longint unsigned placed_last;
    int unsigned     now_before;
    int unsigned     now_after;

    bring_up();
    apb_expect("PRESCALE", 0, cht_tb_const("PRESCALE_RESET"));
    cht_dpi_time_base_start(sb.model);
    time_base_sampling = 1;
    queue_random(6 * P, 600, 300, 400);

    wait_cycles(600);
    foreach (prescale_words[k]) begin
      int unsigned value = prescale_words[k] & 32'hFFFF;
      apb_read("NOW", 0, now_before);
      first = cycle;
      apb_write("PRESCALE", 0, prescale_words[k]);
      last = cycle;
      cht_dpi_prescale_write(sb.model, value, first, last + 2);
      sb.drain();
      apb_expect("PRESCALE", 0, value);
      wait_cycles(1200);
      if (value == 7)
        foreach (prescale_refused[i]) begin
          apb_write("PRESCALE", 0, prescale_refused[i], 1);
          apb_expect("PRESCALE", 0, value);
        end
      wait_cycles(1200);
      apb_read("NOW", 0, now_after);
      $display("PRESCALE 0x%08h written in cycles %0d to %0d, NOW 0x%08h then 0x%08h",
               prescale_words[k], first, last, now_before, now_after);
    end
    wait_cycles(400);
    time_base_sampling = 0;
    cht_dpi_time_base_stop(sb.model);
    sb.drain();

    foreach (prescale_words[k]) begin
      bit known = cht_dpi_prescale_applied(sb.model, k, placed_first, placed_last) != 0;
      check(known, $sformatf("PRESCALE write %0d not placed by the model", k));
      $display("PRESCALE %0d in force from a cycle in %0d to %0d by local time",
               prescale_words[k] & 32'hFFFF, placed_first, placed_last);
    end
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "edge_max_sdu":          test_edge_max_sdu();
      "edge_filter_order":     test_edge_filter_order();
      "edge_byte_limit_zero":  test_edge_byte_limit_zero();
      "edge_prescale":         test_edge_prescale();
      default:                 super.run_test();
    endcase
  endtask

endclass
