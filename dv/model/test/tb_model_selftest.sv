// =============================================================================
// tb_model_selftest.sv : reference model against hand-worked examples
// =============================================================================

module tb_model_selftest;

  import "DPI-C" function chandle cht_dpi_create(int large_build);
  import "DPI-C" function void cht_dpi_destroy(chandle model);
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
  import "DPI-C" function void cht_dpi_swap_open(
    chandle model,
    longint unsigned cycle
  );
  import "DPI-C" function void cht_dpi_swap_close(
    chandle model,
    longint unsigned cycle,
    int applied
  );
  import "DPI-C" function void cht_dpi_final_check(chandle model);
  import "DPI-C" function longint unsigned cht_dpi_errors(chandle model);
  import "DPI-C" function string cht_dpi_next_message(chandle model);
  import "DPI-C" function int unsigned cht_dpi_crc32(
    input byte unsigned bytes[],
    int unsigned length
  );
  import "DPI-C" function int unsigned cht_dpi_edit_frame(
    int unsigned mode,
    int unsigned ethertype,
    int unsigned length,
    bit tag_present,
    bit marked,
    bit shaped,
    int unsigned latency_class,
    int unsigned t1,
    int unsigned t2,
    input byte unsigned in_bytes[],
    int unsigned in_length,
    bit read_error,
    output byte unsigned out_bytes[],
    output int aborted,
    output int errors
  );
  import "DPI-C" function int cht_dpi_filter(
    chandle model,
    bit stream_valid,
    int unsigned stream,
    int unsigned ingress_port,
    int unsigned egress_port,
    int unsigned pcp,
    int unsigned length,
    bit tag_present,
    output int traffic_class,
    output int shaped
  );

  import "DPI-C" function int unsigned cht_dpi_duration(
    int unsigned bytes,
    int unsigned ticks_per_byte
  );
  import "DPI-C" function int unsigned cht_dpi_regulate(
    int unsigned t5,
    int unsigned length,
    bit regulated,
    int unsigned ticks_per_byte,
    int unsigned burst,
    int unsigned residence,
    bit damped,
    bit tag_present,
    int unsigned tag_delay,
    int unsigned link_delay,
    int unsigned t3,
    int unsigned delta,
    inout int unsigned bet,
    inout int unsigned ge,
    output int unsigned eligibility,
    output int late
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

  // Selection, gates and statistics
  import "DPI-C" function real cht_dpi_cbs_credit_after(
    real credit,
    real idle,
    real waiting,
    real sending
  );
  import "DPI-C" function real cht_dpi_port_run(
    input int unsigned kind[],
    input int unsigned idle[],
    input int unsigned quantum[],
    input int unsigned wire_length[],
    int unsigned backlogged,
    real horizon,
    int unsigned traffic_class
  );

  function automatic void port_run(int unsigned kind[8], int unsigned idle[8],
                                   int unsigned quantum[8], int unsigned wire_length[8],
                                   int unsigned backlogged, real horizon, output real bytes[8]);
    for (int c = 0; c < 8; c++)
    bytes[c] = cht_dpi_port_run(kind, idle, quantum, wire_length, backlogged, horizon, c);
  endfunction
  import "DPI-C" function int unsigned cht_dpi_gate_mask_at(
    input int unsigned masks[],
    input longint unsigned intervals[],
    int unsigned count,
    longint unsigned base,
    longint unsigned cycle,
    longint unsigned time_ns,
    output longint unsigned next_change
  );
  import "DPI-C" function int cht_dpi_gate_span_open(
    input int unsigned masks[],
    input longint unsigned intervals[],
    int unsigned count,
    longint unsigned base,
    longint unsigned cycle,
    int unsigned traffic_class,
    longint unsigned first,
    longint unsigned last
  );
  import "DPI-C" function void cht_dpi_select_clock(
    chandle model,
    longint unsigned cycle,
    longint unsigned sync_time
  );
  import "DPI-C" function void cht_dpi_select_mac_frame(
    chandle model,
    int unsigned port,
    int unsigned traffic_class,
    int unsigned length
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
  import "DPI-C" function int unsigned cht_dpi_stats_expect(
    chandle model,
    int unsigned table_id,
    int unsigned index,
    int unsigned word,
    output int known
  );

  // Time base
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
  import "DPI-C" function int cht_dpi_hold_expect(
    chandle model,
    int unsigned port,
    longint unsigned cycle
  );
  import "DPI-C" function longint unsigned cht_dpi_hold_count(
    chandle model,
    int unsigned which
  );
  import "DPI-C" function longint unsigned cht_dpi_channel_count(
    chandle model,
    int unsigned which
  );
  import "DPI-C" function void cht_dpi_core_reset(chandle model);
  import "DPI-C" function int unsigned cht_dpi_swap_total(chandle model);
  import "DPI-C" function int unsigned cht_dpi_start_time(
    int unsigned channel,
    int unsigned s,
    int unsigned lead,
    int unsigned holdover,
    int unsigned g_express,
    int unsigned g_all
  );
  import "DPI-C" function int unsigned cht_dpi_gate_budget(
    int unsigned start,
    int unsigned close,
    int unsigned bytes_per_ns
  );
  import "DPI-C" function longint unsigned cht_dpi_projected_end(
    int unsigned start,
    int unsigned wire_bytes,
    int unsigned ns_per_byte
  );
  import "DPI-C" function longint unsigned cht_dpi_projection_step(
    longint unsigned x,
    int unsigned s_before,
    int unsigned s,
    bit held,
    bit update,
    int unsigned start,
    longint unsigned duration
  );

  // ===========================================================================
  // Register addresses and values
  // ===========================================================================

  localparam int unsigned COMMAND = 32'h0030;
  localparam int unsigned TBL_SELECT = 32'h0080;
  localparam int unsigned TBL_INDEX = 32'h0084;
  localparam int unsigned TBL_DATA0 = 32'h0088;
  localparam int unsigned TBL_DATA1 = 32'h008C;
  localparam int unsigned TBL_COMMAND = 32'h0098;
  localparam int unsigned ALPHA = 32'h2080;
  localparam int unsigned COMMAND_SWAP = 32'h4;
  localparam int unsigned ETHERTYPE = 32'h88B5;

  localparam int unsigned MALFORMED = 1;
  localparam int unsigned STREAM = 2;
  localparam int unsigned PRIORITY = 3;
  localparam int unsigned OVERSIZE = 4;
  localparam int unsigned CLASS_MAP = 5;
  localparam int unsigned SHARE = 9;
  localparam int unsigned BUFFER = 10;

  function automatic int unsigned port_edit_mode(int unsigned port);
    return 32'h1000 + 32 * port;
  endfunction

  function automatic int unsigned port_tc_shaped(int unsigned port);
    return 32'h100C + 32 * port;
  endfunction

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned checks;
  int unsigned failures;
  byte unsigned frame_in[2048];
  byte unsigned frame_out[2048];
  byte unsigned expected[$];

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $display("selftest: FAIL %s", text);
    end
  endfunction

  function automatic void drain(chandle model);
    string text;
    forever begin
      text = cht_dpi_next_message(model);
      if (text.len() == 0) break;
      $display("selftest:   model says: %s", text);
    end
  endfunction

  // Model run that must end without a mismatch
  function automatic void expect_clean(chandle model, string name);
    cht_dpi_final_check(model);
    drain(model);
    check(cht_dpi_errors(model) == 0, $sformatf("%s: model reported mismatches", name));
    cht_dpi_destroy(model);
  endfunction

  // Model run that carries a planted fault, which the model must report
  function automatic void expect_caught(chandle model, string name);
    cht_dpi_final_check(model);
    $display("selftest: %s, planted fault, messages follow", name);
    drain(model);
    check(cht_dpi_errors(model) != 0, $sformatf("%s: planted fault not reported", name));
    cht_dpi_destroy(model);
  endfunction

  function automatic void stream_write(chandle model, int unsigned stream, int unsigned word0,
                                       int unsigned word1);
    cht_dpi_apb_write(model, TBL_SELECT, 0, 0);
    cht_dpi_apb_write(model, TBL_INDEX, stream, 0);
    cht_dpi_apb_write(model, TBL_DATA0, word0, 0);
    cht_dpi_apb_write(model, TBL_DATA1, word1, 0);
    cht_dpi_apb_write(model, TBL_COMMAND, 1, 0);
  endfunction

  // Frame of n bytes with byte i = i + seed and a good FCS
  function automatic void make_frame(int unsigned length, int unsigned seed);
    int unsigned crc;
    for (int unsigned i = 0; i < length - 4; i++) frame_in[i] = byte'(i + seed);
    crc = cht_dpi_crc32(frame_in, length - 4);
    for (int unsigned i = 0; i < 4; i++) frame_in[length-4+i] = byte'(crc >> (8 * i));
  endfunction

  function automatic void append_fcs(ref byte unsigned bytes[$], input bit invert);
    byte unsigned body[2048];
    int unsigned  crc;
    foreach (bytes[i]) body[i] = bytes[i];
    crc = cht_dpi_crc32(body, bytes.size());
    if (invert) crc = ~crc;
    for (int unsigned i = 0; i < 4; i++) bytes.push_back(byte'(crc >> (8 * i)));
  endfunction

  function automatic void compare_frame(int unsigned out_length, string name);
    bit same = out_length == expected.size();
    for (int unsigned i = 0; same && i < out_length; i++) same = frame_out[i] == expected[i];
    check(same, $sformatf(
          "%s: edited frame differs (%0d bytes, expected %0d)", name, out_length, expected.size()));
  endfunction

  // ===========================================================================
  // CRC-32
  // ===========================================================================

  task automatic test_crc();
    byte unsigned text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    check(cht_dpi_crc32(text, 9) == 32'hCBF4_3926, "CRC-32 check value of \"123456789\"");
  endtask

  // ===========================================================================
  // Stream filter (section 4.2) with the reset maps
  // ===========================================================================

  task automatic test_filter();
    chandle model = cht_dpi_create(1);
    int     tc;
    int     shaped;

    // Stream 5: enabled, PCP 6 checked, max SDU 1000, shaped, latency class 0, share 3
    stream_write(model, 5, 32'h0004_0003, 32'h3C1F_4000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);

    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 200, 0, tc, shaped) == 0 && tc == 7 && shaped == 1,
          "shaped stream 5, latency class 0 goes to class 7");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 5, 200, 0, tc, shaped) == PRIORITY,
          "PCP 5 on stream 5");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 1000, 0, tc, shaped) == 0, "length at max SDU");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 1001, 0, tc, shaped) == OVERSIZE,
          "length above max SDU");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 63, 0, tc, shaped) == MALFORMED, "63-byte frame");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 6, 1522, 0, tc, shaped) == 0,
          "1522 bytes at MAX_FRAME");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 6, 1523, 0, tc, shaped) == MALFORMED, "1523 bytes");
    check(cht_dpi_filter(model, 1, 6, 1, 2, 6, 200, 0, tc, shaped) == STREAM,
          "stream 6 never written");
    check(cht_dpi_filter(model, 1, 4095, 1, 2, 6, 200, 0, tc, shaped) == STREAM,
          "stream 4095 disabled");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 63, 1, tc, shaped) == MALFORMED,
          "length is checked before the stream");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 6, 200, 0, tc, shaped) == 0 && tc == 3 && shaped == 0,
          "unshaped PCP 6 goes to class 3");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 0, 200, 0, tc, shaped) == 0 && tc == 0,
          "unshaped PCP 0 goes to class 0");

    // Several failed checks at once, the first in table order wins
    check(cht_dpi_filter(model, 1, 5, 1, 2, 5, 1001, 0, tc, shaped) == PRIORITY,
          "PCP 5 and length 1001 on stream 5");
    check(cht_dpi_filter(model, 1, 6, 1, 2, 5, 1001, 0, tc, shaped) == STREAM,
          "stream 6 disabled, PCP and length beyond any entry");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 5, 1523, 0, tc, shaped) == MALFORMED,
          "1523 bytes, PCP 5 and above max SDU on stream 5");

    // Insert mode counts the tag against MAX_FRAME
    cht_dpi_apb_write(model, port_edit_mode(2), 1, 0);
    check(cht_dpi_filter(model, 0, 0, 1, 2, 0, 1515, 0, tc, shaped) == MALFORMED,
          "insert mode, 1515 bytes without a tag");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 0, 1514, 0, tc, shaped) == 0,
          "insert mode, 1514 bytes without a tag");
    check(cht_dpi_filter(model, 0, 0, 1, 2, 0, 1515, 1, tc, shaped) == 0,
          "insert mode, 1515 bytes with a tag");
    check(cht_dpi_filter(model, 0, 0, 1, 3, 0, 1515, 0, tc, shaped) == 0,
          "port 3 stays transparent");

    // Class 7 no longer takes released frames
    cht_dpi_apb_write(model, port_tc_shaped(2), 32'h70, 0);
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 200, 0, tc, shaped) == CLASS_MAP,
          "shaped frame to a class without tc_shaped");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 6, 1001, 0, tc, shaped) == OVERSIZE,
          "above max SDU and class map, oversize first");
    check(cht_dpi_filter(model, 1, 5, 1, 2, 5, 1001, 0, tc, shaped) == PRIORITY,
          "PCP, max SDU and class map, priority first");
    check(cht_dpi_filter(model, 1, 5, 1, 3, 6, 200, 0, tc, shaped) == 0,
          "other ports keep their map");

    // A write to the shadow bank does not touch the active one
    stream_write(model, 5, 32'h0, 32'h0);
    check(cht_dpi_filter(model, 1, 5, 1, 3, 6, 200, 0, tc, shaped) == 0,
          "shadow-bank write leaves stream 5 enabled");
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
    check(cht_dpi_filter(model, 1, 5, 1, 3, 6, 200, 0, tc, shaped) == STREAM,
          "after the swap stream 5 is disabled");
    cht_dpi_destroy(model);

    model = cht_dpi_create(0);
    check(cht_dpi_filter(model, 0, 0, 8, 2, 0, 200, 0, tc, shaped) == MALFORMED,
          "small build, ingress port 8");
    check(cht_dpi_filter(model, 0, 0, 7, 7, 0, 200, 0, tc, shaped) == 0, "small build, port 7");
    check(cht_dpi_filter(model, 1, 1024, 0, 0, 0, 200, 0, tc, shaped) == STREAM,
          "small build, stream 1024");
    cht_dpi_destroy(model);
  endtask

  // ===========================================================================
  // Egress editor (section 11)
  // ===========================================================================

  task automatic test_editor();
    int unsigned out_length;
    int          aborted;
    int          errors;

    // Insert into a 64-byte frame, shaped, latency class 2, delay 1234 - 1000
    make_frame(64, 0);
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 64, 0, 0, 1, 2, 1000, 1234, frame_in, 64, 0,
                                    frame_out, aborted, errors);
    expected.delete();
    for (int i = 0; i < 12; i++) expected.push_back(byte'(i));
    expected.push_back(8'h88);
    expected.push_back(8'hB5);
    expected.push_back(8'h42);
    expected.push_back(8'h00);
    expected.push_back(8'h00);
    expected.push_back(8'h00);
    expected.push_back(8'h00);
    expected.push_back(8'hEA);
    for (int i = 12; i < 60; i++) expected.push_back(byte'(i));
    append_fcs(expected, 0);
    compare_frame(out_length, "insert, 64 bytes");
    check(out_length == 72 && aborted == 0 && errors == 0, "insert gives 72 bytes, no error");

    // Saturated delays
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 64, 0, 1, 0, 0, 32'h10, 32'h8, frame_in, 64, 0,
                                    frame_out, aborted, errors);
    check(
        {frame_out[16], frame_out[17], frame_out[18], frame_out[19]} == 32'hFFFF_FFFF &&
          frame_out[14] == 8'h80,
        "t1 after t2 saturates, marked flag");
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 64, 0, 0, 0, 0, 0, 32'h8000_0000, frame_in, 64, 0,
                                    frame_out, aborted, errors);
    check({frame_out[16], frame_out[17], frame_out[18], frame_out[19]} == 32'hFFFF_FFFF,
          "delay of 2^31 saturates");
    out_length = cht_dpi_edit_frame(
        1,
        ETHERTYPE,
        64,
        0,
        0,
        0,
        0,
        32'hFFFF_FFF0,
        32'h7FFF_FFEF,
        frame_in,
        64,
        0,
        frame_out,
        aborted,
        errors
    );
    check({frame_out[16], frame_out[17], frame_out[18], frame_out[19]} == 32'h7FFF_FFFF,
          "delay of 2^31 - 1 across the wrap");

    // Update an existing tag: EtherType kept, flags and delay rewritten
    make_frame(72, 0);
    frame_in[12] = 8'h12;
    frame_in[13] = 8'h34;
    frame_in[14] = 8'hFF;
    frame_in[15] = 8'hFF;
    begin
      int unsigned crc = cht_dpi_crc32(frame_in, 68);
      for (int i = 0; i < 4; i++) frame_in[68+i] = byte'(crc >> (8 * i));
    end
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 72, 1, 0, 1, 3, 50, 60, frame_in, 72, 0,
                                    frame_out, aborted, errors);
    expected.delete();
    for (int i = 0; i < 68; i++) expected.push_back(frame_in[i]);
    expected[14] = 8'h43;
    expected[15] = 8'h00;
    expected[16] = 8'h00;
    expected[17] = 8'h00;
    expected[18] = 8'h00;
    expected[19] = 8'h0A;
    append_fcs(expected, 0);
    compare_frame(out_length, "insert mode, tag present");

    // Strip a tag from a 72-byte frame
    out_length = cht_dpi_edit_frame(2, ETHERTYPE, 72, 1, 0, 0, 0, 0, 0, frame_in, 72, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 12; i++) expected.push_back(frame_in[i]);
    for (int i = 20; i < 68; i++) expected.push_back(frame_in[i]);
    append_fcs(expected, 0);
    compare_frame(out_length, "strip, 72 bytes");

    // Strip from a 68-byte frame pads to 64 with zeros
    make_frame(68, 3);
    out_length = cht_dpi_edit_frame(2, ETHERTYPE, 68, 1, 0, 0, 0, 0, 0, frame_in, 68, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 12; i++) expected.push_back(frame_in[i]);
    for (int i = 20; i < 64; i++) expected.push_back(frame_in[i]);
    for (int i = 0; i < 4; i++) expected.push_back(8'h00);
    append_fcs(expected, 0);
    compare_frame(out_length, "strip, 68 bytes padded");

    // Strip without a tag rewrites the FCS only
    make_frame(64, 7);
    out_length = cht_dpi_edit_frame(2, ETHERTYPE, 64, 0, 0, 0, 0, 0, 0, frame_in, 64, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 64; i++) expected.push_back(frame_in[i]);
    compare_frame(out_length, "strip without a tag");

    // Transparent: bad FCS passes, read and length errors abort
    frame_in[63] ^= 8'h01;
    out_length = cht_dpi_edit_frame(0, ETHERTYPE, 64, 0, 0, 0, 0, 0, 0, frame_in, 64, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 64; i++) expected.push_back(frame_in[i]);
    compare_frame(out_length, "transparent, bad FCS");
    check(aborted == 0 && errors == 1, "transparent bad FCS: no abort, FCS error");
    out_length = cht_dpi_edit_frame(0, ETHERTYPE, 64, 0, 0, 0, 0, 0, 0, frame_in, 64, 1, frame_out,
                                    aborted, errors);
    check(aborted == 1 && errors == 3, "transparent read error aborts");
    out_length = cht_dpi_edit_frame(3, ETHERTYPE, 65, 0, 0, 0, 0, 0, 0, frame_in, 64, 0, frame_out,
                                    aborted, errors);
    check(aborted == 1 && errors == 5 && out_length == 64,
          "mode 3 is transparent, length error aborts");

    // Insert with a bad FCS inverts the new one
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 64, 0, 0, 0, 1, 5, 5, frame_in, 64, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 12; i++) expected.push_back(frame_in[i]);
    expected.push_back(8'h88);
    expected.push_back(8'hB5);
    expected.push_back(8'h01);
    for (int i = 0; i < 5; i++) expected.push_back(8'h00);
    for (int i = 12; i < 60; i++) expected.push_back(frame_in[i]);
    append_fcs(expected, 1);
    compare_frame(out_length, "insert, bad FCS inverted");
    check(aborted == 0, "editing modes never abort");

    // A 40-byte frame for a 64-byte job: zero padded, length error
    make_frame(40, 9);
    out_length = cht_dpi_edit_frame(1, ETHERTYPE, 64, 0, 0, 0, 0, 5, 5, frame_in, 40, 0, frame_out,
                                    aborted, errors);
    expected.delete();
    for (int i = 0; i < 12; i++) expected.push_back(frame_in[i]);
    expected.push_back(8'h88);
    expected.push_back(8'hB5);
    for (int i = 0; i < 6; i++) expected.push_back(8'h00);
    for (int i = 12; i < 36; i++) expected.push_back(frame_in[i]);
    while (expected.size() < 68) expected.push_back(8'h00);
    append_fcs(expected, 1);
    compare_frame(out_length, "short frame padded");
    check(errors == 4, "short frame has a length error only");
  endtask

  // ===========================================================================
  // Descriptor fates through the scoreboard model
  // ===========================================================================

  // Descriptor of stream 5 (share 3, shaped, latency class 0) from port 1 to 2
  function automatic chandle share_setup();
    chandle model = cht_dpi_create(1);
    stream_write(model, 5, 32'h0004_0003, 32'h3C1F_4000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
    return model;
  endfunction

  function automatic void read_and_send(chandle model, int unsigned handle, int unsigned port,
                                        longint unsigned cycle, int unsigned now);
    make_frame(100, handle);
    cht_dpi_read_request(model, port, handle, 100, cycle, now);
    cht_dpi_frame_data(model, port, handle, frame_in, 100, 0);
    cht_dpi_mac_frame(model, port, frame_in, 100, 0, now + 20, cycle + 30);
  endfunction

  task automatic test_share();
    chandle model;

    // Five frames held to time 5000: three fit the share, two are refused
    model = share_setup();
    for (int unsigned i = 0; i < 5; i++)
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 16 + i, 0, 0, 100 + 2 * i, 100);
    cht_dpi_discard(model, 19, 1, 5, SHARE, 120);
    cht_dpi_discard(model, 20, 1, 5, SHARE, 122);
    for (int unsigned i = 0; i < 3; i++) read_and_send(model, 16 + i, 2, 6000 + 10 * i, 5100);
    expect_clean(model, "share of 3");

    // The fourth frame admitted
    model = share_setup();
    for (int unsigned i = 0; i < 5; i++)
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 16 + i, 0, 0, 100 + 2 * i, 100);
    cht_dpi_discard(model, 20, 1, 5, SHARE, 122);
    for (int unsigned i = 0; i < 4; i++) read_and_send(model, 16 + i, 2, 6000 + 10 * i, 5100);
    expect_caught(model, "fourth frame above a share of 3 admitted");

    // Wrong reason
    model = share_setup();
    for (int unsigned i = 0; i < 4; i++)
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 16 + i, 0, 0, 100 + 2 * i, 100);
    cht_dpi_discard(model, 19, 1, 5, BUFFER, 120);
    for (int unsigned i = 0; i < 3; i++) read_and_send(model, 16 + i, 2, 6000 + 10 * i, 5100);
    expect_caught(model, "share refusal reported as buffer");

    // Free timing: a frame read in cycle 200 is freed by cycle 201, and a
    // descriptor taken in cycle 197 reaches admission in cycle 201 or later
    model = cht_dpi_create(1);
    stream_write(model, 7, 32'h0000_0001, 32'h201F_4000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
    cht_dpi_descriptor(model, 1, 7, 0, 4, 0, 100, 0, 10, 1, 0, 0, 100, 100);
    cht_dpi_descriptor(model, 1, 7, 0, 4, 0, 100, 0, 197, 2, 0, 0, 197, 197);
    read_and_send(model, 1, 4, 200, 200);
    cht_dpi_discard(model, 2, 1, 7, SHARE, 210);
    expect_caught(model, "share refusal after the holder was certainly freed");

    model = cht_dpi_create(1);
    stream_write(model, 7, 32'h0000_0001, 32'h201F_4000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
    cht_dpi_descriptor(model, 1, 7, 0, 4, 0, 100, 0, 10, 1, 0, 0, 100, 100);
    cht_dpi_descriptor(model, 1, 7, 0, 4, 0, 100, 0, 196, 2, 0, 0, 196, 196);
    read_and_send(model, 1, 4, 200, 200);
    cht_dpi_discard(model, 2, 1, 7, SHARE, 210);
    expect_clean(model, "share refusal while the holder may still be held");
  endtask

  // Alpha of -8 on class 0. The shared pool is 16384 - 16 * 32 - 16 * 64 =
  // 14848 descriptors in the large build, and (14848 - 57) >> 8 = 57 is the
  // first threshold not above the class count, so 8 class, 32 port and 57
  // shared admissions are made. The small build has 4096 - 8 * 32 - 8 * 64 =
  // 3328, (3328 - 12) >> 8 = 12 and 8 + 32 + 12 admissions.
  task automatic test_buffer();
    chandle      model;
    int unsigned admitted;

    for (int large_build = 0; large_build < 2; large_build++) begin
      admitted = large_build ? 97 : 52;
      for (int planted = 0; planted < 2; planted++) begin
        model = cht_dpi_create(large_build);
        cht_dpi_apb_write(model, ALPHA, 32'h8, 0);
        cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
        for (int unsigned i = 0; i <= admitted; i++)
        cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 100, 100 + i, 0, 0, 100 + 2 * i, 100);
        if (planted) begin
          cht_dpi_discard(model, 100 + admitted - 1, 0, 0, BUFFER, 400);
          for (int unsigned i = 0; i <= admitted; i++)
          if (i != admitted - 1) read_and_send(model, 100 + i, 3, 1000 + 40 * i, 1000);
          expect_caught(
              model, $sformatf(
              "%s build: last admission refused, refusal admitted", large_build ? "large" : "small"
              ));
        end else begin
          cht_dpi_discard(model, 100 + admitted, 0, 0, BUFFER, 400);
          for (int unsigned i = 0; i < admitted; i++)
          read_and_send(model, 100 + i, 3, 1000 + 40 * i, 1000);
          expect_clean(
              model, $sformatf(
              "%s build: %0d admitted, next refused", large_build ? "large" : "small", admitted));
        end
      end
    end
  endtask

  // The shared pool size follows a minimum within 2 * (16 + 8) + 2 = 50
  // cycles in the large build. Both banks hold class minimum 0 for class 0,
  // port minimum 0 for port 3 and alpha -8, so one frame of port 3 class 0
  // goes to the shared pool, whose size is 16384 - 15 * 32 - 16 * 56 = 15008.
  // Port minimum 14785 for port 5 leaves 255 and a threshold of 0. Written to
  // the shadow bank 10 cycles before the swap, it may or may not apply to a
  // descriptor taken 20 cycles after its write, and must apply 200 cycles
  // after it.
  task automatic test_pool_delay();
    chandle model;

    for (int planted = 0; planted < 3; planted++) begin
      model = cht_dpi_create(1);
      for (int bank = 0; bank < 2; bank++) begin
        cht_dpi_apb_write(model, 32'h2000, 0, 10 + bank);
        cht_dpi_apb_write(model, 32'h2040 + 4 * 3, 0, 10 + bank);
        cht_dpi_apb_write(model, ALPHA, 32'h8, 10 + bank);
        cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 20 + bank);
      end
      cht_dpi_apb_write(model, 32'h2040 + 4 * 5, 14785, 990);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 1000);
      if (planted == 2) begin
        cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 1190, 1, 0, 0, 1190, 1190);
        read_and_send(model, 1, 3, 1300, 1300);
        expect_caught(model, "shared pool admission 200 cycles after the minimum changed");
      end else begin
        cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 1010, 1, 0, 0, 1010, 1010);
        if (planted) cht_dpi_discard(model, 1, 0, 0, BUFFER, 1020);
        else read_and_send(model, 1, 3, 1100, 1100);
        expect_clean(
            model, $sformatf(
            "shared pool %s 20 cycles after the minimum changed", planted ? "refusal" : "admission"
            ));
      end
    end
  endtask

  // ===========================================================================
  // Order, release time and tag
  // ===========================================================================

  task automatic test_order();
    chandle       model;
    int unsigned  out_length;
    int           aborted;
    int           errors;
    byte unsigned edited     [2048];

    // Unshaped frames of one transmission queue leave in order
    model = cht_dpi_create(1);
    cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 100, 1, 0, 0, 100, 100);
    cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 102, 2, 0, 0, 102, 102);
    read_and_send(model, 2, 3, 300, 300);
    read_and_send(model, 1, 3, 400, 400);
    expect_caught(model, "transmission queue reordered");

    // Two shaper queues may interleave
    model = share_setup();
    cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 500, 1, 0, 0, 100, 100);
    cht_dpi_descriptor(model, 1, 5, 3, 2, 6, 100, 0, 400, 2, 0, 0, 102, 102);
    cht_dpi_release_seen(model, (2 * 16 + 3) * 4, 400, 401, 401);
    read_and_send(model, 2, 2, 600, 600);
    cht_dpi_release_seen(model, (2 * 16 + 1) * 4, 500, 502, 502);
    read_and_send(model, 1, 2, 700, 700);
    expect_clean(model, "two shaper queues interleaved");

    // Read before the eligibility time
    model = share_setup();
    cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 1, 0, 0, 100, 100);
    read_and_send(model, 1, 2, 4000, 4000);
    expect_caught(model, "read before eligibility");

    // Release probe with the wrong key
    model = share_setup();
    cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 500, 1, 0, 0, 100, 100);
    cht_dpi_release_seen(model, (2 * 16 + 1) * 4, 501, 510, 510);
    read_and_send(model, 1, 2, 600, 600);
    expect_caught(model, "release with a key other than the eligibility time");

    // Insert-mode tag: t1 must be the eligibility time 500
    for (int planted = 0; planted < 2; planted++) begin
      model = share_setup();
      cht_dpi_apb_write(model, port_edit_mode(2), 1, 0);
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 500, 1, 0, 0, 100, 100);
      make_frame(100, 1);
      cht_dpi_read_request(model, 2, 1, 100, 600, 600);
      cht_dpi_frame_data(model, 2, 1, frame_in, 100, 0);
      out_length = cht_dpi_edit_frame(
          1,
          ETHERTYPE,
          100,
          0,
          0,
          1,
          0,
          planted ? 499 : 500,
          640,
          frame_in,
          100,
          0,
          edited,
          aborted,
          errors
      );
      cht_dpi_mac_frame(model, 2, edited, out_length, 0, 640, 640);
      if (planted) expect_caught(model, "tag names t1 one tick early");
      else expect_clean(model, "tag names the eligibility time");
    end
  endtask

  // ===========================================================================
  // Strict priority (section 10.2)
  // ===========================================================================

  // Five reads on port 3 end in cycle 340, so the next dequeue was selected
  // in cycle 301 or later. A class 7 head released in cycle 200 must then
  // leave port 2 before a class 0 frame of that port. Released in cycle 350
  // it may not have been visible yet.
  // Three descriptors of stream 7 taken during a swap write. The old bank
  // checks priority 2 and the new one priority 4, so each verdict shows a
  // bank: the first is read under the old bank and the second under the
  // new one. The third is discarded for its priority, which shows the new
  // bank for priority 2 and, planted, the old bank for priority 4 after the
  // second had already shown the new one.
  task automatic test_swap_window();
    for (int planted = 0; planted < 2; planted++) begin
      chandle model = cht_dpi_create(1);
      stream_write(model, 7, 0, 32'h342F_9000);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
      stream_write(model, 7, 0, 32'h382F_9000);
      cht_dpi_swap_open(model, 200);
      cht_dpi_descriptor(model, 1, 7, 0, 3, 2, 100, 0, 201, 1, 0, 0, 201, 201);
      cht_dpi_descriptor(model, 1, 7, 0, 3, 4, 100, 0, 203, 2, 0, 0, 203, 203);
      cht_dpi_descriptor(model, 1, 7, 0, 3, planted ? 4 : 2, 100, 0, 205, 3, 0, 0, 205, 205);
      cht_dpi_discard(model, 3, 1, 7, PRIORITY, 211);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 230);
      cht_dpi_swap_close(model, 230, 1);
      read_and_send(model, 1, 3, 300, 300);
      read_and_send(model, 2, 3, 310, 310);
      if (planted) expect_caught(model, "old verdict after a new one in one swap write");
      else expect_clean(model, "verdicts of one swap write switching once");
    end
  endtask

  task automatic test_priority();
    chandle model;

    for (int planted = 0; planted < 2; planted++) begin
      model = share_setup();
      for (int unsigned i = 0; i < 5; i++)
      cht_dpi_descriptor(model, 0, 0, 0, 3, 0, 100, 0, 100, 10 + i, 0, 0, 100 + 2 * i, 100);
      cht_dpi_descriptor(model, 0, 0, 0, 2, 0, 100, 0, 120, 20, 0, 0, 120, 120);
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 150, 30, 0, 0, 122, 122);
      cht_dpi_release_seen(model, (2 * 16 + 1) * 4, 150, 200, planted ? 200 : 350);
      for (int unsigned i = 0; i < 5; i++) read_and_send(model, 10 + i, 3, 300 + 10 * i, 300);
      read_and_send(model, 20, 2, 400, 400);
      read_and_send(model, 30, 2, 410, 410);
      if (planted) expect_caught(model, "class 0 read while a class 7 head waited");
      else expect_clean(model, "class 7 head released too late to be seen");
    end
  endtask

  // ===========================================================================
  // Register reads (sections 3.2, 3.4, 3.6)
  // ===========================================================================

  task automatic test_registers();
    chandle model;

    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      cht_dpi_apb_read(model, 32'h0000, 32'h4354_4D01, 10);
      cht_dpi_apb_read(model, 32'h0004, 32'h0008_0410, 10);
      cht_dpi_apb_read(model, 32'h0014, 16384, 10);
      cht_dpi_apb_read(model, 32'h0028, 32'h88B5, 10);
      cht_dpi_apb_read(model, 32'h1004 + 32 * 3, 32'h006D_2240, 10);
      cht_dpi_apb_read(model, 32'h1014 + 32 * 3, 32'h0000_624E, 10);
      cht_dpi_apb_read(model, 32'h2084, 32'hFFFF_FFFF, 10);
      cht_dpi_apb_write(model, 32'h0018, 32'h1234_5678, 20);
      cht_dpi_apb_read(model, 32'h0018, planted ? 32'h1234_5679 : 32'h1234_5678, 30);

      // Stream 5 goes to bank 1, which becomes active, so bank 0 reads 0
      stream_write(model, 5, 32'h0004_0003, 32'h3C1F_4000);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 40);
      cht_dpi_apb_write(model, TBL_COMMAND, 0, 50);
      cht_dpi_apb_read(model, TBL_DATA0, 0, 60);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 70);
      cht_dpi_apb_write(model, TBL_COMMAND, 0, 80);
      cht_dpi_apb_read(model, TBL_DATA0, 32'h0004_0003, 90);
      cht_dpi_apb_read(model, TBL_DATA1, 32'h3C1F_4000, 90);

      // Two share refusals, counted within 2 cycles of their discard
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 95);
      for (int unsigned i = 0; i < 5; i++)
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 16 + i, 0, 0, 100 + 2 * i, 100);
      cht_dpi_discard(model, 19, 1, 5, SHARE, 120);
      cht_dpi_discard(model, 20, 1, 5, SHARE, 122);
      cht_dpi_apb_read(model, 32'h0100 + 4 * SHARE, 2, 1000);
      for (int unsigned i = 0; i < 3; i++) read_and_send(model, 16 + i, 2, 6000 + 10 * i, 5100);
      if (planted) expect_caught(model, "SCRATCH read back wrong");
      else expect_clean(model, "register read-back and drop counter");
    end

    model = cht_dpi_create(0);
    cht_dpi_apb_read(model, 32'h0004, 32'h0008_0408, 10);
    cht_dpi_apb_read(model, 32'h1014, 32'h0001_8937, 10);
    cht_dpi_apb_read(model, 32'h0100 + 4 * SHARE, 1, 1000);
    expect_caught(model, "drop counter ahead of the discards");
  endtask

  // ===========================================================================
  // Regulators and dampers (section 6)
  // ===========================================================================

  localparam int unsigned TBL_DATA2 = 32'h0090;
  localparam int unsigned NONCONFORMING = 7;
  localparam int unsigned RESIDENCE = 8;
  localparam int unsigned FULL = 32'd10000 - 32'h4000_0000;

  typedef struct {
    int unsigned reason;
    int unsigned eligibility;
    int unsigned bet;
    int unsigned ge;
    int          late;
  } regulate_result_t;

  function automatic regulate_result_t regulate(int unsigned t5, int unsigned length, bit regulated,
                                                int unsigned burst, int unsigned residence,
                                                bit damped, int unsigned tag_delay,
                                                int unsigned bet, int unsigned ge);
    regulate_result_t result;
    result.bet = bet;
    result.ge = ge;
    result.reason = cht_dpi_regulate(
        t5,
        length,
        regulated,
        32'h1_0000,
        burst,
        residence,
        damped,
        1,
        tag_delay,
        50,
        t5 - 100,
        1000,
        result.bet,
        result.ge,
        result.eligibility,
        result.late
    );
    return result;
  endfunction

  function automatic void expect_regulate(regulate_result_t seen, int unsigned reason,
                                          int unsigned eligibility, int unsigned bet,
                                          int unsigned ge, string name);
    check(
        seen.reason == reason && (reason != 0 || seen.eligibility == eligibility) &&
          seen.bet == bet && seen.ge == ge,
        $sformatf(
        "%s: reason %0d eligibility %0d BET %0d GE %0d, expected %0d %0d %0d %0d",
        name,
        seen.reason,
        seen.eligibility,
        seen.bet,
        seen.ge,
        reason,
        eligibility,
        bet,
        ge
        ));
  endfunction

  function automatic void regulator_write(chandle model, int unsigned index, int unsigned rate,
                                          int unsigned burst, int unsigned residence);
    cht_dpi_apb_write(model, TBL_SELECT, 1, 0);
    cht_dpi_apb_write(model, TBL_INDEX, index, 0);
    cht_dpi_apb_write(model, TBL_DATA0, rate, 0);
    cht_dpi_apb_write(model, TBL_DATA1, burst, 0);
    cht_dpi_apb_write(model, TBL_DATA2, residence, 0);
    cht_dpi_apb_write(model, TBL_COMMAND, 1, 0);
  endfunction

  function automatic void damper_write(chandle model, int unsigned index, int unsigned value);
    cht_dpi_apb_write(model, TBL_SELECT, 6, 0);
    cht_dpi_apb_write(model, TBL_INDEX, index, 0);
    cht_dpi_apb_write(model, TBL_DATA0, value, 0);
    cht_dpi_apb_write(model, TBL_COMMAND, 1, 0);
  endfunction

  function automatic void send_length(chandle model, int unsigned handle, int unsigned length,
                                      longint unsigned cycle, int unsigned now);
    make_frame(length, handle);
    cht_dpi_read_request(model, 2, handle, length, cycle, now);
    cht_dpi_frame_data(model, 2, handle, frame_in, length, 0);
    cht_dpi_mac_frame(model, 2, frame_in, length, 0, now + 20, cycle + 30);
  endfunction

  function automatic void expect_eligibility(chandle model, int unsigned handle,
                                             int unsigned wanted, string name);
    int          known;
    int unsigned value = cht_dpi_eligibility(model, handle, known);
    check(known != 0 && value == wanted, $sformatf(
          "%s: handle %0d eligibility %0d, expected %0d", name, handle, value, wanted));
  endfunction

  // Stream 7: shaped, class 0, regulator 3 at 1 tick per byte, burst 1,000
  // bytes, residence 800 ticks. Stream 8: shaped, class 1, damped, no
  // regulator, delta 1,000 on port 2 class 1, link delay 50 on port 1.
  function automatic chandle regulator_setup();
    chandle model = cht_dpi_create(1);
    stream_write(model, 7, 32'h801C_0000, 32'h202F_9000);
    stream_write(model, 8, 32'h0005_8000, 32'h202F_9000);
    regulator_write(model, 3, 32'h1_0000, 1000, 800);
    damper_write(model, 4 * 2 + 1, 1000);
    damper_write(model, 64 + 1, 50);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 0);
    return model;
  endfunction

  task automatic test_regulator();
    regulate_result_t result;
    chandle           model;
    int               known;

    // Durations round up to whole ticks
    check(cht_dpi_duration(64, 32'h624E) == 25, "64 bytes at 0.384 ticks per byte is 25 ticks");
    check(cht_dpi_duration(1000, 32'h1_8000) == 1500, "1,000 bytes at 1.5 is 1,500 ticks");
    check(cht_dpi_duration(1, 1) == 1, "one byte at the smallest rate is one tick");
    check(cht_dpi_duration(0, 32'hFF_FFFF) == 0, "zero bytes take no time");

    // A full bucket of 1,000 bytes passes two 500-byte frames at once, and
    // the third waits 500 ticks. A fourth exceeds 800 ticks of residence.
    result = regulate(10000, 500, 1, 1000, 800, 0, 0, FULL, FULL);
    expect_regulate(result, 0, 10000, 9500, 10000, "first frame of a full bucket");
    result = regulate(10000, 500, 1, 1000, 800, 0, 0, result.bet, result.ge);
    expect_regulate(result, 0, 10000, 10000, 10000, "second frame empties the bucket");
    result = regulate(10000, 500, 1, 1000, 800, 0, 0, result.bet, result.ge);
    expect_regulate(result, 0, 10500, 10500, 10500, "third frame waits for its length");
    result = regulate(10000, 500, 1, 1000, 800, 0, 0, result.bet, result.ge);
    expect_regulate(result, RESIDENCE, 0, 10500, 10500, "fourth frame beyond residence");

    // Group eligibility alone holds an unregulated frame behind its queue
    result = regulate(10000, 64, 0, 0, 0, 0, 0, 0, 10700);
    expect_regulate(result, 0, 10700, 0, 10700, "unregulated frame takes the group time");

    // Damper: A = 300 + 50 + 100 = 450 against delta 1,000
    result = regulate(10000, 500, 0, 0, 0, 1, 300, 0, FULL);
    expect_regulate(result, 0, 10550, 0, 10550, "damped frame held to t1 + delta");
    check(!result.late, "tag 300 is not late");
    begin
      int unsigned tags [5] = '{0, 849, 850, 32'h8000_0001, 32'hFFFF_FFFF};
      int unsigned times[5] = '{10850, 10001, 10000, 10000, 10000};
      foreach (tags[i]) begin
        result = regulate(10000, 500, 0, 0, 0, 1, tags[i], 0, FULL);
        expect_regulate(result, 0, times[i], 0, times[i], $sformatf("tag %0d", tags[i]));
        check(result.late == (i >= 2), $sformatf("tag %0d late flag %0d", tags[i], result.late));
      end
    end

    // Nonconforming: a late damped frame whose SET is 500 ticks ahead, and
    // the 2-tick allowance around t7 = 10550, inside which the frame still
    // leaves at t7
    result = regulate(10000, 500, 1, 500, 5000, 1, 32'hFFFF_FFFF, 10000, 9000);
    expect_regulate(result, NONCONFORMING, 0, 10000, 9000, "late frame ahead of its bucket");
    check(result.late != 0, "the discarded frame still reports its late tag");
    result = regulate(10000, 500, 1, 500, 5000, 1, 300, 10000, 9000);
    expect_regulate(result, 0, 10550, 10550, 10550, "SET before t7");
    result = regulate(10000, 500, 1, 500, 5000, 1, 300, 10052, 9000);
    expect_regulate(result, 0, 10550, 10552, 10550, "SET at t7 + 2 leaves at t7");
    result = regulate(10000, 500, 1, 500, 5000, 1, 300, 10053, 9000);
    expect_regulate(result, NONCONFORMING, 0, 10053, 9000, "SET at t7 + 3");

    // Through the scoreboard model: eligibility 10000, 10000, 10500, then a
    // residence discard that leaves the bucket alone, so a 100-byte frame
    // is eligible at 10600. Stream 8 is damped to 10550.
    for (int planted = 0; planted < 5; planted++) begin
      model = regulator_setup();
      for (int unsigned i = 0; i < 4; i++)
      cht_dpi_descriptor(model, 1, 7, 1, 2, 0, 500, 9900, 10000, 40 + i, 0, 0, 100 + 2 * i, 10000);
      cht_dpi_descriptor(model, 1, 7, 1, 2, 0, 100, 9900, 10000, 44, 0, 0, 108, 10000);
      cht_dpi_descriptor(model, 1, 8, 1, 2, 0, 100, 9900, 10000, 45, 1, 300, 110, 10000);
      if (planted == 0) begin
        expect_eligibility(model, 40, 10000, "regulated frame 1");
        expect_eligibility(model, 41, 10000, "regulated frame 2");
        expect_eligibility(model, 42, 10500, "regulated frame 3");
        expect_eligibility(model, 44, 10600, "frame after a residence discard");
        expect_eligibility(model, 45, 10550, "damped frame");
      end
      cht_dpi_discard(model, 43, 1, 7, planted == 3 ? NONCONFORMING : RESIDENCE, 120);
      send_length(model, 40, 500, 200, 10000);
      send_length(model, 41, 500, 210, 10000);
      send_length(model, 42, 500, 300, planted == 1 ? 10499 : 10500);
      if (planted == 2) cht_dpi_discard(model, 44, 1, 7, RESIDENCE, 310);
      else send_length(model, 44, 100, 400, 10600);
      send_length(model, 45, 100, 450, planted == 4 ? 10549 : 10550);
      if (planted == 0) begin
        check(cht_dpi_regulator_state(model, 0, 3, known) == 10600 && known != 0,
              "BET of regulator 3 after the residence discard");
        check(cht_dpi_regulator_state(model, 1, (2 * 16 + 1) * 4, known) == 10600 && known != 0,
              "GE of the regulated queue");
        check(cht_dpi_regulator_state(model, 1, (2 * 16 + 1) * 4 + 1, known) == 10550,
              "GE of the damped queue");
      end
      case (planted)
        0: expect_clean(model, "regulated and damped frames at their eligibility");
        1: expect_caught(model, "regulated frame read one tick early");
        2: expect_caught(model, "frame behind a residence discard discarded");
        3: expect_caught(model, "residence discard reported as nonconforming");
        4: expect_caught(model, "damped frame read one tick early");
        default: ;
      endcase
    end

    // A time load expires the bucket, so the next frame finds it full
    for (int planted = 0; planted < 2; planted++) begin
      model = regulator_setup();
      cht_dpi_descriptor(model, 1, 7, 1, 2, 0, 1000, 9900, 10000, 50, 0, 0, 100, 10000);
      cht_dpi_descriptor(model, 1, 7, 1, 2, 0, 600, 9900, 10000, 51, 0, 0, 102, 10000);
      send_length(model, 50, 1000, 200, 10000);
      send_length(model, 51, 600, 300, 10600);
      if (planted == 0) cht_dpi_apb_write(model, COMMAND, 1, 400);
      cht_dpi_descriptor(model, 1, 7, 1, 2, 0, 600, 32'hFFFF_FF00, 32'hFFFF_FF10, 52, 0, 0, 500,
                         32'hFFFF_FF10);
      send_length(model, 52, 600, 600, 32'hFFFF_FF10);
      if (planted) expect_caught(model, "stale bucket after a time load");
      else expect_clean(model, "bucket full after a time load");
    end
  endtask

  // ===========================================================================
  // Shapers, round robin and gates
  // ===========================================================================

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic test_select_algorithms();
    int unsigned     kind       [8];
    int unsigned     idle       [8];
    int unsigned     quantum    [8];
    int unsigned     wire_length[8];
    real             bytes      [8];
    int unsigned     masks      [2] = '{8'h01, 8'hFE};
    longint unsigned intervals  [2] = '{300, 700};
    longint unsigned next;

    // Half slope, 100 bytes sent from 0 credit, then 100 bytes of waiting
    check(cht_dpi_cbs_credit_after(0.0, 0.5, 0.0, 100.0) == -50.0, "CBS credit after a frame");
    check(cht_dpi_cbs_credit_after(-50.0, 0.5, 100.0, 0.0) == 0.0, "CBS credit after waiting");

    // CBS class 3 at a quarter of the port over a strict class 0, 84-byte
    // wire lengths: each frame leaves -63, which takes three class 0 frames
    // to recover, so class 3 has exactly one frame in four
    foreach (kind[c]) begin
      kind[c]    = 0;
      idle[c]    = 0;
      quantum[c] = 0;
      wire_length[c]    = 84;
    end
    kind[3] = 1;
    idle[3] = 250_000;
    port_run(kind, idle, quantum, wire_length, 8'h09, 84.0 * 4000.0, bytes);
    check(bytes[3] == 84.0 * 1000.0 && bytes[0] == 84.0 * 3000.0, $sformatf(
          "CBS quarter slope: class 3 %0.0f, class 0 %0.0f bytes", bytes[3], bytes[0]));

    // DRR quanta 3000 and 1000 with 100-byte frames: class 0 goes first
    // without a visit, then rounds of 30 and 10 frames after the first
    kind[3] = 0;
    idle[3] = 0;
    kind[0] = 2;
    kind[1] = 2;
    quantum[0] = 1000;
    quantum[1] = 3000;
    wire_length[0] = 100;
    wire_length[1] = 100;
    port_run(kind, idle, quantum, wire_length, 8'h03, 100.0 * (1 + 31 + 10 + 40 * 50), bytes);
    check(bytes[1] == 100.0 * (31 + 30 * 50) && bytes[0] == 100.0 * (1 + 10 * 51), $sformatf(
          "DRR 3 to 1: class 1 %0.0f, class 0 %0.0f bytes", bytes[1], bytes[0]));

    // Fluid shares: CBS 20 % and 10 %, DRR 3 to 1 of the remaining 70 %
    kind[3] = 1;
    idle[3] = 200_000;
    kind[2] = 1;
    idle[2] = 100_000;
    port_run(kind, idle, quantum, wire_length, 8'h0F, 0.0, bytes);
    check(magnitude(bytes[3] - 0.2) < 1e-9 && magnitude(bytes[2] - 0.1) < 1e-9 && magnitude(
          bytes[1] - 0.525) < 1e-9 && magnitude(bytes[0] - 0.175) < 1e-9, $sformatf(
          "fluid shares %0.3f %0.3f %0.3f %0.3f", bytes[3], bytes[2], bytes[1], bytes[0]));

    // Gate list from 1000 ns: class 0 for 300 ns, the others for 700 ns
    check(cht_dpi_gate_mask_at(masks, intervals, 2, 1000, 1000, 500, next) == 8'hFF && next == 1000,
          "gates open before the base");
    check(cht_dpi_gate_mask_at(masks, intervals, 2, 1000, 1000, 1299, next
          ) == 8'h01 && next == 1300, "entry 0 at its last nanosecond");
    check(cht_dpi_gate_mask_at(masks, intervals, 2, 1000, 1000, 1300, next
          ) == 8'hFE && next == 2000, "entry 1 at its first nanosecond");
    check(cht_dpi_gate_mask_at(masks, intervals, 2, 1000, 1000, 2000, next) == 8'h01,
          "entry 0 of the second cycle");
    check(cht_dpi_gate_mask_at(masks, intervals, 2, 1000, 1500, 2200, next
          ) == 8'hFE && next == 2500, "last entry runs to the end of a longer cycle");
    check(cht_dpi_gate_span_open(masks, intervals, 2, 1000, 1000, 0, 1100, 1299) == 1,
          "class 0 frame inside its window");
    check(cht_dpi_gate_span_open(masks, intervals, 2, 1000, 1000, 0, 1100, 1300) == 0,
          "class 0 frame one nanosecond past its window");
    check(cht_dpi_gate_span_open(masks, intervals, 2, 1000, 1000, 1, 1300, 1999) == 1,
          "class 1 frame inside its window");
    check(cht_dpi_gate_span_open(masks, intervals, 2, 1000, 1000, 1, 1300, 2000) == 0,
          "class 1 frame into the next cycle");
  endtask

  // Writes one 128-bit table entry through the window of the model
  function automatic void table_write(chandle model, int unsigned table_id, int unsigned index,
                                      int unsigned word0, int unsigned word1, int unsigned word2,
                                      int unsigned word3, longint unsigned cycle);
    cht_dpi_apb_write(model, TBL_SELECT, table_id, cycle);
    cht_dpi_apb_write(model, TBL_INDEX, index, cycle);
    cht_dpi_apb_write(model, TBL_DATA0, word0, cycle);
    cht_dpi_apb_write(model, TBL_DATA1, word1, cycle);
    cht_dpi_apb_write(model, TBL_DATA0 + 8, word2, cycle);
    cht_dpi_apb_write(model, TBL_DATA0 + 12, word3, cycle);
    cht_dpi_apb_write(model, TBL_COMMAND, 1, cycle);
  endfunction

  task automatic test_select_tables();
    chandle model = cht_dpi_create(1);
    int     verdict;

    // 2.083 ns per cycle from cycle 1000 at 1,000,000 ns
    cht_dpi_select_clock(model, 1000, 1_000_000);
    cht_dpi_select_clock(model, 101_000, 1_208_300);

    // Port 0 list A from 1,100,000 ns: class 0 for 3000 ns, class 1 for
    // 2000 ns, cycle 5000 ns
    table_write(model, 4, 0, 8'h01, 3000, 0, 0, 2000);
    table_write(model, 4, 1, 8'h02, 2000, 0, 0, 2000);
    table_write(model, 4, 16, 1_100_000, 0, 5000, 32'h11, 2000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 2000);

    // Idle slope 0.5 bytes per tick at 0.384 ticks per byte is 19.2 % of
    // the port
    table_write(model, 7, 3, 1, 32'h0000_8000, 600, 0, 2000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 3000);
    check(magnitude(cht_dpi_expected_share(model, 0, 3, 8'h09, 32'h624E) - 0.5 * 25166.0 / 65536.0
          ) < 1e-9, "CBS share from the shaper table");
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 4000);

    // A frame 10 us after the start runs in entry 0, one that crosses its
    // end is caught, and class 1 fits entry 1
    cht_dpi_select_mac_frame(model, 0, 0, 64);
    verdict = cht_dpi_gate_frame(model, 0, 1_110_000, 1_111_000);
    check(verdict == 0, $sformatf(
          "class 0 frame in its window: %0d %s", verdict, cht_dpi_gate_text()));
    cht_dpi_select_mac_frame(model, 0, 0, 64);
    verdict = cht_dpi_gate_frame(model, 0, 1_112_500, 1_113_100);
    check(verdict == 1, "planted fault: class 0 frame past its window not reported");
    cht_dpi_select_mac_frame(model, 0, 1, 64);
    verdict = cht_dpi_gate_frame(model, 0, 1_113_000, 1_114_999);
    check(verdict == 0, $sformatf(
          "class 1 frame in its window: %0d %s", verdict, cht_dpi_gate_text()));

    // List B in the shadow bank, swapped at cycle 100,000 (1,206,217 ns,
    // at the earliest 64 cycles before). The cycle of list A from 1,205,000
    // enters its last entry at 1,208,000, after the swap, so list B starts
    // at 1,210,000 in both cases.
    table_write(model, 4, 0, 8'h04, 4000, 0, 0, 90_000);
    table_write(model, 4, 16, 0, 0, 4000, 32'h10, 90_000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 100_000);
    check(cht_dpi_new_cycle_start(model, 0, 0) == 1_210_000 && cht_dpi_new_cycle_start(model, 0, 1
          ) == 1_210_000, $sformatf(
          "list B starts at %0d to %0d ns, expected 1,210,000",
          cht_dpi_new_cycle_start(
              model, 0, 0
          ),
          cht_dpi_new_cycle_start(
              model, 0, 1
          )
          ));
    cht_dpi_select_mac_frame(model, 0, 1, 64);
    check(cht_dpi_gate_frame(model, 0, 1_208_000, 1_209_000) == 0,
          "class 1 in the last entry of list A before the change");
    cht_dpi_select_mac_frame(model, 0, 2, 64);
    check(cht_dpi_gate_frame(model, 0, 1_210_100, 1_211_000) == 0, "class 2 in list B");
    cht_dpi_select_mac_frame(model, 0, 2, 64);
    check(cht_dpi_gate_frame(model, 0, 1_209_000, 1_209_500) == 1,
          "planted fault: class 2 before list B starts not reported");
    cht_dpi_destroy(model);
  endtask

  // Port 1 list from 1,000,500 ns, swapped in at cycle 2000 (1,002,083 ns,
  // at the earliest 137 ns before): class 0 for 400 ns, class 1 for 600 ns.
  // The base is already past at the swap, so the cycles keep its phase and
  // entry 0 runs from 1,007,500 ns in the cycle checked. Counted from the
  // swap it would begin between 1,006,946 and 1,007,083 ns. The frames lie
  // well after the swap, because the first 2.7 us after a change from the
  // hold mask are exempt from the gate check.
  task automatic test_select_past_start();
    chandle model = cht_dpi_create(1);
    int     verdict;

    cht_dpi_select_clock(model, 1000, 1_000_000);
    cht_dpi_select_clock(model, 101_000, 1_208_300);
    table_write(model, 4, 32, 8'h01, 400, 0, 0, 1500);
    table_write(model, 4, 33, 8'h02, 600, 0, 0, 1500);
    table_write(model, 4, 48, 1_000_500, 0, 1000, 32'h11, 1500);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 2000);

    cht_dpi_select_mac_frame(model, 1, 0, 64);
    verdict = cht_dpi_gate_frame(model, 1, 1_007_550, 1_007_850);
    check(verdict == 0, $sformatf(
          "class 0 frame in entry 0 of a list started in the past: %0d %s", verdict,
          cht_dpi_gate_text()));
    cht_dpi_select_mac_frame(model, 1, 1, 64);
    verdict = cht_dpi_gate_frame(model, 1, 1_006_950, 1_007_450);
    check(verdict == 0, $sformatf(
          "class 1 frame in entry 1 of a list started in the past: %0d %s", verdict,
          cht_dpi_gate_text()));
    cht_dpi_select_mac_frame(model, 1, 0, 64);
    verdict = cht_dpi_gate_frame(model, 1, 1_007_100, 1_007_400);
    check(verdict == 1,
          "planted fault: class 0 frame in a window counted from the swap not reported");
    cht_dpi_destroy(model);
  endtask

  // Port 1 list of two entries swapped in at cycle 2000, with synchronized
  // time at 2.5 ns per cycle from 2,000,000,000 ns at cycle 1000. The swap
  // is dated at 2,000,002,500 ns and at the earliest 164 ns before, so a
  // base 2^30 ns before 2,000,002,336 breaks the start rule for certain and
  // one 2^30 - 1 ns before 2,000,002,500 keeps it for certain.
  localparam longint unsigned PAST_LIMIT = 64'd1 << 30;
  localparam longint unsigned PAST_SWAP_EARLIEST = 2_000_002_336;
  localparam longint unsigned PAST_SWAP_LATEST = 2_000_002_500;

  function automatic chandle past_list(longint unsigned now, longint unsigned base);
    chandle model = cht_dpi_create(1);
    cht_dpi_select_clock(model, 1000, now);
    cht_dpi_select_clock(model, 101_000, now + 250_000);
    table_write(model, 4, 32, 8'h01, 400, 0, 0, 1500);
    table_write(model, 4, 33, 8'h02, 600, 0, 0, 1500);
    table_write(model, 4, 48, base[31:0], base[63:32], 1000, 32'h11, 1500);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 2000);
    return model;
  endfunction

  task automatic test_select_past_limit();
    chandle model;
    string  text;
    string  expected;

    model = past_list(2_000_000_000, PAST_SWAP_LATEST - PAST_LIMIT + 1);
    expect_clean(model, "list started 2^30 - 1 ns after its base at the latest");

    // Within the APB window of the limit the rule may hold, so it passes
    model = past_list(2_000_000_000, PAST_SWAP_LATEST - PAST_LIMIT);
    expect_clean(model, "list started 2^30 ns after its base at the latest");

    model = past_list(2_000_000_000, PAST_SWAP_EARLIEST - PAST_LIMIT);
    expected = {
      "ERROR testbench broke a rule for the user: the gate list of port 1 leaves idle ",
      $sformatf(
          "at %0d ns, %0d ns after its base_time %0d ns, ",
          PAST_SWAP_EARLIEST,
          PAST_LIMIT,
          PAST_SWAP_EARLIEST - PAST_LIMIT
      ),
      "and must do so less than 2^30 ns after it"
    };
    text = cht_dpi_next_message(model);
    $display("selftest:   model says: %s", text);
    check(text == expected, $sformatf("text of the list started 2^30 ns late: %s", text));
    expect_caught(model, "list started 2^30 ns after its base at the earliest");

    // Base taken while synchronized time still read 0, with the list made
    // active at 2^44 ns
    model = past_list(64'd1 << 44, 0);
    expect_caught(model, "list started 2^44 ns after a base of 0");

    // A swap under a running list starts the new list at a cycle boundary
    // and leaves its base_time unused, so a base of 0 breaks no rule
    model = past_list(2_000_000_000, 2_000_001_000);
    table_write(model, 4, 32, 8'h04, 1000, 0, 0, 2500);
    table_write(model, 4, 48, 0, 0, 1000, 32'h10, 2500);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 3000);
    expect_clean(model, "running list swapped to a bank with a base of 0");
  endtask

  // The model keeps 64 swaps after each core reset. Its history also holds
  // the banks at reset, so 64 swaps give a total of 65. Swap 65 cannot be
  // placed in the gate timeline and must be reported, and a core reset
  // makes room for 64 more.
  localparam int unsigned SWAPS_KEPT = 64;

  function automatic void swap_run(chandle model, int unsigned count, longint unsigned first);
    for (int unsigned i = 0; i < count; i++)
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, first + 1000 * i);
  endfunction

  task automatic test_select_swap_limit();
    chandle model;
    string  text;
    string  expected;

    model = cht_dpi_create(1);
    swap_run(model, SWAPS_KEPT, 2000);
    check(cht_dpi_swap_total(model) == SWAPS_KEPT + 1, $sformatf(
          "64 swaps after the reset, history holds %0d", cht_dpi_swap_total(model)));
    cht_dpi_core_reset(model);
    check(cht_dpi_swap_total(model) == 1, "history not cleared by the core reset");
    swap_run(model, SWAPS_KEPT, 200_000);
    check(cht_dpi_swap_total(model) == SWAPS_KEPT + 1, $sformatf(
          "64 swaps after a core reset, history holds %0d", cht_dpi_swap_total(model)));
    expect_clean(model, "64 swaps before and 64 after a core reset");

    model = cht_dpi_create(1);
    swap_run(model, SWAPS_KEPT + 1, 2000);
    expected = {
      "ERROR swap 65 since the last core reset exceeds the 64 swaps that the model keeps, ",
      "so the gate, hold_request and bank checks cannot follow it or any later swap"
    };
    text = cht_dpi_next_message(model);
    $display("selftest:   model says: %s", text);
    check(text == expected, $sformatf("text of swap 65 after a reset: %s", text));
    expect_caught(model, "swap 65 after a reset");
  endtask

  // Three frames of stream 5 read and two refused, as in test_share. Stream
  // 5 is shaped from port 1 to port 2 in latency class 0, so shaper queue
  // (2 * 16 + 1) * 4 = 132 and transmission queue 2 * 8 + 7 = 23.
  task automatic test_select_statistics();
    chandle model = share_setup();
    int known;
    int unsigned words[3][4] = '{'{3, 300, 0, 32'h20}, '{3, 3, 0, 0}, '{3, 300, 0, 0}};
    int unsigned tables[3] = '{8, 9, 10};
    int unsigned indexes[3] = '{5, 132, 23};

    for (int unsigned i = 0; i < 5; i++)
      cht_dpi_descriptor(model, 1, 5, 1, 2, 6, 100, 0, 5000, 16 + i, 0, 0, 100 + 2 * i, 100);
    cht_dpi_discard(model, 19, 1, 5, SHARE, 120);
    cht_dpi_discard(model, 20, 1, 5, SHARE, 122);
    for (int unsigned i = 0; i < 3; i++) read_and_send(model, 16 + i, 2, 6000 + 10 * i, 5100);
    foreach (tables[t])
      for (int w = 0; w < 4; w++)
        check(cht_dpi_stats_expect(model, tables[t], indexes[t], w, known
              ) == words[t][w] && known == 1, $sformatf(
              "statistics table %0d entry %0d word %0d: 0x%08h, expected 0x%08h",
              tables[t],
              indexes[t],
              w,
              cht_dpi_stats_expect(
                  model, tables[t], indexes[t], w, known
              ),
              words[t][w]
              ));
    check(cht_dpi_stats_expect(model, 8, 6, 0, known) == 0, "untouched stream counts nothing");
    expect_clean(model, "statistics");
  endtask

  // ===========================================================================
  // Byte limit of 0 (section 10.2)
  // ===========================================================================
  // An unshaped frame from port 1 to port 2 is taken in cycle 100 while
  // PORT_BYTE_LIMIT[2] is 0. Its selection lies between cycle 100 and 4
  // cycles before its read request, and a write is in force from 64 cycles
  // before its reported completion at the earliest.

  localparam int unsigned PORT2_BYTE_LIMIT = 32'h1010 + 32 * 2;

  task automatic test_byte_limit();
    chandle model;

    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      cht_dpi_apb_write(model, PORT2_BYTE_LIMIT, 0, 10);
      cht_dpi_descriptor(model, 0, 0, 1, 2, 0, 100, 0, 100, 1, 0, 0, 100, 100);
      if (planted) begin
        read_and_send(model, 1, 2, 500, 500);
        cht_dpi_apb_write(model, PORT2_BYTE_LIMIT, 192, 600);
        expect_caught(model, "read while the byte limit stayed 0");
      end else begin
        cht_dpi_apb_write(model, PORT2_BYTE_LIMIT, 192, 400);
        read_and_send(model, 1, 2, 500, 500);
        expect_clean(model, "read after the byte limit was raised");
      end
    end

    // The raise is reported after the read. Reported in cycle 540 it may
    // have been executed in cycle 476, before the selection in cycle 496 at
    // the latest. Reported in cycle 561 it was executed in cycle 497 or later.
    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      cht_dpi_apb_write(model, PORT2_BYTE_LIMIT, 0, 10);
      cht_dpi_descriptor(model, 0, 0, 1, 2, 0, 100, 0, 100, 1, 0, 0, 100, 100);
      read_and_send(model, 1, 2, 500, 500);
      cht_dpi_apb_write(model, PORT2_BYTE_LIMIT, 192, planted ? 561 : 540);
      if (planted) expect_caught(model, "read before a raise that came too late");
      else expect_clean(model, "read within the window of the raise");
    end
  endtask

  // ===========================================================================
  // Prescaler and local time (sections 2.2 and 2.3)
  // ===========================================================================
  // PRESCALE is 1 from reset, then 4 takes effect in cycle 210 and 2 in
  // cycle 404. The count g is 0 at cycle 210, so the next ticks are
  // scheduled in cycles 213, 217 and so on up to 401. In cycle 404 g is 2,
  // which is not below the new period, so a tick is scheduled at once and
  // then one in every second cycle. A tick scheduled in cycle s shows on
  // local time from cycle s + 66. No other cycle of either window gives this
  // schedule.

  function automatic bit hand_tick(int unsigned s, int unsigned early);
    if (s < 210) return 1;
    if (s < 404) return s >= 213 && (s == early || ((s - 213) % 4 == 0 && s != early + 1));
    return (s - 404) % 2 == 0;
  endfunction

  task automatic run_time_base(chandle model, int unsigned second_first, int unsigned early,
                               int unsigned last_cycle, int unsigned jump_cycle);
    int unsigned now = 0;
    cht_dpi_time_base_start(model);
    cht_dpi_prescale_write(model, 4, 200, 230);
    cht_dpi_prescale_write(model, 2, second_first, 420);
    for (int unsigned s = 0; s <= 100 - 66; s++) now += 32'(hand_tick(s, early));
    for (int unsigned c = 100; c <= last_cycle; c++) begin
      if (c > 100) now += 32'(hand_tick(c - 66, early));
      cht_dpi_time_base_sample(model, c, c == jump_cycle ? now + 1 : now);
    end
    cht_dpi_time_base_stop(model);
  endtask

  task automatic test_time_base();
    chandle          model;
    longint unsigned first;
    longint unsigned last;
    int              known;

    model = cht_dpi_create(1);
    run_time_base(model, 395, 0, 1000, 0);
    known = cht_dpi_prescale_applied(model, 0, first, last);
    check(known && first == 210 && last == 210, $sformatf(
          "PRESCALE 4 placed in cycles %0d to %0d, expected 210", first, last));
    known = cht_dpi_prescale_applied(model, 1, first, last);
    check(known && first == 404 && last == 404, $sformatf(
          "PRESCALE 2 placed in cycles %0d to %0d, expected 404", first, last));
    expect_clean(model, "prescale 1, 4 and 2");

    model = cht_dpi_create(1);
    run_time_base(model, 405, 0, 1000, 0);
    expect_caught(model, "PRESCALE 2 window from cycle 405");
    model = cht_dpi_create(1);
    run_time_base(model, 395, 216, 1000, 0);
    expect_caught(model, "tick scheduled in cycle 216 instead of 217");
    model = cht_dpi_create(1);
    run_time_base(model, 395, 0, 480, 0);
    expect_caught(model, "samples end before the second window");
    model = cht_dpi_create(1);
    run_time_base(model, 395, 0, 1000, 700);
    expect_caught(model, "local time steps by 2");
  endtask

  // ===========================================================================
  // Frame preemption (section 13)
  // ===========================================================================

  localparam int unsigned PREEMPTABLE = 32'h4;
  localparam int unsigned HOLD_BIT = 32'h100;
  localparam int unsigned HOLD_STATUS = 32'h005C;
  localparam int unsigned NS_PER_BYTE_LARGE = 32'h00_CCCC;
  localparam int unsigned BYTES_PER_NS_LARGE = 32'h1400;

  function automatic int unsigned port_holdover(int unsigned port);
    return 32'h1018 + 32 * port;
  endfunction

  // Unshaped 100-byte frame of a PCP from port 1 to port, class PCP / 2
  function automatic void unshaped(chandle model, int unsigned port, int unsigned pcp,
                                   int unsigned handle, longint unsigned cycle);
    cht_dpi_descriptor(model, 0, 0, 1, port, pcp, 100, 0, 100, handle, 0, 0, cycle, 100);
  endfunction

  function automatic void read_channel(chandle model, int unsigned handle, int unsigned port,
                                       int unsigned channel, longint unsigned cycle);
    make_frame(100, handle);
    cht_dpi_read_request_channel(model, port, channel, handle, 100, cycle, 500);
    cht_dpi_frame_data(model, port, handle, frame_in, 100, 0);
  endfunction

  function automatic void deliver(chandle model, int unsigned handle, int unsigned port,
                                  int unsigned channel, longint unsigned first_cycle,
                                  longint unsigned last_cycle);
    make_frame(100, handle);
    cht_dpi_mac_frame_channel(model, port, channel, frame_in, 100, 0, 600, first_cycle,
                              last_cycle);
  endfunction

  // Class 0 of port 2 (TBL_SHAPER index 16) is preemptable in the bank that
  // the swap reported in cycle 2000 makes active, class 3 stays express
  task automatic test_preempt_channels();
    chandle model;

    for (int planted = 0; planted < 3; planted++) begin
      model = cht_dpi_create(1);
      table_write(model, 7, 16, PREEMPTABLE, 0, 0, 0, 1000);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 2000);
      unshaped(model, 2, 0, 1, 3000);
      unshaped(model, 2, 6, 2, 3010);
      read_channel(model, 1, 2, planted == 1 ? 0 : 1, 3500);
      read_channel(model, 2, 2, 0, 3510);
      deliver(model, 2, 2, 0, 3600, 3612);
      deliver(model, 1, 2, planted == 2 ? 0 : 1, 3590, 3700);
      if (planted == 0) begin
        check(cht_dpi_channel_count(model, 0) == 1 && cht_dpi_channel_count(model, 1) == 1 &&
              cht_dpi_channel_count(model, 2) == 0, "one read on each channel, neither open");
        expect_clean(model, "express frame passing a preemptable frame");
      end else if (planted == 1) begin
        expect_caught(model, "preemptable class read on the express channel");
      end else begin
        expect_caught(model, "frame read on the preemptable channel sent on the express one");
      end
    end

    // Reported in cycle 3400, the swap was executed from cycle 3336 on, and
    // a read in cycle 3420 of a descriptor from cycle 3000 was selected
    // between cycles 2999 and 3416, so either channel is allowed. A
    // descriptor taken in cycle 3500 has only the new bank.
    for (int channel = 0; channel < 2; channel++) begin
      model = cht_dpi_create(1);
      table_write(model, 7, 16, PREEMPTABLE, 0, 0, 0, 1000);
      unshaped(model, 2, 0, 1, 3000);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 3400);
      read_channel(model, 1, 2, channel, 3420);
      deliver(model, 1, 2, channel, 3500, 3520);
      check(cht_dpi_channel_count(model, 2) == 1, "read within the swap window counted");
      expect_clean(model, $sformatf("channel %0d of a read within the swap window", channel));
    end
    model = cht_dpi_create(1);
    table_write(model, 7, 16, PREEMPTABLE, 0, 0, 0, 1000);
    cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 3400);
    unshaped(model, 2, 0, 1, 3500);
    read_channel(model, 1, 2, 0, 3520);
    deliver(model, 1, 2, 0, 3600, 3620);
    expect_caught(model, "express channel for a descriptor taken after the swap window");

    // Handle 1 of class 0 is read on the express channel before the swap
    // and handle 2 on the preemptable channel after it. Handle 2 must start
    // after handle 1 has ended in cycle 5000.
    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      table_write(model, 7, 16, PREEMPTABLE, 0, 0, 0, 100);
      unshaped(model, 2, 0, 1, 1000);
      unshaped(model, 2, 0, 2, 1010);
      read_channel(model, 1, 2, 0, 1500);
      cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, 1600);
      read_channel(model, 2, 2, 1, 2200);
      deliver(model, 1, 2, 0, 2300, 5000);
      deliver(model, 2, 2, 1, planted ? 4990 : 5010, 5100);
      if (planted) expect_caught(model, "frame of a moved class started before its last frame ended");
      else expect_clean(model, "frame of a moved class after its last frame on the old channel");
    end
  endtask

  // PORT_HOLDOVER resets to the wire time of a 1,522-byte frame and keeps
  // 16 bits. HOLD_STATUS is checked in test_preempt_hold.
  task automatic test_preempt_registers();
    chandle model;

    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      cht_dpi_apb_read(model, port_holdover(5), 1234, 10);
      cht_dpi_apb_write(model, port_holdover(5), 32'h0001_0200, 20);
      cht_dpi_apb_read(model, port_holdover(5), planted ? 1234 : 32'h0200, 30);
      cht_dpi_apb_read(model, port_holdover(4), 1234, 40);
      if (planted) expect_caught(model, "PORT_HOLDOVER read back unchanged after a write");
      else expect_clean(model, "PORT_HOLDOVER reset value and write");
    end
    model = cht_dpi_create(0);
    cht_dpi_apb_read(model, port_holdover(7), 4935, 10);
    expect_clean(model, "PORT_HOLDOVER reset value of the small build");
  endtask

  // Synchronized time is 2 ns per cycle. Port 3 runs from 20,000 ns a list
  // of 5,000 ns whose entry 0 (2,000 ns) has the hold bit and entry 1
  // (3,000 ns) has not. hold_request of cycle c follows the synchronized
  // time of cycle c - 7, so it is high from cycle 10,007 to 11,006 and from
  // 12,507 to 13,506. The valid bit is low in cycles 12,600 and 12,601. A
  // cycle whose views c - 7 and c - 6 differ in the valid bit may take
  // either level, so 12,606 and 12,608 are free. The view of cycle 12,607
  // holds only the invalid cycles and gives 0, and the engine then steps
  // again through 4 entries since the base time, which leaves the level
  // free while the view lies within (4 + 2) x 38 + 16 = 244 cycles of cycle
  // 12,601, up to cycle 12,852.
  function automatic bit hold_hand(longint unsigned cycle, int late);
    longint c = longint'(cycle) - late;
    return (c >= 10007 && c <= 11006) || (c >= 12507 && c <= 12605) || (c >= 12701 && c <= 13506);
  endfunction

  task automatic test_preempt_hold();
    chandle model;

    for (int planted = 0; planted < 4; planted++) begin
      int late = planted == 1 ? 2 : planted == 3 ? -1 : 0;
      model = cht_dpi_create(1);
      for (longint unsigned c = 1; c <= 14000; c++) begin
        if (c == 1000) begin
          table_write(model, 4, 96, 8'hFF | HOLD_BIT, 2000, 0, 0, c);
          table_write(model, 4, 97, 8'hFF, 3000, 0, 0, c);
          table_write(model, 4, 112, 20_000, 0, 5000, 32'h11, c);
        end
        if (c == 2000) cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, c);
        cht_dpi_sync(model, c, 2 * c, !(c == 12600 || c == 12601));
        cht_dpi_hold_seen(model, c, hold_hand(c, late) << 3);
        if (c == 10800) cht_dpi_apb_read(model, HOLD_STATUS, planted == 2 ? 0 : 32'h8, c);
      end
      if (planted == 0) begin
        check(cht_dpi_hold_expect(model, 3, 10006) == 0 &&
              cht_dpi_hold_expect(model, 3, 10007) == 1 &&
              cht_dpi_hold_expect(model, 3, 11006) == 1 &&
              cht_dpi_hold_expect(model, 3, 11007) == 0 &&
              cht_dpi_hold_expect(model, 3, 12606) == -1 &&
              cht_dpi_hold_expect(model, 3, 12607) == 0 &&
              cht_dpi_hold_expect(model, 3, 12608) == -1 &&
              cht_dpi_hold_expect(model, 3, 12852) == -1 &&
              cht_dpi_hold_expect(model, 3, 12853) == 1 &&
              cht_dpi_hold_expect(model, 2, 10500) == 0, $sformatf(
              "hold levels %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              cht_dpi_hold_expect(model, 3, 10006), cht_dpi_hold_expect(model, 3, 10007),
              cht_dpi_hold_expect(model, 3, 11006), cht_dpi_hold_expect(model, 3, 11007),
              cht_dpi_hold_expect(model, 3, 12606), cht_dpi_hold_expect(model, 3, 12607),
              cht_dpi_hold_expect(model, 3, 12608), cht_dpi_hold_expect(model, 3, 12852),
              cht_dpi_hold_expect(model, 3, 12853), cht_dpi_hold_expect(model, 2, 10500)));
        cht_dpi_final_check(model);
        check(cht_dpi_hold_count(model, 3) == 0 && cht_dpi_hold_count(model, 0) > 13000 * 16,
              $sformatf("hold cycles judged %0d, mismatches %0d", cht_dpi_hold_count(model, 0),
                        cht_dpi_hold_count(model, 3)));
        expect_clean(model, "hold_request from the gate list");
      end else if (planted == 1) begin
        expect_caught(model, "hold_request two cycles late");
      end else if (planted == 2) begin
        expect_caught(model, "HOLD_STATUS low while hold_request was high");
      end else begin
        expect_caught(model, "hold_request one cycle early");
      end
    end
  endtask

  // The list of the smoke test with holds in the large build. Port 1 runs
  // from 30,000 ns a cycle of 10,000 ns: entry 0 (7,000 ns) without the
  // hold bit, entry 1 (3,000 ns) with it, every gate open. Synchronized
  // time is floor(25c / 12) ns in cycle c. It first reaches 37,000 ns in
  // cycle 17,760 and 40,000 ns in cycle 19,200, so hold_request is high
  // from cycle 17,767 to 19,206. The second cycle holds from 22,567 (47,000
  // ns in 22,560) to 24,006 (50,000 ns in 24,000). Entry 0 starts in cycle
  // 14,400 and gives 0, as the wait state before it does, and the fetch of
  // entry 0 is long done, so no cycle is left free. The third run shows
  // the level low in the first hold entry and high for 4 cycles of entry 0
  // of the second cycle.
  function automatic bit hold_smoke_hand(longint unsigned c, int late, bit missing);
    longint v = longint'(c) - late;
    if (missing) return v >= 20_000 && v <= 20_003 || v >= 22_567 && v <= 24_006;
    return v >= 17_767 && v <= 19_206 || v >= 22_567 && v <= 24_006;
  endfunction

  task automatic test_preempt_hold_smoke();
    chandle          model;
    longint unsigned probe[8] = '{14_407, 17_766, 17_767, 19_206, 19_207, 22_566, 22_567, 24_007};
    int              level[8] = '{0, 0, 1, 1, 0, 0, 1, 0};

    for (int planted = 0; planted < 3; planted++) begin
      model = cht_dpi_create(1);
      for (longint unsigned c = 1; c <= 25_000; c++) begin
        if (c == 1000) begin
          table_write(model, 4, 32, 8'hFF, 7000, 0, 0, c);
          table_write(model, 4, 33, 8'hFF | HOLD_BIT, 3000, 0, 0, c);
          table_write(model, 4, 48, 30_000, 0, 10_000, 32'h11, c);
        end
        if (c == 2000) cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, c);
        cht_dpi_sync(model, c, c * 25 / 12, 1);
        cht_dpi_hold_seen(model, c, hold_smoke_hand(c, planted == 1 ? -1 : 0, planted == 2) << 1);
        foreach (probe[i])
          if (planted == 0 && c == probe[i] + 100)
            check(cht_dpi_hold_expect(model, 1, probe[i]) == level[i], $sformatf(
                  "smoke list: level %0d in cycle %0d, %0d by hand",
                  cht_dpi_hold_expect(model, 1, probe[i]), probe[i], level[i]));
      end
      if (planted == 0) begin
        cht_dpi_final_check(model);
        check(cht_dpi_hold_count(model, 1) == 0 && cht_dpi_hold_count(model, 3) == 0 &&
              cht_dpi_hold_count(model, 2) == 1440 * 2, $sformatf(
              "smoke list: %0d cycles free, %0d high, %0d mismatched", cht_dpi_hold_count(model, 1),
              cht_dpi_hold_count(model, 2), cht_dpi_hold_count(model, 3)));
        expect_clean(model, "hold_request of the smoke list");
      end else if (planted == 1) begin
        expect_caught(model, "hold_request of the smoke list one cycle early");
      end else begin
        expect_caught(model, "hold_request of the smoke list missing its first hold");
      end
    end
  endtask

  // Port 4 runs from 20,000 ns a list of 5,000 ns: entry 0 (3,000 ns) opens
  // classes 0 and 3, entry 1 (2,000 ns) opens class 3 and holds. Class 0
  // (PCP 0) is preemptable, class 3 (PCP 6) express. The frames lie in the
  // second cycle, past the 2.7 us after the list start that are exempt.
  // The preemptable frame starts at 26,400 ns, pauses for the express
  // frame from 26,600 to 27,400 ns with 20 bytes before it and 44 after it
  // (16 and 36 ns), then for the hold from 28,000 to 30,000 ns and the 10
  // cycles and 8 byte times (26 ns) plus 16 ns the MAC takes to resume, and
  // ends at 30,466 ns. The last 42 ns of the hold before 25,000 ns also
  // count, so 30,466 - 852 - 2,084 = 27,530 ns lies before the close at
  // 28,000 ns. Without the express frame it would end at 28,382 ns, which
  // is reported.
  task automatic test_preempt_gate();
    chandle model;
    int     verdict;

    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(1);
      for (longint unsigned c = 1; c <= 15500; c++) begin
        if (c == 1000) begin
          table_write(model, 7, 32, PREEMPTABLE, 0, 0, 0, c);
          table_write(model, 4, 128, 8'h09, 3000, 0, 0, c);
          table_write(model, 4, 129, 8'h08 | HOLD_BIT, 2000, 0, 0, c);
          table_write(model, 4, 144, 20_000, 0, 5000, 32'h11, c);
        end
        if (c == 2000) cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, c);
        if (c == 12500) begin
          unshaped(model, 4, 0, 1, c);
          if (!planted) unshaped(model, 4, 6, 2, c + 2);
        end
        if (c == 13150) read_channel(model, 1, 4, 1, c);
        if (c == 13260 && !planted) read_channel(model, 2, 4, 0, c);
        cht_dpi_sync(model, c, 2 * c, 1);
      end
      if (!planted) begin
        deliver(model, 2, 4, 0, 13300, 13700);
        verdict = cht_dpi_gate_frame_channel(model, 4, 0, 26_600, 27_400);
        check(verdict == 0, $sformatf("express frame in its window: %0d %s", verdict,
                                      cht_dpi_gate_text()));
      end
      deliver(model, 1, 4, 1, 13200, 15233);
      verdict = cht_dpi_gate_frame_channel(model, 4, 1, 26_400, 30_466);
      if (planted) begin
        $display("selftest: preemptable frame without its express pause, planted fault: %s",
                 cht_dpi_gate_text());
        check(verdict == 1, "planted fault: preemptable frame past its window not reported");
        check(cht_dpi_gate_text() == {"port 4 class 0 preemptable frame of 100 bytes on the ",
                                      "wire from 26400 to 30466 ns, 28382 ns without its ",
                                      "pauses, after the close at 28000 ns of every window ",
                                      "open by its first beat"}, "pauses of the planted frame");
      end else begin
        check(verdict == 0, $sformatf("preemptable frame paused by express and hold: %0d %s",
                                      verdict, cht_dpi_gate_text()));
        check(cht_dpi_channel_count(model, 3) == 1, "preemptable frame counted as gate checked");
      end
      expect_clean(model, planted ? "preemptable frame alone" : "frames of both channels");
    end
  endtask

  // Design review case at 10 Gb/s with a partner without preemption:
  // holdover 1,234 ns, a 1,518-byte preemptable frame (1,538 wire bytes,
  // 1,230.4 ns) on the wire from 18,760 ns, so Ga = 19,991 ns. An express
  // frame of 1,020 wire bytes (816 ns) checked at s = 18,900 ns, lead 0,
  // against a close at 20,000 ns starts at 19,991 ns and has a budget of
  // floor(9 x 1.25) = 11 bytes, so it is refused. Without the holdover it
  // would start at 18,900 ns with 1,375 bytes and end at 19,716 ns, while
  // the wire only frees at 19,990.4 ns. With a fragment holdover of 123 ns
  // it starts at 19,023 ns with 1,221 bytes and is admitted.
  task automatic test_preempt_start();
    longint unsigned preempt_end;
    int unsigned     g_all;
    int unsigned     start;

    preempt_end = cht_dpi_projected_end(18_760, 1538, NS_PER_BYTE_LARGE);
    g_all = int'(preempt_end >> 16) + ((preempt_end & 16'hFFFF) != 0);
    check(g_all == 19_991, $sformatf("Ga of the preemptable frame %0d, expected 19,991", g_all));

    start = cht_dpi_start_time(0, 18_900, 0, 1234, 18_000, g_all);
    check(start == 19_991, $sformatf("express start %0d, expected 19,991", start));
    check(cht_dpi_gate_budget(start, 20_000, BYTES_PER_NS_LARGE) == 11,
          "budget of 11 bytes at 19,991 ns");
    check(cht_dpi_gate_budget(start, 20_000, BYTES_PER_NS_LARGE) < 1020,
          "express frame of 1,020 wire bytes refused");
    check((cht_dpi_projected_end(start, 1020, NS_PER_BYTE_LARGE) >> 16) == 20_806,
          "express frame would end at 20,806 ns");

    start = cht_dpi_start_time(0, 18_900, 0, 0, 18_000, g_all);
    check(start == 18_900 && cht_dpi_gate_budget(start, 20_000, BYTES_PER_NS_LARGE) == 1375,
          "without holdover the express frame would be admitted");
    start = cht_dpi_start_time(0, 18_900, 0, 123, 18_000, g_all);
    check(start == 19_023 && cht_dpi_gate_budget(start, 20_000, BYTES_PER_NS_LARGE) == 1221,
          "fragment holdover admits the express frame");

    // An express frame still owed ends after Ga, the preemptable channel
    // waits for every frame of the port, and a stale projection gives way
    // to s + lead
    check(cht_dpi_start_time(0, 18_900, 50, 1234, 20_100, g_all) == 20_100,
          "express start after an express frame still owed");
    check(cht_dpi_start_time(1, 18_900, 50, 1234, 18_000, g_all) == 19_991,
          "preemptable start at Ga");
    check(cht_dpi_start_time(1, 20_100, 50, 1234, 18_000, g_all) == 20_150,
          "preemptable start at s + lead");
    check(cht_dpi_gate_budget(20_150, 20_000, BYTES_PER_NS_LARGE) == 0,
          "no budget after the close");
  endtask

  // Small build, synchronized time 2 ns per cycle. Port 1 runs from 20,000
  // ns a cycle of 40,000 ns: entry 0 (28,000 ns) opens every gate, entry 1
  // (12,000 ns) opens every gate and holds. Class 1 is preemptable. A frame
  // under the hold mask before the list starts (5,000 to 8,000 ns) and a
  // frame inside entry 0 (33,680 to 46,034 ns) lie in windows that never
  // close, and both pass. In the planted run entry 1 shuts class 1 and does
  // not hold, and the second frame runs on to 48,500 ns, 500 ns past the
  // close of entry 0 with no pause, which is reported.
  task automatic test_preempt_gate_open();
    chandle model;
    int     verdict;

    for (int planted = 0; planted < 2; planted++) begin
      model = cht_dpi_create(0);
      for (longint unsigned c = 1; c <= 24_500; c++) begin
        if (c == 1000) begin
          table_write(model, 7, 9, PREEMPTABLE, 0, 0, 0, c);
          table_write(model, 4, 32, 8'hFF, 28_000, 0, 0, c);
          table_write(model, 4, 33, planted ? 8'hFD : 8'hFF | HOLD_BIT, 12_000, 0, 0, c);
          table_write(model, 4, 48, 20_000, 0, 40_000, 32'h11, c);
        end
        if (c == 2000) cht_dpi_apb_write(model, COMMAND, COMMAND_SWAP, c);
        if (c == 2100) unshaped(model, 1, 2, 1, c);
        if (c == 2200) read_channel(model, 1, 1, 1, c);
        if (c == 16_000) unshaped(model, 1, 2, 2, c);
        if (c == 16_400) read_channel(model, 2, 1, 1, c);
        cht_dpi_sync(model, c, 2 * c, 1);
      end

      deliver(model, 1, 1, 1, 2500, 4000);
      verdict = cht_dpi_gate_frame_channel(model, 1, 1, 5000, 8000);
      check(verdict == 0, $sformatf("preemptable frame under the hold mask: %0d %s", verdict,
                                    cht_dpi_gate_text()));
      deliver(model, 2, 1, 1, 16_840, planted ? 24_250 : 23_017);
      verdict = cht_dpi_gate_frame_channel(model, 1, 1, 33_680, planted ? 48_500 : 46_034);
      if (planted) begin
        check(verdict == 1, "planted fault: preemptable frame past entry 0 not reported");
        check(cht_dpi_gate_text() == {"port 1 class 1 preemptable frame of 100 bytes on the ",
                                      "wire from 33680 to 48500 ns, 48500 ns without its ",
                                      "pauses, after the close at 48000 ns of every window ",
                                      "open by its first beat"}, $sformatf(
              "text of the frame past entry 0: %s", cht_dpi_gate_text()));
        expect_clean(model, "preemptable frame past the close of entry 0");
      end else begin
        check(verdict == 0, $sformatf("preemptable frame in a window open in every entry: %0d %s",
                                      verdict, cht_dpi_gate_text()));
        check(cht_dpi_channel_count(model, 3) == 2, "both preemptable frames counted as passed");
        expect_clean(model, "preemptable frames in windows that never close");
      end
    end
  endtask

  // A 1,518-byte preemptable frame dequeued at s = 50,000 ns, with lead 0,
  // during a hold that lasts until s = 60,000 ns, s gaining 2 ns per cycle.
  // While held Xa keeps its distance from s, so at the release the frame's
  // 1,230.4 ns are still counted. Without the hold rule Xa goes stale at
  // 51,232 ns and is set to s, and the frame is lost.
  task automatic test_preempt_projection();
    longint unsigned duration = 1538 * longint'(NS_PER_BYTE_LARGE);
    longint unsigned held;
    longint unsigned free_running;
    int unsigned     s = 50_000;

    held = cht_dpi_projection_step(0, s - 2, s, 1, 1, s, duration);
    check(held == (longint'(s) << 16) + duration, "dequeue from a stale projection");
    free_running = held;
    while (s < 60_000) begin
      held         = cht_dpi_projection_step(held, s, s + 2, 1, 0, 0, 0);
      free_running = cht_dpi_projection_step(free_running, s, s + 2, 0, 0, 0, 0);
      s += 2;
    end
    check(held - (longint'(s) << 16) == duration, $sformatf(
          "held frame counted at the release: Xa - s = %0d / 65536 ns", held - (longint'(s) << 16)));
    check(free_running == longint'(s) << 16, "projection without the hold rule set to s");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    checks   = 0;
    failures = 0;
    test_crc();
    test_filter();
    test_editor();
    test_share();
    test_buffer();
    test_pool_delay();
    test_order();
    test_swap_window();
    test_priority();
    test_registers();
    test_regulator();
    test_select_algorithms();
    test_select_tables();
    test_select_past_start();
    test_select_past_limit();
    test_select_swap_limit();
    test_select_statistics();
    test_byte_limit();
    test_time_base();
    test_preempt_channels();
    test_preempt_registers();
    test_preempt_hold();
    test_preempt_hold_smoke();
    test_preempt_gate();
    test_preempt_gate_open();
    test_preempt_start();
    test_preempt_projection();
    if (failures != 0) begin
      $display("TEST FAILED checks=%0d failures=%0d", checks, failures);
      $fatal(1, "model self-test failed");
    end
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
