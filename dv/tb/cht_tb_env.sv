// =============================================================================
// cht_tb_env.sv : testbench environment, ledger, checks and APB master
// =============================================================================

import "DPI-C" function int unsigned cht_tb_reg(
  string name,
  int unsigned index
);
import "DPI-C" function int unsigned cht_tb_const(string name);
import "DPI-C" function int unsigned cht_tb_stream_word(
  int unsigned word,
  int unsigned enable,
  int unsigned pcp_check,
  int unsigned pcp,
  int unsigned max_sdu,
  int unsigned meter_valid,
  int unsigned meter,
  int unsigned regulator_valid,
  int unsigned regulator,
  int unsigned shaped,
  int unsigned latency_class,
  int unsigned damp,
  int unsigned share
);

import cht_pkg::*;

class cht_tb_env;

  localparam int MAX_TQ = MAX_PORTS * NUM_TC;

  // 2,083 ps is 480.1 MHz, and 9,974 ps (100.3 MHz) shares no useful ratio
  localparam int CLK_HIGH_PS = 1041;
  localparam int CLK_LOW_PS = 1042;
  localparam int CLK_PS = CLK_HIGH_PS + CLK_LOW_PS;
  localparam int PCLK_HALF_PS = 4987;
  localparam int PCLK_PS = 2 * PCLK_HALF_PS;

  // Largest packet-buffer latency the tests apply, in cycles from the read
  // request handshake to the first beat offered
  localparam int PBUF_LATENCY_LARGEST = 64;

  virtual cht_tb_if vif;
  cht_cfg_t         cfg;
  string            build;
  int               P;
  int               num_tq;

  // ===========================================================================
  // Stream table as programmed
  // ===========================================================================

  typedef struct {
    bit          enable;
    bit          pcp_check;
    int unsigned pcp;
    int unsigned max_sdu;
    bit          shaped;
    int unsigned latency_class;
    int unsigned share;
    bit          regulator_valid;
    int unsigned regulator;
    bit          damp;
    bit          meter_valid;
    int unsigned meter;
  } stream_cfg_t;

  stream_cfg_t stream_cfg[int unsigned];

  function bit stream_is_shaped(int unsigned stream);
    return stream_cfg.exists(stream) && stream_cfg[stream].enable && stream_cfg[stream].shaped;
  endfunction

  function int unsigned stream_latency_class(int unsigned stream);
    return stream_cfg.exists(stream) ? stream_cfg[stream].latency_class : 0;
  endfunction

  // ===========================================================================
  // Test state
  // ===========================================================================

  string           test_name;
  int unsigned     seed;
  longint unsigned cycle;
  longint unsigned watchdog_cycles;
  int unsigned     tb_checks;

  cht_scoreboard   sb;
  cht_tb_priority  priority_check;
  cht_tb_frame_lib lib;
  cht_tb_pbuf      pbuf;
  cht_tb_mac       mac;

  // Instance number in a chain, which names the MAC in the frame capture
  static int unsigned instances;
  int unsigned     unit;
  string           capture_path;

  // Configuration as programmed, for the frame checks
  int unsigned     edit_mode          [       MAX_PORTS];
  int unsigned     tag_ethertype;
  int unsigned     max_frame;

  // Frame ledger
  cht_tb_frame     live[int unsigned];
  cht_tb_frame     read_order         [       MAX_PORTS] [CHANNELS] [$];
  cht_tb_frame     send_queue         [               $];
  cht_tb_frame     presenting;
  int unsigned     gap_count;
  int unsigned     next_handle;
  bit              driver_enable;

  longint unsigned accepted_count;
  longint unsigned discarded_count;
  longint unsigned delivered_count;
  bit              keep_delivered;
  bit              keep_wire_records;
  cht_tb_wire_record wire_log         [               $];
  cht_tb_frame     delivered_log      [               $];
  longint unsigned reclaimed_count;
  longint unsigned aborted_count;
  longint unsigned read_count;
  longint unsigned release_count;
  longint unsigned reason_count       [NUM_DROP_REASONS];

  // Release and entry latency
  int              tq_count           [          MAX_TQ];
  longint unsigned tq_last_busy       [          MAX_TQ];
  bit              entry_wait         [          MAX_TQ];
  longint unsigned entry_eligible     [          MAX_TQ];
  longint unsigned entry_samples;
  longint unsigned entry_late;
  int              entry_worst;
  int unsigned     entry_histogram    [              16];
  longint unsigned release_samples;
  int              release_worst;
  bit              measure_entry;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    this.vif       = vif;
    this.cfg       = cfg;
    this.build     = build;
    this.P         = cfg.ports;
    this.num_tq    = tx_queues(cfg);
    this.test_name = test_name;
    this.seed      = seed;
    this.lib       = lib;
    sb             = new(build);
    priority_new();
    pbuf           = new(P);
    mac            = new(P, cfg.line_rate_mbps);
    unit           = instances++;
    if ($value$plusargs("tag_capture=%s", capture_path)) cht_tb_mac::capture_open(capture_path);
  endfunction

  // ===========================================================================
  // Checks and failure
  // ===========================================================================

  function void fail(string message);
    $display("TEST FAILED %s (%s build, seed %0d) at cycle %0d: %s", test_name, build, seed, cycle,
             message);
    $fatal(1, "TEST FAILED");
  endfunction

  function void check(bit condition, string message);
    tb_checks++;
    if (!condition) fail(message);
  endfunction

  // ===========================================================================
  // Strict priority at every dequeue
  // ===========================================================================

  function void priority_new();
    int unsigned mode_address    [MAX_PORTS];
    int unsigned holdover_address[MAX_PORTS];
    foreach (mode_address[p]) mode_address[p] = p < P ? cht_tb_reg("PORT_EDIT_MODE", p) : 0;
    foreach (holdover_address[p])
      holdover_address[p] = p < P ? cht_tb_reg("PORT_HOLDOVER", p) : 0;
    priority_check = new(vif, sb.model, P, cht_tb_reg("COMMAND", 0),
                         cht_tb_const("COMMAND_SWAP"), mode_address, holdover_address,
                         cht_tb_const(P == 16 ? "HOLDOVER_LARGE_RESET" : "HOLDOVER_SMALL_RESET"));
  endfunction

  function void priority_step();
    string problem;
    priority_check.step(cycle, problem);
    if (problem != "") fail({"priority check: ", problem});
  endfunction

  // End of test. A check that judged no dequeue fails the test.
  function void priority_final();
    if (!priority_check.enabled) begin
      $display("priority check: not applied, %s", priority_check.waiver);
      return;
    end
    $display("priority check: %s", priority_check.summary());
    $display("priority check: %s", priority_check.step_summary());
    if (priority_check.judged == 0 && priority_check.nothing_reason != "")
      $display("priority check: nothing to judge, %s", priority_check.nothing_reason);
    else check(priority_check.judged != 0, "priority check: no dequeue was judged");
  endfunction

  // ===========================================================================
  // Frame construction
  // ===========================================================================

  typedef struct {
    int unsigned ingress;
    int unsigned egress;
    bit          stream_valid;
    int unsigned stream;
    int          pcp;            // -1 takes the frame's own priority
    int          length_min;
    int          length_max;
    int          tag;            // -1 either, 0 without, 1 with
    int unsigned gap;
    int          proc_lead;
    int          expect_reason;
  } frame_spec_t;

  function frame_spec_t spec_default(int unsigned ingress, int unsigned egress);
    frame_spec_t spec;
    spec.ingress       = ingress;
    spec.egress        = egress;
    spec.stream_valid  = 0;
    spec.stream        = 0;
    spec.pcp           = -1;
    spec.length_min    = MIN_FRAME;
    spec.length_max    = 1518;
    spec.tag           = -1;
    spec.gap           = 0;
    spec.proc_lead     = 0;
    spec.expect_reason = -1;
    return spec;
  endfunction

  function cht_tb_frame make_frame(frame_spec_t spec);
    cht_tb_frame frame;
    int          index;
    index = lib.pick(spec.length_min, spec.length_max, spec.tag);
    if (index < 0)
      fail($sformatf(
           "no library frame of %0d to %0d bytes with tag %0d",
           spec.length_min,
           spec.length_max,
           spec.tag
           ));
    frame           = new();
    frame.lib_index = index;
    lib.copy(index, frame.data);
    frame.desc              = '0;
    frame.desc.stream_valid = spec.stream_valid;
    frame.desc.stream       = stream_t'(spec.stream);
    frame.desc.ingress_port = port_t'(spec.ingress);
    frame.desc.egress_port  = port_t'(spec.egress);
    frame.desc.pcp          = pcp_t'(spec.pcp >= 0 ? spec.pcp : lib.pcp[index]);
    frame.desc.length       = len_t'(lib.length[index]);
    frame.desc.tag_present  = lib.tag_present[index];
    frame.desc.tag_delay    = lib.tag_delay[index];
    frame.gap               = spec.gap;
    frame.proc_lead         = spec.proc_lead;
    frame.rx_age            = $urandom_range(200, 20);
    frame.expect_reason     = spec.expect_reason;
    return frame;
  endfunction

  function void queue_frame(cht_tb_frame frame);
    send_queue.push_back(frame);
  endfunction

  // Cuts or extends a library frame to an exact length with a good FCS. The
  // header and any delay tag stay in place, added bytes are random.
  function void resize_frame(cht_tb_frame frame, int unsigned length);
    int unsigned body = frame.data.size() - FCS_BYTES;
    repeat (FCS_BYTES) frame.data.pop_back();
    while (body > length - FCS_BYTES) begin
      frame.data.pop_back();
      body--;
    end
    while (body < length - FCS_BYTES) begin
      frame.data.push_back(8'($urandom));
      body++;
    end
    repeat (FCS_BYTES) frame.data.push_back(8'h00);
    cht_tb_set_fcs(frame.data, 1);
    frame.desc.length = len_t'(length);
  endfunction

  // A length error moves the descriptor length away from the stored frame
  // while keeping it legal for the filter
  function int length_offset(cht_tb_frame frame);
    if (frame.data.size() >= MIN_FRAME + 8 && $urandom_range(1)) return -8;
    return 8;
  endfunction

  function int unsigned allocate_handle();
    for (int tries = 0; tries < 65536; tries++) begin
      int unsigned handle = next_handle;
      next_handle = (next_handle + 1) & 16'hFFFF;
      if (!live.exists(handle)) return handle;
    end
    fail("no free frame handle");
    return 0;
  endfunction

  // ===========================================================================
  // Descriptor, read-request and discard handling
  // ===========================================================================

  function void on_descriptor_accepted();
    cht_tb_frame frame = presenting;
    check(frame != null && vif.desc == frame.desc,
          "accepted descriptor differs from the one driven");
    frame.state        = FRAME_ACCEPTED;
    frame.accept_cycle = cycle;
    frame.accept_time  = vif.local_time;
    accepted_count++;
    sb.descriptor(vif.desc, cycle, vif.local_time);
    frame.route_known = sb.route(vif.desc.handle, frame.route_shaped, frame.route_latency_class);
    presenting = null;
  endfunction

  function void on_read_request();
    cht_tb_frame frame;
    int unsigned handle = vif.rdreq.handle;
    check(live.exists(handle), $sformatf("read request for unknown handle 0x%04h", handle));
    frame = live[handle];
    check(frame.state == FRAME_ACCEPTED, $sformatf(
          "read request for handle 0x%04h in state %s", handle, frame.state.name()));
    check(vif.rdreq.port == frame.desc.egress_port, $sformatf(
          "read request for handle 0x%04h on port %0d, descriptor egress %0d",
          handle,
          vif.rdreq.port,
          frame.desc.egress_port
          ));
    check(vif.rdreq.length == frame.desc.length, $sformatf(
          "read request for handle 0x%04h length %0d, descriptor %0d",
          handle,
          vif.rdreq.length,
          frame.desc.length
          ));
    if (frame.expect_reason > 0)
      fail($sformatf(
           "handle 0x%04h was read, expected discard reason %0d", handle, frame.expect_reason));
    frame.state       = FRAME_READ;
    frame.read_cycle  = cycle;
    frame.read_time   = vif.local_time;
    frame.edit_mode   = edit_mode[vif.rdreq.port];
    frame.eligibility = sb.eligibility(handle);
    read_count++;
    sb.read_request(vif.rdreq, cycle, vif.local_time);
    if (!frame.route_known)
      frame.route_known = sb.route(handle, frame.route_shaped, frame.route_latency_class);
    sb.frame_data(vif.rdreq.port, handle, frame.data, frame.read_error);
    frame.channel = vif.rdreq.channel;
    if (!preempt_written)
      check(frame.channel == 0, $sformatf(
            "read request for handle 0x%04h on the preemptable channel, no class is preemptable",
            handle));
    read_order[vif.rdreq.port][frame.channel].push_back(frame);
    pbuf.request(frame, vif.rdreq.port, frame.channel, cycle);
  endfunction

  function void on_discard();
    cht_tb_frame frame;
    int unsigned handle = vif.discard.handle;
    check(live.exists(handle), $sformatf("discard of unknown handle 0x%04h", handle));
    frame = live[handle];
    check(frame.state == FRAME_ACCEPTED, $sformatf(
          "discard of handle 0x%04h in state %s", handle, frame.state.name()));
    check(
        vif.discard.stream_valid == frame.desc.stream_valid &&
          (!frame.desc.stream_valid || vif.discard.stream == frame.desc.stream),
        $sformatf("discard of handle 0x%04h carries the wrong stream", handle));
    check(vif.discard.reason != DROP_NONE && 32'(vif.discard.reason) < NUM_DROP_REASONS, $sformatf(
          "discard of handle 0x%04h with reason %0d", handle, vif.discard.reason));
    if (frame.expect_reason >= 0)
      check(32'(vif.discard.reason) == frame.expect_reason, $sformatf(
            "handle 0x%04h discarded with reason %s, expected %0d",
            handle,
            vif.discard.reason.name(),
            frame.expect_reason
            ));
    frame.state      = FRAME_DISCARDED;
    frame.reason     = vif.discard.reason;
    frame.done_cycle = cycle;
    discarded_count++;
    reason_count[vif.discard.reason]++;
    sb.discard(vif.discard, cycle);
    live.delete(handle);
  endfunction

  // ===========================================================================
  // Egress frame check
  // ===========================================================================
  // Every byte is compared except the delay tag fields, which are checked
  // against the frame's own times. The FCS is checked through zlib.

  // Gate check at the MAC, synchronized time of each frame's first beat
  longint unsigned mac_first_sync[MAX_PORTS][CHANNELS];
  longint          mac_first_shift[MAX_PORTS][CHANNELS];
  longint unsigned gate_checked;
  longint unsigned gate_exempt;

  // With gate_defer set, a frame outside its window is counted and the
  // test fails on the count at its end, after printing its figures
  bit              gate_defer;
  longint unsigned gate_faults;
  string           gate_fault_first;

  longint unsigned fcs_events[MAX_PORTS];
  longint unsigned read_events[MAX_PORTS];
  longint unsigned length_events[MAX_PORTS];

  function void expected_frame(cht_tb_frame frame, ref byte unsigned wanted[$],
                               output int tag_first, output int tag_last);
    int unsigned received = frame.data.size();
    int unsigned stored = frame.desc.length < MIN_FRAME ? MIN_FRAME : frame.desc.length;
    int unsigned out_length;
    byte unsigned body[$];

    wanted.delete();
    tag_first = -1;
    tag_last  = -1;
    if (frame.edit_mode != EDIT_INSERT && frame.edit_mode != EDIT_STRIP) begin
      foreach (frame.data[i]) wanted.push_back(frame.data[i]);
      return;
    end

    for (int i = 0; i + FCS_BYTES < received; i++) body.push_back(frame.data[i]);
    if (frame.edit_mode == EDIT_INSERT) begin
      if (frame.desc.tag_present) begin
        out_length = stored;
        for (int i = 0; i < TAG_BYTES; i++)
        if (TAG_OFFSET + i >= body.size()) body.push_back(8'h00);
        tag_first = TAG_OFFSET + 2;
      end else begin
        out_length = stored + TAG_BYTES;
        while (body.size() < TAG_OFFSET) body.push_back(8'h00);
        for (int i = 0; i < TAG_BYTES; i++) body.insert(TAG_OFFSET, 8'h00);
        tag_first = TAG_OFFSET;
      end
      tag_last = TAG_OFFSET + TAG_BYTES - 1;
    end else if (frame.desc.tag_present) begin
      out_length = stored - TAG_BYTES < MIN_FRAME ? MIN_FRAME : stored - TAG_BYTES;
      for (int i = 0; i < TAG_BYTES && TAG_OFFSET < body.size(); i++) body.delete(TAG_OFFSET);
    end else begin
      out_length = stored;
    end

    // Cut or pad to the output length, FCS placeholder last
    while (body.size() > out_length - FCS_BYTES) body.pop_back();
    while (body.size() < out_length - FCS_BYTES) body.push_back(8'h00);
    foreach (body[i]) wanted.push_back(body[i]);
    for (int i = 0; i < FCS_BYTES; i++) wanted.push_back(8'h00);
  endfunction

  function void check_tag(cht_tb_frame frame, int unsigned port, byte unsigned bytes[$],
                          int tag_first, output int unsigned ethertype_expected,
                          output bit [7:0] flags_expected, output bit [31:0] delay_low,
                          output bit [31:0] delay_high);
    bit          [ 7:0] flags;
    bit          [31:0] delay;
    bit          [31:0] span_low;
    bit          [31:0] span_high;
    bit                 shaped;
    int unsigned        latency_class;

    if (tag_first == TAG_OFFSET) ethertype_expected = tag_ethertype;
    else ethertype_expected = {frame.data[TAG_OFFSET], frame.data[TAG_OFFSET+1]};
    if (tag_first == TAG_OFFSET)
      check({bytes[TAG_OFFSET], bytes[TAG_OFFSET+1]} == 16'(tag_ethertype), $sformatf(
            "port %0d handle 0x%04h: tag EtherType %02h%02h",
            port,
            frame.handle,
            bytes[TAG_OFFSET],
            bytes[TAG_OFFSET+1]
            ));
    else
      check(
          bytes[TAG_OFFSET] == frame.data[TAG_OFFSET] &&
            bytes[TAG_OFFSET+1] == frame.data[TAG_OFFSET+1],
          $sformatf("port %0d handle 0x%04h: tag EtherType not kept", port, frame.handle));

    // Flags from the route of the bank the descriptor took, because a swap
    // can change a stream's route while its frames wait. The marked bit is
    // the meter's verdict, which the model checks.
    if (frame.route_known) begin
      shaped        = frame.route_shaped;
      latency_class = frame.route_latency_class;
    end else begin
      shaped        = frame.desc.stream_valid && stream_is_shaped(frame.desc.stream);
      latency_class = shaped ? stream_latency_class(frame.desc.stream) : 0;
    end
    flags_expected = {1'b0, shaped, 4'b0000, 2'(latency_class)};
    flags = bytes[TAG_OFFSET+2];
    check(flags[6:0] == {shaped, 4'b0000, 2'(latency_class)} && bytes[TAG_OFFSET+3] == 0, $sformatf(
          "port %0d handle 0x%04h: tag flags %02h reserved %02h, expected shaped %0d class %0d",
          port,
          frame.handle,
          flags,
          bytes[TAG_OFFSET+3],
          shaped,
          latency_class
          ));

    // Shaped frames start the delay at t1 = their eligibility time from the
    // model, unshaped ones at their admission, which lies between acceptance
    // and the read request
    delay = {bytes[TAG_OFFSET+4], bytes[TAG_OFFSET+5], bytes[TAG_OFFSET+6], bytes[TAG_OFFSET+7]};
    if (shaped) begin
      frame.tag_seen = delay != 32'hFFFF_FFFF;
      frame.tag_t1   = frame.t2 - delay;
      span_low       = frame.t2 - frame.eligibility;
      span_high      = span_low;
    end else begin
      span_low  = frame.t2 - frame.read_time;
      span_high = frame.t2 - frame.accept_time;
    end
    if (span_low[31]) span_low = 32'hFFFF_FFFF;
    if (span_high[31]) span_high = 32'hFFFF_FFFF;
    delay_low  = span_low;
    delay_high = span_high;
    check(delay >= span_low && delay <= span_high, $sformatf(
          "port %0d handle 0x%04h: tag delay %0d, expected %0d to %0d",
          port,
          frame.handle,
          delay,
          span_low,
          span_high
          ));
  endfunction

  function void on_mac_frame(int unsigned port, int unsigned channel);
    cht_tb_frame  frame;
    byte unsigned wanted         [$];
    byte unsigned got            [$];
    int           tag_first;
    int           tag_last;
    bit           fcs_error;
    bit           length_error;
    bit           edited;
    bit           abort_expected;
    int unsigned  size;
    int unsigned  ethertype_expected;
    bit    [ 7:0] flags_expected;
    bit    [31:0] delay_low;
    bit    [31:0] delay_high;

    check(read_order[port][channel].size() != 0, $sformatf(
          "port %0d channel %0d sent a frame without a read request", port, channel));
    frame = read_order[port][channel].pop_front();
    check(frame.state == FRAME_SENT, $sformatf(
          "port %0d channel %0d sent handle 0x%04h before the packet buffer finished it", port,
          channel, frame.handle));
    got = mac.bytes[port][channel];
    frame.t2 = mac.t2[port][channel];
    frame.t2_cycle = mac.t2_cycle[port][channel];
    frame.on_wire = mac.record[port][channel];
    frame.on_wire.handle = frame.handle;
    sb.mac_frame(port, channel, got, mac.abort[port][channel],
                 mac.t2[port][channel], mac.t2_cycle[port][channel], cycle);
    gate_frame(port, frame);

    // The mode is fixed at selection, which the testbench cannot see, so the
    // frame is checked in the mode that the model placed it in
    begin
      int mode = cht_dpi_frame_mode(sb.model, port);
      if (mode >= 0) frame.edit_mode = mode;
    end

    // Errors as the editor must see them
    fcs_error      = !cht_tb_fcs_good(frame.data);
    length_error   = frame.data.size() != frame.desc.length;
    edited         = frame.edit_mode == EDIT_INSERT || frame.edit_mode == EDIT_STRIP;
    abort_expected = !edited && (frame.read_error || length_error);
    if (fcs_error) fcs_events[port]++;
    if (frame.read_error) read_events[port]++;
    if (length_error) length_events[port]++;

    check(mac.abort[port][channel] == abort_expected, $sformatf(
          "port %0d handle 0x%04h mode %0d: abort %0d, expected %0d",
          port,
          frame.handle,
          frame.edit_mode,
          mac.abort[port][channel],
          abort_expected
          ));

    expected_frame(frame, wanted, tag_first, tag_last);
    size = got.size();
    check(size == wanted.size(), $sformatf(
          "port %0d handle 0x%04h mode %0d tag %0d: %0d bytes, expected %0d",
          port,
          frame.handle,
          frame.edit_mode,
          frame.desc.tag_present,
          size,
          wanted.size()
          ));
    for (int i = 0; i < (edited ? size - FCS_BYTES : size); i++) begin
      if (i >= tag_first && i <= tag_last) continue;
      if (got[i] != wanted[i])
        fail($sformatf(
             "port %0d handle 0x%04h mode %0d: byte %0d is %02h, expected %02h",
             port,
             frame.handle,
             frame.edit_mode,
             i,
             got[i],
             wanted[i]
             ));
    end
    tb_checks++;
    if (tag_first >= 0)
      check_tag(frame, port, got, tag_first, ethertype_expected, flags_expected, delay_low,
                delay_high);

    // New FCS through zlib, inverted for a frame in error
    if (edited)
      check(cht_tb_fcs_good(got) == !(fcs_error || frame.read_error || length_error), $sformatf(
            "port %0d handle 0x%04h mode %0d: FCS %s (fcs %0d read %0d length %0d)",
            port,
            frame.handle,
            frame.edit_mode,
            cht_tb_fcs_good(got) ? "good" : "bad",
            fcs_error,
            frame.read_error,
            length_error
            ));

    // The marked bit is the meter's verdict, which only the model predicts
    // in its match of the whole frame, so the capture masks it
    mac.capture(unit, port, channel,
                edited ? !(fcs_error || frame.read_error || length_error) : !fcs_error,
                tag_first >= 0, ethertype_expected, flags_expected, 8'h7F, delay_low, delay_high);

    frame.state      = FRAME_DELIVERED;
    frame.done_cycle = cycle;
    delivered_count++;
    if (keep_wire_records) wire_log.push_back(frame.on_wire);
    if (keep_delivered) begin
      frame.sent = got;
      delivered_log.push_back(frame);
    end
    live.delete(frame.handle);
  endfunction

  // ===========================================================================
  // Channels
  // ===========================================================================

  // Set by the first table write of a preemptable class or a gate list entry
  // with its hold bit, in either bank. Until then the preemptable streams
  // must stay idle and hold_request low (interface specification, section 13).
  bit          preempt_written;
  bit          hold_written;
  int unsigned table_select;
  int unsigned table_index;
  int unsigned table_word0;

  function void note_table_write(int unsigned address, int unsigned data);
    if (address == cht_tb_reg("TBL_SELECT", 0)) table_select = data;
    else if (address == cht_tb_reg("TBL_INDEX", 0)) table_index = data;
    else if (address == cht_tb_reg("TBL_DATA", 0)) table_word0 = data;
    else if (address == cht_tb_reg("TBL_COMMAND", 0) && data == cht_tb_const("TBL_COMMAND_WRITE"))
    begin
      if (table_select == TBL_SHAPER && table_word0[2]) preempt_written = 1;
      if (table_select == TBL_GATE && table_index % 32 < 16 && table_word0[8]) hold_written = 1;
    end
  endfunction

  function void check_channels();
    if (!preempt_written)
      check(vif.m_axis_pre_tvalid === '0, $sformatf(
            "m_axis_pre_tvalid 0x%0h, no class is preemptable", vif.m_axis_pre_tvalid));
    if (!hold_written)
      check(vif.hold_request === '0, $sformatf(
            "hold_request 0x%0h, no gate list entry has its hold bit", vif.hold_request));
  endfunction

  // End of test. Levels of hold_request that the model never judged would
  // leave the hold bits written unchecked.
  function void channel_final();
    longint unsigned preemptable_frames = 0;
    longint unsigned pauses = 0;
    for (int p = 0; p < P; p++) begin
      preemptable_frames += mac.frames[p][1];
      pauses += mac.pauses[p];
    end
    if (preempt_written || hold_written)
      $display("channels: %0d preemptable frames at the MACs, %0d pauses", preemptable_frames,
               pauses);
    if (hold_written)
      check(cht_dpi_hold_count(sb.model, 0) != 0,
            "hold bits were written, but no hold_request level was judged");
  endfunction

  // +hold_trace prints every change of the levels with its time
  int unsigned hold_before;

  function int unsigned hold_levels();
    int unsigned levels = 0;
    for (int p = 0; p < P; p++) levels[p] = vif.hold_request[p] === 1'b1;
    if (levels != hold_before && $test$plusargs("hold_trace"))
      $display("hold_request 0x%04h in cycle %0d, synchronized time %0d ns", levels, cycle,
               vif.sync_time);
    hold_before = levels;
    return levels;
  endfunction

  function bit input_taken(int unsigned port, int unsigned channel);
    if (channel == 0) return vif.s_axis_tvalid[port] && vif.s_axis_tready[port];
    return vif.s_axis_pre_tvalid[port] && vif.s_axis_pre_tready[port];
  endfunction

  function bit output_valid(int unsigned port, int unsigned channel);
    return channel == 0 ? vif.m_axis_tvalid[port] === 1'b1 : vif.m_axis_pre_tvalid[port] === 1'b1;
  endfunction

  function bit output_taken(int unsigned port, int unsigned channel);
    if (channel == 0) return vif.m_axis_tvalid[port] && vif.m_axis_tready[port];
    return vif.m_axis_pre_tvalid[port] && vif.m_axis_pre_tready[port];
  endfunction

  // Output length of the next frame of a channel, for the merge sublayer
  function int unsigned next_output_length(int unsigned port, int unsigned channel);
    byte unsigned wanted[$];
    int           tag_first;
    int           tag_last;
    if (read_order[port][channel].size() == 0) return 0;
    expected_frame(read_order[port][channel][0], wanted, tag_first, tag_last);
    return wanted.size();
  endfunction

  function void mac_beat(int unsigned port, int unsigned channel);
    bit closed;
    if (!mac.open[port][channel]) begin
      mac_first_sync[port][channel]  = vif.sync_time;
      mac_first_shift[port][channel] = vif.sync_shift;
      if (channel == 1) mac.pre_length[port] = next_output_length(port, channel);
    end
    if (channel == 0)
      closed = mac.beat(port, 0, vif.m_axis_tdata[port], vif.m_axis_tkeep[port],
                        vif.m_axis_tlast[port], vif.m_axis_tuser[port], vif.local_time);
    else
      closed = mac.beat(port, 1, vif.m_axis_pre_tdata[port], vif.m_axis_pre_tkeep[port],
                        vif.m_axis_pre_tlast[port], vif.m_axis_pre_tuser[port], vif.local_time);
    if (mac.protocol_error) fail(mac.protocol_message);
    if (closed) on_mac_frame(port, channel);
  endfunction

  // Every frame against the gate schedule of its port, as the model sees it.
  // Both ends are placed in one synchronized time, that of frame_shift, so a
  // step made while the frame is in flight does not stretch or shrink it.
  function void gate_frame(int unsigned port, cht_tb_frame frame);
    longint          shift = frame_shift(port, frame);
    longint unsigned first = mac_first_sync[port][frame.channel] -
        longint'(mac_first_shift[port][frame.channel] - shift);
    longint unsigned last = vif.sync_time - longint'(vif.sync_shift - shift);
    int verdict = cht_dpi_gate_frame_channel(sb.model, port, frame.channel, first, last);
    if (verdict < 0) gate_exempt++;
    else gate_checked++;
    if (verdict > 0 && gate_defer) begin
      if (gate_faults++ == 0) gate_fault_first = cht_dpi_gate_text();
    end else check(verdict <= 0, $sformatf("gate: %s", cht_dpi_gate_text()));
    frame_on_wire(port, frame, first, last);
  endfunction

  // Sum of the steps of synchronized time in which a frame is judged, that
  // of its first beat unless a test knows when the frame was selected
  virtual function longint frame_shift(int unsigned port, cht_tb_frame frame);
    return mac_first_shift[port][frame.channel];
  endfunction

  // Each frame at the MAC with its first and last beat in that time
  virtual function void frame_on_wire(int unsigned port, cht_tb_frame frame,
                                      longint unsigned first, longint unsigned last);
  endfunction

  // ===========================================================================
  // Release probe
  // ===========================================================================
  // The latency runs from the first cycle in which local time has reached the
  // key to the cycle in which the append is accepted, which is one cycle
  // before tq_nonempty rises (transmission queues, append).

  function int unsigned release_tq(cht_release_t entry);
    int unsigned egress = 32'(entry.sq) / (4 * P);
    return egress * 8 + 32'(entry.head.traffic_class);
  endfunction

  function void on_release();
    cht_release_t    entry = vif.release_entry;
    int unsigned     tq = release_tq(entry);
    int unsigned     late = vif.local_time - entry.head.key;
    longint unsigned eligible;

    check(time_reached(vif.local_time, entry.head.key), $sformatf(
          "shaper queue %0d released key 0x%08h at local time 0x%08h",
          entry.sq,
          entry.head.key,
          vif.local_time
          ));
    release_count++;
    sb.release_seen(entry.sq, entry.head.key, vif.local_time);

    if (measure_entry) begin
      eligible = cycle - late;
      release_samples++;
      if (int'(late) > release_worst) release_worst = late;
      if (tq_count[tq] == 0 && tq_last_busy[tq] < eligible && !entry_wait[tq]) begin
        entry_wait[tq]     = 1;
        entry_eligible[tq] = eligible;
      end
    end
    tq_count[tq]++;
  endfunction

  function void on_dequeue();
    int unsigned tq = 32'(vif.dequeue.port) * 8 + 32'(vif.dequeue.traffic_class);
    // Unshaped classes are not counted, so only shaped queues are tracked
    if (tq_count[tq] > 0) tq_count[tq]--;
  endfunction

  function void track_entries();
    for (int tq = 0; tq < num_tq; tq++) begin
      if (tq_count[tq] > 0) tq_last_busy[tq] = cycle;
      if (entry_wait[tq] && vif.tq_nonempty[tq]) begin
        int latency = int'(cycle - 1 - entry_eligible[tq]);
        entry_wait[tq] = 0;
        entry_samples++;
        if (latency > entry_worst) entry_worst = latency;
        entry_histogram[latency<15?latency : 15]++;
        if (latency > 6) entry_late++;
      end
    end
  endfunction

  // ===========================================================================
  // Core clock
  // ===========================================================================

  int unsigned reset_cycles;

  function void check_quiet(string when);
    string active = "";
    if (vif.desc_ready !== 1'b0) active = {active, " desc_ready"};
    if (vif.rdreq_valid !== 1'b0) active = {active, " rdreq_valid"};
    if (vif.discard_valid !== 1'b0) active = {active, " discard_valid"};
    if (vif.s_axis_tready !== '0) active = {active, " s_axis_tready"};
    if (vif.m_axis_tvalid !== '0) active = {active, " m_axis_tvalid"};
    if (vif.s_axis_pre_tready !== '0) active = {active, " s_axis_pre_tready"};
    if (vif.m_axis_pre_tvalid !== '0) active = {active, " m_axis_pre_tvalid"};
    if (vif.hold_request !== '0) active = {active, " hold_request"};
    check(active == "", $sformatf("%s not low %s", active, when));
  endfunction

  // Keys must not decrease along a shaper queue (calendar rules), and the key
  // of a shaped frame is its t5 in this release. A lead that would break the
  // order is raised to the queue's last key.
  time_t last_key[int unsigned];

  function time_t shaper_key(cht_desc_t d, time_t proc_time);
    int unsigned queue;
    if (!d.stream_valid || !stream_is_shaped(d.stream)) return proc_time;
    queue = (32'(d.egress_port) * P + 32'(d.ingress_port)) * 4 + stream_latency_class(d.stream);
    if (last_key.exists(queue) && time_before(proc_time, last_key[queue]))
      proc_time = last_key[queue];
    last_key[queue] = proc_time;
    return proc_time;
  endfunction

  // Drive values of the next cycle, which the harness assigns right after
  // on_clock with nonblocking assignments (CHT_TB_APPLY_DRIVES). A
  // nonblocking assignment made in a class method costs Verilator a forked
  // process and an extra pass of its scheduler, one made in a module neither.
  bit                                    drive_update;
  logic                                  drive_desc_valid;
  bit                                    drive_desc_update;
  cht_desc_t                             drive_desc;
  logic                                  drive_rdreq_ready;
  logic                                  drive_discard_ready;
  logic [MAX_PORTS-1:0]                  drive_tvalid;
  logic [MAX_PORTS-1:0][AXIS_DATA_W-1:0] drive_tdata;
  logic [MAX_PORTS-1:0][AXIS_KEEP_W-1:0] drive_tkeep;
  logic [MAX_PORTS-1:0]                  drive_tlast;
  logic [MAX_PORTS-1:0]                  drive_tuser;
  logic [MAX_PORTS-1:0]                  drive_tready;
  logic [MAX_PORTS-1:0]                  drive_pre_tvalid;
  logic [MAX_PORTS-1:0][AXIS_DATA_W-1:0] drive_pre_tdata;
  logic [MAX_PORTS-1:0][AXIS_KEEP_W-1:0] drive_pre_tkeep;
  logic [MAX_PORTS-1:0]                  drive_pre_tlast;
  logic [MAX_PORTS-1:0]                  drive_pre_tuser;
  logic [MAX_PORTS-1:0]                  drive_pre_tready;

  // Called at every rising clk edge. Port values are those of the ending
  // cycle. Ports above P keep their values.
  function void drive_ports();
    drive_tvalid = vif.s_axis_tvalid;
    drive_tdata  = vif.s_axis_tdata;
    drive_tkeep  = vif.s_axis_tkeep;
    drive_tlast  = vif.s_axis_tlast;
    drive_tuser  = vif.s_axis_tuser;
    drive_tready = vif.m_axis_tready;
    drive_pre_tvalid = vif.s_axis_pre_tvalid;
    drive_pre_tdata  = vif.s_axis_pre_tdata;
    drive_pre_tkeep  = vif.s_axis_pre_tkeep;
    drive_pre_tlast  = vif.s_axis_pre_tlast;
    drive_pre_tuser  = vif.s_axis_pre_tuser;
    drive_pre_tready = vif.m_axis_pre_tready;
    for (int p = 0; p < P; p++) begin
      drive_tvalid[p]     = pbuf.tvalid[p][0];
      drive_tdata[p]      = pbuf.tdata[p][0];
      drive_tkeep[p]      = pbuf.tkeep[p][0];
      drive_tlast[p]      = pbuf.tlast[p][0];
      drive_tuser[p]      = pbuf.tuser[p][0];
      drive_tready[p]     = mac.tready[p][0];
      drive_pre_tvalid[p] = pbuf.tvalid[p][1];
      drive_pre_tdata[p]  = pbuf.tdata[p][1];
      drive_pre_tkeep[p]  = pbuf.tkeep[p][1];
      drive_pre_tlast[p]  = pbuf.tlast[p][1];
      drive_pre_tuser[p]  = pbuf.tuser[p][1];
      drive_pre_tready[p] = mac.tready[p][1];
    end
  endfunction

  function void on_clock();
    drive_update = 0;
    cycle++;
    if (watchdog_cycles != 0 && cycle > watchdog_cycles)
      fail($sformatf("cycle watchdog: %0d cycles", watchdog_cycles));

    if (vif.rst_n === 1'b1) begin
      // Nothing moves before initialization ends
      reset_cycles = 0;
      if (vif.init_done !== 1'b1) check_quiet("before initialization ends");

      // Handshakes of the ending cycle
      if (vif.desc_valid && vif.desc_ready) on_descriptor_accepted();
      if (vif.rdreq_valid && vif.rdreq_ready) on_read_request();
      if (vif.discard_valid && vif.discard_ready) on_discard();
      if (vif.release_valid && vif.release_ready) on_release();
      if (vif.dequeue_valid && vif.dequeue_ready) on_dequeue();
      priority_step();
      if (measure_entry) track_entries();
      mac.cycle      = cycle;
      mac.sync_time  = vif.sync_time;
      mac.sync_shift = vif.sync_shift;
      sb.clock(cycle, vif.sync_time, vif.sync_time_valid, hold_levels());
      check_channels();
      for (int p = 0; p < P; p++) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          if (input_taken(p, ch)) begin
            cht_tb_frame frame = pbuf.beat_taken(p, ch);
            if (frame != null) frame.state = FRAME_SENT;
          end
          if (output_taken(p, ch)) mac_beat(p, ch);
          mac.valid[p][ch] = output_valid(p, ch) && !output_taken(p, ch);
        end
        mac.hold[p] = vif.hold_request[p] === 1'b1;
      end

      // Next descriptor
      if (presenting == null && driver_enable && send_queue.size() != 0) begin
        if (gap_count < send_queue[0].gap) begin
          gap_count++;
        end else if (cycle >= send_queue[0].not_before) begin
          presenting = send_queue.pop_front();
          gap_count = 0;
          presenting.handle = allocate_handle();
          presenting.desc.handle = handle_t'(presenting.handle);
          presenting.desc.proc_time = shaper_key(
              presenting.desc,
              presenting.fixed_times ? presenting.fixed_proc_time :
                                       vif.local_time + presenting.proc_lead
          );
          presenting.desc.rx_time = presenting.fixed_times ? presenting.fixed_rx_time :
                                                             presenting.desc.proc_time - presenting.rx_age;
          if (presenting.length_error)
            presenting.desc.length = len_t'(presenting.data.size() + length_offset(presenting));
          live[presenting.handle] = presenting;
        end
      end
      drive_desc_valid  = presenting != null;
      drive_desc_update = presenting != null;
      if (presenting != null) drive_desc = presenting.desc;

      // Models
      pbuf.step(cycle);
      mac.step();
      drive_rdreq_ready   = pbuf.rdreq_ready;
      drive_discard_ready = pbuf.discard_ready;
      drive_ports();
      drive_update = 1;
    end else begin
      // The first edge in reset may still see values from before it
      reset_cycles++;
      if (reset_cycles > 1) check_quiet("during core reset");
    end
  endfunction

  // ===========================================================================
  // Core reset
  // ===========================================================================
  // The reset edge is placed between clock edges. Every stream the testbench
  // drives drops at once, as ARESETn requires.

  function void reclaim_all();
    int unsigned handles[$];
    foreach (live[handle]) handles.push_back(handle);
    foreach (handles[i]) begin
      cht_tb_frame frame = live[handles[i]];
      if (frame.state != FRAME_QUEUED) reclaimed_count++;
      frame.state = FRAME_RECLAIMED;
      live.delete(handles[i]);
    end
    for (int p = 0; p < MAX_PORTS; p++)
    for (int ch = 0; ch < CHANNELS; ch++) begin
      read_order[p][ch].delete();
      if (p < P && mac.open[p][ch]) aborted_count++;
    end
    presenting = null;
    gap_count  = 0;
    last_key.delete();
    for (int tq = 0; tq < num_tq; tq++) begin
      tq_count[tq]   = 0;
      entry_wait[tq] = 0;
    end
  endfunction

  task core_reset_assert();
    @(negedge vif.clk);
    vif.rst_n         = 1'b0;
    vif.desc_valid    = 1'b0;
    vif.rdreq_ready   = 1'b0;
    vif.discard_ready = 1'b0;
    vif.s_axis_tvalid = '0;
    vif.m_axis_tready = '0;
    vif.s_axis_pre_tvalid = '0;
    vif.m_axis_pre_tready = '0;
    reclaim_all();
    pbuf.reset();
    mac.reset();
    sb.core_reset();
    priority_check.clear_state();
  endtask

  task core_reset_release();
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================

  localparam int APB_WAIT_LIMIT = 4000;

  // Response time without table waits (interface specification, section 3.1)
  localparam int APB_RESPONSE_PCLK = 6;
  localparam int APB_RESPONSE_CLK = 12;

  int unsigned apb_transfers;
  int unsigned apb_slowest_ps;

  // One transfer. With start_now the setup phase is driven at once instead of
  // after the next pclk edge, which places the access phase in the first pclk
  // cycle after an event that the caller has just waited for.
  task apb_transfer(input bit write, input int unsigned address, input int unsigned data,
                    output int unsigned rdata, output bit error, output bit aborted,
                    input bit start_now = 0, input bit table_wait = 0,
                    input logic [3:0] strobe = 4'hF);
    int      waited;
    realtime started;
    if (!start_now) @(posedge vif.pclk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= APB_ADDR_W'(address);
    vif.pwdata  <= write ? data : 32'h0;
    vif.pstrb   <= write ? strobe : 4'h0;
    vif.pprot   <= 3'b000;
    if (write) priority_check.apb_begin(address, data, strobe, cycle);
    aborted = 0;
    error   = 0;
    rdata   = 0;
    @(posedge vif.pclk);
    started = $realtime;
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.pclk);
      if (vif.presetn !== 1'b1) begin
        aborted = 1;
        break;
      end
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited > APB_WAIT_LIMIT)
        fail($sformatf(
             "APB transfer to 0x%04h waits more than %0d pclk cycles", address, APB_WAIT_LIMIT));
    end
    if (!aborted) begin
      error = vif.pslverr;
      rdata = vif.prdata;
      apb_transfers++;
      if (!table_wait) begin
        int unsigned took = int'($realtime - started);
        if (took > apb_slowest_ps) apb_slowest_ps = took;
        check(took <= APB_RESPONSE_PCLK * PCLK_PS + APB_RESPONSE_CLK * CLK_PS, $sformatf(
              "APB transfer to 0x%04h took %0d ps, limit is %0d pclk + %0d clk cycles", address,
              took, APB_RESPONSE_PCLK, APB_RESPONSE_CLK));
      end
      if (write && !error) begin
        note_table_write(address, data);
        sb.apb_write(address, data);
      end
    end
    if (write) priority_check.apb_end(address, error, aborted, cycle);
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task apb_write(string name, int unsigned index, int unsigned data, input bit expect_error = 0);
    int unsigned address = cht_tb_reg(name, index);
    int unsigned rdata;
    bit          error;
    bit          aborted;
    if (address == 32'hFFFF_FFFF) fail($sformatf("register %s not in the header", name));
    apb_transfer(
        1, address, data, rdata, error, aborted, 0,
        name == "TBL_DATA" || name == "TBL_COMMAND" || name == "TBL_SELECT" || name == "TBL_INDEX");
    check(!aborted, $sformatf("APB write of %s aborted", name));
    check(error == expect_error, $sformatf(
          "APB write of %s[%0d] = 0x%08h: PSLVERR %0d", name, index, data, error));
  endtask

  task apb_read(string name, int unsigned index, output int unsigned data,
                input bit expect_error = 0);
    int unsigned address = cht_tb_reg(name, index);
    bit          error;
    bit          aborted;
    if (address == 32'hFFFF_FFFF) fail($sformatf("register %s not in the header", name));
    apb_transfer(0, address, 0, data, error, aborted, 0, name == "TBL_DATA");
    check(!aborted, $sformatf("APB read of %s aborted", name));
    check(error == expect_error, $sformatf("APB read of %s[%0d]: PSLVERR %0d", name, index, error));
  endtask

  task apb_expect(string name, int unsigned index, int unsigned wanted,
                  input int unsigned mask = 32'hFFFF_FFFF);
    int unsigned data;
    apb_read(name, index, data);
    check((data & mask) == (wanted & mask), $sformatf(
          "%s[%0d] reads 0x%08h, expected 0x%08h", name, index, data, wanted));
  endtask

endclass

// Drives of one environment onto its interface, placed in the harness's
// always block right after the call of on_clock
`define CHT_TB_APPLY_DRIVES(IFC, ENV) \
  if (ENV.drive_update) begin \
    IFC.desc_valid    <= ENV.drive_desc_valid; \
    if (ENV.drive_desc_update) IFC.desc <= ENV.drive_desc; \
    IFC.rdreq_ready   <= ENV.drive_rdreq_ready; \
    IFC.discard_ready <= ENV.drive_discard_ready; \
    IFC.s_axis_tvalid <= ENV.drive_tvalid; \
    IFC.s_axis_tdata  <= ENV.drive_tdata; \
    IFC.s_axis_tkeep  <= ENV.drive_tkeep; \
    IFC.s_axis_tlast  <= ENV.drive_tlast; \
    IFC.s_axis_tuser  <= ENV.drive_tuser; \
    IFC.m_axis_tready <= ENV.drive_tready; \
    IFC.s_axis_pre_tvalid <= ENV.drive_pre_tvalid; \
    IFC.s_axis_pre_tdata  <= ENV.drive_pre_tdata; \
    IFC.s_axis_pre_tkeep  <= ENV.drive_pre_tkeep; \
    IFC.s_axis_pre_tlast  <= ENV.drive_pre_tlast; \
    IFC.s_axis_pre_tuser  <= ENV.drive_pre_tuser; \
    IFC.m_axis_pre_tready <= ENV.drive_pre_tready; \
  end
