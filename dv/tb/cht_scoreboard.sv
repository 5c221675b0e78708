// =============================================================================
// cht_scoreboard.sv : top-level scoreboard over the C reference model
// =============================================================================

// C side: dv/model/model.f
import "DPI-C" function chandle cht_dpi_create(int large_build);
import "DPI-C" function void cht_dpi_set_apb_window(
  chandle model,
  int unsigned cycles
);
import "DPI-C" function void cht_dpi_set_verbose(
  chandle model,
  int verbose
);
import "DPI-C" function void cht_dpi_apb_write(
  chandle model,
  int unsigned addr,
  int unsigned data,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_apb_read(
  chandle model,
  int unsigned addr,
  int unsigned data,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_core_reset(chandle model);
import "DPI-C" function void cht_dpi_descriptor(
  chandle model,
  bit stream_valid,
  int unsigned stream,
  int unsigned ingress_port,
  int unsigned egress_port,
  int unsigned pcp,
  int unsigned length,
  int unsigned rx_time,
  int unsigned proc_time,
  int unsigned handle,
  bit tag_present,
  int unsigned tag_delay,
  longint unsigned cycle,
  int unsigned now
);
import "DPI-C" function void cht_dpi_discard(
  chandle model,
  int unsigned handle,
  bit stream_valid,
  int unsigned stream,
  int unsigned reason,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_read_request(
  chandle model,
  int unsigned port,
  int unsigned handle,
  int unsigned length,
  longint unsigned cycle,
  int unsigned now
);
import "DPI-C" function void cht_dpi_frame_data(
  chandle model,
  int unsigned port,
  int unsigned handle,
  input byte unsigned bytes[],
  int unsigned length,
  bit read_error
);
import "DPI-C" function void cht_dpi_mac_frame(
  chandle model,
  int unsigned port,
  input byte unsigned bytes[],
  int unsigned length,
  bit aborted,
  int unsigned t2,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_release_seen(
  chandle model,
  int unsigned sq,
  int unsigned t1,
  int unsigned now,
  longint unsigned cycle
);
import "DPI-C" function int cht_dpi_route(
  chandle model,
  int unsigned handle,
  output int shaped,
  output int latency_class
);
import "DPI-C" function int unsigned cht_dpi_eligibility(
  chandle model,
  int unsigned handle,
  output int known
);
import "DPI-C" function int unsigned cht_dpi_regulator_state(
  chandle model,
  int group,
  int unsigned index,
  output int known
);
import "DPI-C" function longint unsigned cht_dpi_late_count(
  chandle model,
  int unsigned shaper_queue
);
import "DPI-C" function void cht_dpi_swap_open(
  chandle model,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_swap_close(
  chandle model,
  longint unsigned cycle,
  int applied
);
import "DPI-C" function longint unsigned cht_dpi_window_count(
  chandle model,
  int unsigned which
);
import "DPI-C" function void cht_dpi_head_check(
  chandle model,
  int unsigned sq,
  int unsigned meter,
  int unsigned length,
  int unsigned time_value,
  int unsigned now_before,
  int unsigned floor_value,
  int floor_known,
  longint unsigned cycle
);
import "DPI-C" function void cht_dpi_head_answer(
  chandle model,
  int unsigned sq,
  int pass,
  int mark,
  int unsigned next_key,
  longint unsigned cycle
);
import "DPI-C" function longint unsigned cht_dpi_held_count(
  chandle model,
  int unsigned which
);
import "DPI-C" function longint unsigned cht_dpi_meter_slot(
  chandle model,
  int unsigned meter,
  int unsigned granule,
  int unsigned now,
  int unsigned slot
);
import "DPI-C" function void cht_dpi_time(
  chandle model,
  longint unsigned cycle,
  int unsigned now
);
import "DPI-C" function void cht_dpi_final_check(chandle model);
import "DPI-C" function longint unsigned cht_dpi_checks(chandle model);
import "DPI-C" function longint unsigned cht_dpi_errors(chandle model);
import "DPI-C" function string cht_dpi_next_message(chandle model);
import "DPI-C" function string cht_dpi_summary(chandle model);
import "DPI-C" function int cht_dpi_frame_mode(
  chandle model,
  int unsigned port
);
import "DPI-C" function string cht_dpi_mode_summary(
  chandle model,
  int unsigned port
);
import "DPI-C" function longint unsigned cht_dpi_mode_ambiguous(
  chandle model,
  output longint unsigned frames
);

// Frame preemption
import "DPI-C" function void cht_dpi_read_request_channel(
  chandle model,
  int unsigned port,
  int unsigned channel,
  int unsigned handle,
  int unsigned length,
  longint unsigned cycle,
  int unsigned now
);
import "DPI-C" function void cht_dpi_mac_frame_channel(
  chandle model,
  int unsigned port,
  int unsigned channel,
  input byte unsigned bytes[],
  int unsigned length,
  bit aborted,
  int unsigned t2,
  longint unsigned first_cycle,
  longint unsigned cycle
);
import "DPI-C" function int cht_dpi_gate_frame_channel(
  chandle model,
  int unsigned port,
  int unsigned channel,
  longint unsigned first,
  longint unsigned last
);
import "DPI-C" function void cht_dpi_sync(
  chandle model,
  longint unsigned cycle,
  longint unsigned sync_time,
  bit valid
);
import "DPI-C" function void cht_dpi_hold_seen(
  chandle model,
  longint unsigned cycle,
  int unsigned levels
);
import "DPI-C" function longint unsigned cht_dpi_hold_count(
  chandle model,
  int unsigned which
);
import "DPI-C" function longint unsigned cht_dpi_channel_count(
  chandle model,
  int unsigned which
);
import "DPI-C" function int unsigned cht_dpi_class_channels(
  chandle model,
  int unsigned port,
  int unsigned traffic_class,
  longint unsigned first,
  longint unsigned last
);

// Selection, gates and statistics (dv/model/cht_model_select.c)
import "DPI-C" function void cht_dpi_select_clock(
  chandle model,
  longint unsigned cycle,
  longint unsigned sync_time
);
import "DPI-C" function int cht_dpi_gate_frame(
  chandle model,
  int unsigned port,
  longint unsigned first,
  longint unsigned last
);
import "DPI-C" function string cht_dpi_gate_text();
import "DPI-C" function longint unsigned cht_dpi_new_cycle_start(
  chandle model,
  int unsigned port,
  int late
);
import "DPI-C" function real cht_dpi_expected_share(
  chandle model,
  int unsigned port,
  int unsigned traffic_class,
  int unsigned backlogged,
  int unsigned ticks_per_byte
);
import "DPI-C" function void cht_dpi_shaper(
  chandle model,
  int unsigned port,
  int unsigned traffic_class,
  output int algorithm,
  output real idle,
  output int hi_credit,
  output int quantum
);
import "DPI-C" function int unsigned cht_dpi_stats_expect(
  chandle model,
  int unsigned table_id,
  int unsigned index,
  int unsigned word,
  output int known
);
import "DPI-C" function int unsigned cht_dpi_stats_mask(
  chandle model,
  int unsigned table_id,
  int unsigned word
);
import "DPI-C" function int unsigned cht_dpi_stats_used(
  chandle model,
  int unsigned table_id,
  int unsigned k
);

class cht_scoreboard;

  localparam int unsigned FRAME_BYTES = 16400;

  string           build;
  chandle          model;
  bit              keep_going;
  longint unsigned reported_errors;
  byte unsigned    buffer          [FRAME_BYTES];

  // Cycle estimate for calls that carry no cycle
  longint unsigned last_cycle;
  realtime         last_time;
  realtime         period;

  function new(string build);
    int unsigned window;
    this.build = build;
    model      = cht_dpi_create(build == "large");
    keep_going = $test$plusargs("sb_keep_going");
    last_cycle = 0;
    last_time  = 0;
    period     = 0;
    if (build != "large" && build != "small")
      $fatal(1, "TEST FAILED scoreboard: unknown build \"%s\"", build);
    if ($value$plusargs("sb_apb_window=%d", window)) cht_dpi_set_apb_window(model, window);
    if ($test$plusargs("sb_verbose")) cht_dpi_set_verbose(model, 1);
  endfunction

  // ===========================================================================
  // Reporting
  // ===========================================================================

  function void drain();
    string           text;
    longint unsigned errors;
    forever begin
      text = cht_dpi_next_message(model);
      if (text.len() == 0) break;
      $display("scoreboard: %s", text);
    end
    errors = cht_dpi_errors(model);
    if (errors != reported_errors) begin
      reported_errors = errors;
      if (!keep_going) begin
        $display("TEST FAILED scoreboard: %0d mismatches against the reference model", errors);
        $fatal(1, "scoreboard mismatch");
      end
    end
  endfunction

  function void note_cycle(longint unsigned cycle);
    realtime now_time = $realtime;
    if (cycle > last_cycle && now_time > last_time && last_time > 0)
      period = (now_time - last_time) / real'(cycle - last_cycle);
    if (cycle >= last_cycle) begin
      last_cycle = cycle;
      last_time  = now_time;
    end
  endfunction

  function longint unsigned cycle_estimate();
    if (period <= 0) return last_cycle;
    return last_cycle + longint'(($realtime - last_time) / period);
  endfunction

  function int unsigned fill(const ref byte unsigned bytes[$]);
    if (bytes.size() > FRAME_BYTES) begin
      $display("TEST FAILED scoreboard: frame of %0d bytes exceeds %0d", bytes.size(), FRAME_BYTES);
      $fatal(1, "scoreboard frame buffer");
    end
    foreach (bytes[i]) buffer[i] = bytes[i];
    return bytes.size();
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================

  function void apb_write(int unsigned addr, int unsigned data);
    cht_dpi_apb_write(model, addr, data, cycle_estimate());
    drain();
  endfunction

  // Optional: every APB read that completes without PSLVERR
  function void apb_read(int unsigned addr, int unsigned data);
    cht_dpi_apb_read(model, addr, data, cycle_estimate());
    drain();
  endfunction

  function void core_reset();
    cht_dpi_core_reset(model);
    drain();
  endfunction

  function void descriptor(cht_pkg::cht_desc_t d, longint unsigned cycle, int unsigned now);
    note_cycle(cycle);
    cht_dpi_descriptor(model, d.stream_valid, 32'(d.stream), 32'(d.ingress_port),
                       32'(d.egress_port), 32'(d.pcp), 32'(d.length), d.rx_time, d.proc_time,
                       32'(d.handle), d.tag_present, d.tag_delay, cycle, now);
    drain();
  endfunction

  function void frame_data(int unsigned port, int unsigned handle, byte unsigned bytes[$],
                           bit read_error);
    int unsigned count = fill(bytes);
    cht_dpi_frame_data(model, port, handle, buffer, count, read_error);
    drain();
  endfunction

  function void discard(cht_pkg::cht_discard_t x, longint unsigned cycle);
    note_cycle(cycle);
    cht_dpi_discard(model, 32'(x.handle), x.stream_valid, 32'(x.stream), 32'(x.reason), cycle);
    drain();
  endfunction

  function void read_request(cht_pkg::cht_rdreq_t r, longint unsigned cycle, int unsigned now);
    note_cycle(cycle);
    cht_dpi_read_request_channel(model, 32'(r.port), 32'(r.channel), 32'(r.handle), 32'(r.length),
                                 cycle, now);
    drain();
  endfunction

  function void mac_frame(int unsigned port, int unsigned channel, byte unsigned bytes[$],
                          bit abort, int unsigned t2, longint unsigned first_cycle,
                          longint unsigned cycle);
    int unsigned count = fill(bytes);
    note_cycle(cycle);
    cht_dpi_mac_frame_channel(model, port, channel, buffer, count, abort, t2, first_cycle, cycle);
    drain();
  endfunction

  // Synchronized time and the hold levels of every cycle after reset
  function void clock(longint unsigned cycle, longint unsigned sync_time, bit sync_valid,
                      int unsigned hold_levels);
    note_cycle(cycle);
    cht_dpi_sync(model, cycle, sync_time, sync_valid);
    cht_dpi_hold_seen(model, cycle, hold_levels);
    drain();
  endfunction

  function void release_seen(int unsigned sq, int unsigned t1, int unsigned now);
    cht_dpi_release_seen(model, sq, t1, now, cycle_estimate());
    drain();
  endfunction

  // Route of a frame still waiting for its fate, from the bank its descriptor took
  function bit route(int unsigned handle, output bit shaped, output int unsigned latency_class);
    int routed_shaped;
    int routed_class;
    bit routed = cht_dpi_route(model, handle, routed_shaped, routed_class) != 0;
    shaped        = routed_shaped != 0;
    latency_class = routed_class;
    return routed;
  endfunction

  // Eligibility of a frame still waiting for its fate, as the model predicts
  function int unsigned eligibility(int unsigned handle);
    int known;
    int unsigned value = cht_dpi_eligibility(model, handle, known);
    drain();
    return value;
  endfunction

  function int unsigned regulator_state(bit group, int unsigned index, output bit known);
    int          flag;
    int unsigned value = cht_dpi_regulator_state(model, int'(group), index, flag);
    known = flag != 0;
    drain();
    return value;
  endfunction

  function longint unsigned late_count(int unsigned shaper_queue);
    return cht_dpi_late_count(model, shaper_queue);
  endfunction

  // A COMMAND write with SWAP set, from its setup phase to its completion
  function void swap_open(longint unsigned cycle);
    cht_dpi_swap_open(model, cycle);
    drain();
  endfunction

  function void swap_close(longint unsigned cycle, bit applied);
    cht_dpi_swap_close(model, cycle, int'(applied));
    drain();
  endfunction

  function longint unsigned window_count(int unsigned which);
    return cht_dpi_window_count(model, which);
  endfunction

  // Head checks between the calendar and the meter engine
  function void head_check(int unsigned sq, int unsigned meter, int unsigned length,
                           int unsigned check_time, int unsigned now_before,
                           int unsigned floor_time, bit floor_known, longint unsigned cycle);
    note_cycle(cycle);
    cht_dpi_head_check(model, sq, meter, length, check_time, now_before, floor_time,
                       int'(floor_known), cycle);
    drain();
  endfunction

  function void head_answer(int unsigned sq, bit pass, bit mark, int unsigned next_key,
                            longint unsigned cycle);
    note_cycle(cycle);
    cht_dpi_head_answer(model, sq, int'(pass), int'(mark), next_key, cycle);
    drain();
  endfunction

  function longint unsigned held_count(int unsigned which);
    return cht_dpi_held_count(model, which);
  endfunction

  // Local time of a cycle, for events that carry none
  function void note_time(longint unsigned cycle, int unsigned now);
    note_cycle(cycle);
    cht_dpi_time(model, cycle, now);
  endfunction

  function void final_check();
    longint unsigned hold[4];
    longint unsigned channel[4];
    cht_dpi_final_check(model);
    keep_going = 1;
    drain();
    $display("scoreboard: %s", cht_dpi_summary(model));
    foreach (hold[i]) hold[i] = cht_dpi_hold_count(model, i);
    foreach (channel[i]) channel[i] = cht_dpi_channel_count(model, i);
    $display("scoreboard: hold levels judged %0d, free %0d, high %0d, mismatched %0d cycles",
             hold[0], hold[1], hold[2], hold[3]);
    $display("scoreboard: reads on channels 0 and 1 %0d and %0d, either %0d, gated channel 1 %0d",
             channel[0], channel[1], channel[2], channel[3]);
    if (cht_dpi_errors(model) != 0) begin
      $display("TEST FAILED scoreboard: %0d mismatches against the reference model",
               cht_dpi_errors(model));
      $fatal(1, "scoreboard mismatch");
    end
  endfunction

  function int unsigned checks();
    return int'(cht_dpi_checks(model));
  endfunction

endclass
