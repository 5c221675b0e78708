// =============================================================================
// cht_tb_tests_ingress.sv : ingress rules checked at the top level
// =============================================================================

class cht_tb_tests_ingress extends cht_tb_tests_egress;

  function new(virtual cht_tb_if vif, cht_cfg_t cfg, string build, string test_name,
               int unsigned seed, cht_tb_frame_lib lib);
    super.new(vif, cfg, build, test_name, seed, lib);
  endfunction

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  // irq follows IRQ_STATUS and IRQ_ENABLE within 2 core cycles of a change,
  // and the change comes before the APB write completes
  task expect_irq(bit wanted, string when);
    wait_cycles(3);
    check(vif.irq === wanted, $sformatf("irq %b %s, expected %0d", vif.irq, when, wanted));
  endtask

  task expect_irq_status(int unsigned wanted, string when);
    int unsigned data;
    apb_read("IRQ_STATUS", 0, data);
    check(data == wanted, $sformatf("IRQ_STATUS 0x%08h %s, expected 0x%08h", data, when, wanted));
  endtask

  function cht_tb_frame plain_frame(int unsigned stream, int unsigned ingress, int unsigned egress,
                                    int unsigned length, int expect_reason);
    cht_tb_frame frame = shaped_frame(stream, ingress, egress, length);
    frame.expect_reason = expect_reason;
    return frame;
  endfunction

  // ===========================================================================
  // Unshaped frames and regulator numbers beyond the build
  // ===========================================================================
  // An unshaped stream names a regulator that a shaped stream also uses, with
  // a damper whose delta every frame exceeds. Its frames must pass untouched,
  // leave the bucket and group times as the shaped frames set them and report
  // no late tag. A shaped stream then names regulator CFG.streams + 9, which
  // the small build does not have, so its frames take no regulator although
  // regulator 9 would discard them. The large build has every 12-bit number,
  // so there the stream names the last regulator, with the same settings.

  localparam int unsigned INGRESS_SHAPED = 0;  // latency class 0
  localparam int unsigned INGRESS_BEYOND = 4;  // latency class 0
  localparam int unsigned INGRESS_NEAR = 8;  // latency class 0
  localparam int unsigned INGRESS_UNSHAPED = SHAPED_STREAMS;
  localparam int unsigned SHARED_REGULATOR = 7;
  localparam int unsigned TIGHT_REGULATOR = 9;

  task test_ingress_unshaped_regulated();
    int unsigned egress = 2;
    int unsigned ingress = 1;
    int unsigned queue = shaper_queue(egress, ingress, 0);
    int unsigned beyond = cfg.streams < 4096 ? cfg.streams + TIGHT_REGULATOR : cfg.streams - 1;
    bit          aliased = beyond >= cfg.streams;
    int unsigned bet;
    int unsigned ge;
    int unsigned value;
    int unsigned stat[4];
    int unsigned residence_before;
    bit          known;

    default_streams();
    regulate_stream(INGRESS_SHAPED, SHARED_REGULATOR, 4 * RATE_ONE, 1000, 3000, 0);
    regulate_stream(INGRESS_UNSHAPED, SHARED_REGULATOR, 4 * RATE_ONE, 1000, 3000, 1);
    regulate_stream(INGRESS_NEAR, TIGHT_REGULATOR, 4 * RATE_ONE, 64, 100, 0);
    regulate_stream(INGRESS_BEYOND, beyond, 4 * RATE_ONE, 64, 100, 0);
    if (aliased) regulator_cfg.delete(beyond);
    set_delta(egress, 0, 10);
    set_link_delay(ingress, 0);
    bring_up();
    set_edit_mode(egress, EDIT_INSERT);

    // Shaped frames set a known bucket and group time
    for (int i = 0; i < 3; i++) queue_frame(plain_frame(INGRESS_SHAPED, ingress, egress, 500, 0));
    drain(100_000);
    reg_state(0, SHARED_REGULATOR, bet);
    reg_state(1, queue, ge);
    void'(sb.regulator_state(0, SHARED_REGULATOR, known));
    check(known, "bucket time of the shared regulator unknown to the model");

    // Unshaped frames, regulated and damped in the entry, all delivered
    for (int i = 0; i < 24; i++)
      queue_frame(plain_frame(INGRESS_UNSHAPED, ingress, egress, 500, 0));
    drain(200_000);
    reg_state(0, SHARED_REGULATOR, value);
    check(value == bet, $sformatf("unshaped frames moved the bucket time from %0d to %0d", bet,
                                  value));
    reg_state(1, queue, value);
    check(value == ge, $sformatf("unshaped frames moved the group time from %0d to %0d", ge, value
          ));
    table_read(TBL_STAT_SQ, queue, stat);
    check(stat[2] == 0, $sformatf("%0d late tags counted on shaper queue %0d", stat[2], queue));

    // The shaped stream sees the bucket the shaped frames left
    for (int i = 0; i < 3; i++) queue_frame(plain_frame(INGRESS_SHAPED, ingress, egress, 500, -1));
    drain(100_000);

    // One frame fills the bucket of the tight regulator
    queue_frame(plain_frame(INGRESS_NEAR, ingress + 1, egress, 64, 0));
    drain(100_000);
    reg_state(0, TIGHT_REGULATOR, bet);
    void'(sb.regulator_state(0, TIGHT_REGULATOR, known));
    check(known, "bucket time of the tight regulator unknown to the model");

    // Back to back on a fresh shaper queue. Regulator 9 or the last one would
    // pass the first frame and hold the next one 1,744 ticks past its
    // arrival, beyond the residence time of 100 ticks.
    residence_before = reason_count[DROP_RESIDENCE];
    for (int i = 0; i < 6; i++)
      queue_frame(plain_frame(
                  INGRESS_BEYOND, ingress + 2, egress, 500, aliased || i == 0 ? 0 : DROP_RESIDENCE));
    drain(100_000);
    check(reason_count[DROP_RESIDENCE] - residence_before == (aliased ? 0 : 5), $sformatf(
          "%0d residence discards on regulator %0d", reason_count[DROP_RESIDENCE] -
          residence_before, beyond));
    reg_state(0, TIGHT_REGULATOR, value);
    if (aliased)
      check(value == bet, $sformatf(
            "frames of regulator %0d moved regulator %0d from %0d to %0d",
            beyond,
            TIGHT_REGULATOR,
            bet,
            value
            ));
    else reg_state(0, beyond, value);
    $display("regulator %0d named by stream %0d, %s build has %0d regulators", beyond,
             INGRESS_BEYOND, build, cfg.streams);
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Time load and capture in one COMMAND write
  // ===========================================================================
  // A write that sets TIME_LOAD and CAPTURE while a descriptor is held is
  // refused whole, so neither command is issued, even with intake disabled.
  // Once the block is idle the same write loads local time, and the capture
  // of that cycle records the local time from before the load.

  localparam int unsigned LOAD_DISTANCE = 32'h4000_0000;

  task read_sync_capture(output longint unsigned captured);
    int unsigned data;
    apb_read("CAPTURE_SYNC_LOW", 0, data);
    captured = data;
    apb_read("CAPTURE_SYNC_HIGH", 0, data);
    captured |= longint'(data) << 32;
  endtask

  task test_ingress_command_pair();
    int unsigned     both = cht_tb_const("COMMAND_TIME_LOAD") | cht_tb_const("COMMAND_CAPTURE");
    int unsigned     idle = cht_tb_const("STATUS_IDLE");
    int unsigned     data;
    int unsigned     captured_before;
    int unsigned     now_before;
    int unsigned     now_after;
    int unsigned     load_value;
    longint unsigned sync_before;
    longint unsigned sync_after;
    longint unsigned sync_captured;
    longint unsigned sync_first;
    longint unsigned start;

    bring_up();
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_CAPTURE"));
    apb_read("CAPTURE_LOCAL", 0, captured_before);
    read_sync_capture(sync_first);

    // One shaped frame held 6,000 ticks ahead keeps a descriptor
    begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, 1, 3);
      spec.stream        = 0;
      spec.length_max    = 256;
      spec.proc_lead     = 6000;
      spec.expect_reason = 0;
      queue_frame(make_frame(spec));
    end
    start = cycle;
    while (accepted_count == 0) begin
      @(posedge vif.clk);
      if (cycle - start > 20_000) fail("held frame not accepted");
    end
    wait_cycles(64);
    apb_write("CONTROL", 0, 0);
    apb_expect("FREE_COUNT", 0, cfg.descriptors - 1);
    apb_read("STATUS", 0, data);
    check((data & idle) == 0, $sformatf("STATUS 0x%08h idle with a descriptor held", data));

    // Refused whole
    apb_read("NOW", 0, now_before);
    load_value = now_before + LOAD_DISTANCE;
    apb_write("TIME_LOAD_VALUE", 0, load_value);
    apb_write("COMMAND", 0, both, 1);
    apb_read("NOW", 0, now_after);
    check(now_after - now_before < 20_000, $sformatf(
          "NOW went from 0x%08h to 0x%08h across a refused time load of 0x%08h",
          now_before,
          now_after,
          load_value
          ));
    apb_expect("CAPTURE_LOCAL", 0, captured_before);
    read_sync_capture(sync_captured);
    check(sync_captured == sync_first, $sformatf(
          "CAPTURE_SYNC moved from 0x%016h to 0x%016h on a refused write", sync_first,
          sync_captured));
    apb_expect("TIME_LOAD_VALUE", 0, load_value);

    // Idle once the frame has left
    drain(100_000);
    apb_expect("FREE_COUNT", 0, cfg.descriptors);
    apb_read("STATUS", 0, data);
    check((data & idle) != 0, $sformatf("STATUS 0x%08h not idle after the drain", data));

    // Accepted, with the capture from before the load
    apb_read("NOW", 0, now_before);
    load_value = now_before + LOAD_DISTANCE;
    apb_write("TIME_LOAD_VALUE", 0, load_value);
    sync_before = vif.sync_time;
    start       = cycle;
    apb_write("COMMAND", 0, both);
    sync_after = vif.sync_time;
    apb_read("NOW", 0, now_after);
    check(now_after - load_value < 2000, $sformatf(
          "NOW reads 0x%08h after loading 0x%08h", now_after, load_value));
    apb_read("CAPTURE_LOCAL", 0, data);
    check(data - now_before <= 32'(cycle - start) + 2000, $sformatf(
          "CAPTURE_LOCAL 0x%08h is not local time before the load (NOW 0x%08h, loaded 0x%08h)",
          data,
          now_before,
          load_value
          ));
    read_sync_capture(sync_captured);
    check(sync_captured >= sync_before && sync_captured <= sync_after, $sformatf(
          "CAPTURE_SYNC 0x%016h outside 0x%016h to 0x%016h", sync_captured, sync_before, sync_after
          ));
    apb_expect("CAPTURE_SYNC_VALID", 0, 1);

    // Traffic after the load
    last_key.delete();
    apb_write("CONTROL", 0, cht_tb_const("CONTROL_INTAKE_ENABLE"));
    queue_random(2 * P, 600, 10, 200);
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Drop interrupt selection, masking and counter wrap
  // ===========================================================================
  // Each of the five filter reasons is selected alone in IRQ_DROP_SELECT,
  // and one frame of every reason follows. The DROP flag must rise at the
  // selected one and not before. The flag is then cleared and raised again,
  // masked and unmasked, and a drop counter wraps from all ones.

  localparam int unsigned IRQ_STREAM_PCP = 40;  // priority 5 checked
  localparam int unsigned IRQ_STREAM_OFF = 41;  // written with enable 0
  localparam int unsigned IRQ_STREAM_SDU = 42;  // largest SDU 200 bytes
  localparam int unsigned IRQ_CLASS_PORT = 2;

  function cht_tb_frame reason_frame(int unsigned reason);
    frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, 1, 0);
    cht_tb_frame frame;
    spec.length_max    = 600;
    spec.expect_reason = reason;
    case (reason)
      DROP_STREAM: begin
        spec.stream_valid = 1;
        spec.stream       = IRQ_STREAM_OFF;
      end
      DROP_PRIORITY: begin
        spec.stream_valid = 1;
        spec.stream       = IRQ_STREAM_PCP;
        spec.pcp          = 2;
      end
      DROP_OVERSIZE: begin
        spec.stream_valid = 1;
        spec.stream       = IRQ_STREAM_SDU;
        spec.length_min   = 300;
        spec.length_max   = 1514;
      end
      DROP_CLASS_MAP: begin
        spec.egress = IRQ_CLASS_PORT;
        spec.pcp    = 7;
      end
      default: ;
    endcase
    frame = make_frame(spec);
    if (reason == DROP_MALFORMED) frame.desc.length = len_t'(60);
    return frame;
  endfunction

  task drop_one(int unsigned reason);
    queue_frame(reason_frame(reason));
    drain(20_000);
  endtask

  task test_ingress_irq();
    int unsigned irq_drop = cht_tb_const("IRQ_DROP");
    int unsigned irq_table = cht_tb_const("IRQ_TABLE_DONE");
    int unsigned all = cht_tb_const("IRQ_ALL");
    int unsigned data;
    stream_cfg_t entry;

    default_streams();
    entry                       = stream_plain(0, 0);
    entry.pcp_check             = 1;
    entry.pcp                   = 5;
    stream_cfg[IRQ_STREAM_PCP]  = entry;
    entry                       = stream_plain(0, 0);
    entry.enable                = 0;
    stream_cfg[IRQ_STREAM_OFF]  = entry;
    entry                       = stream_plain(0, 0);
    entry.max_sdu               = 200;
    stream_cfg[IRQ_STREAM_SDU]  = entry;
    priority_check.expect_nothing(
        "every frame of the test is discarded, so none is dequeued");
    bring_up();
    apb_write("PORT_PCP_TC_MAP", IRQ_CLASS_PORT, (cht_tb_const("PORT_PCP_TC_MAP_RESET"
              ) & ~32'hE0_0000) | (6 << 21));

    // One reason selected at a time, the flag alone enabled
    apb_write("IRQ_ENABLE", 0, irq_drop);
    for (int selected = DROP_MALFORMED; selected <= DROP_CLASS_MAP; selected++) begin
      bit raised = 0;
      apb_write("IRQ_DROP_SELECT", 0, 1 << selected);
      apb_expect("IRQ_DROP_SELECT", 0, 1 << selected);
      apb_write("IRQ_STATUS", 0, all);
      expect_irq_status(0, $sformatf("after the clear with reason %0d selected", selected));
      expect_irq(0, "after the clear");
      for (int reason = DROP_MALFORMED; reason <= DROP_CLASS_MAP; reason++) begin
        drop_one(reason);
        raised |= reason == selected;
        expect_irq_status(raised ? irq_drop : 0, $sformatf(
                          "after a drop of reason %0d with reason %0d selected", reason, selected));
        expect_irq(raised, $sformatf("after a drop of reason %0d", reason));
      end
    end

    // Reset selection, a write of 0 keeps the flag, a 1 clears it
    apb_write("IRQ_DROP_SELECT", 0, cht_tb_const("IRQ_DROP_SELECT_RESET"));
    apb_write("IRQ_STATUS", 0, 0);
    expect_irq_status(irq_drop, "after writing 0");
    expect_irq(1, "after writing 0");
    apb_write("IRQ_STATUS", 0, irq_drop);
    expect_irq_status(0, "after the clear");
    expect_irq(0, "after the clear");
    drop_one(DROP_OVERSIZE);
    expect_irq_status(irq_drop, "raised again");
    expect_irq(1, "raised again");

    // Masked and unmasked with the flag held
    apb_write("IRQ_ENABLE", 0, all & ~irq_drop);
    expect_irq(0, "with DROP masked");
    expect_irq_status(irq_drop, "while masked");
    apb_write("IRQ_ENABLE", 0, irq_drop);
    expect_irq(1, "with DROP unmasked");

    // TABLE_DONE at the end of a window read
    apb_write("IRQ_STATUS", 0, all);
    apb_write("IRQ_ENABLE", 0, irq_table);
    expect_irq(0, "before the table read");
    expect_entry_zero(TBL_STREAM, IRQ_STREAM_PCP, "in the shadow bank, never written");
    expect_irq_status(irq_table, "after a table read");
    expect_irq(1, "after a table read");
    apb_write("IRQ_STATUS", 0, irq_table);
    expect_irq(0, "after TABLE_DONE was cleared");

    // Counter wrap, then the tally is written back for the final check
    apb_write("DROP_COUNT", DROP_STREAM, 32'hFFFF_FFFF);
    drop_one(DROP_STREAM);
    apb_expect("DROP_COUNT", DROP_STREAM, 0);
    apb_write("DROP_COUNT", DROP_STREAM, reason_count[DROP_STREAM]);
    finish_test(100_000);
  endtask

  // ===========================================================================
  // Tables after a core reset, and window errors
  // ===========================================================================
  // Both banks of the stream, regulator, damper and meter tables and of the
  // buffer thresholds are filled, and traffic runs. The window refuses the
  // absent table numbers, returns the reserved stream bits as 0 and changes
  // nothing on a write of TBL_REG_STATE. After a core reset alone every
  // register holds its reset value and both banks of every table read 0, so
  // a stream that was enabled drops its frames with reason stream.

  localparam int unsigned WINDOW_STREAM = 100;
  localparam int unsigned RESET_METER = 3;

  int unsigned reset_meter_words[3][4] = '{
      '{32'h0000_0014, 0, 32'h5555_5555, 0},
      '{32'h0000_0100, 32'h0000_0540, 0, 0},
      '{32'h0000_0200, 32'h0000_0580, 0, 0}
  };

  task expect_entry_zero(int unsigned table_id, int unsigned index, string when);
    int unsigned data[4];
    table_read(table_id, index, data);
    check(data[0] == 0 && data[1] == 0 && data[2] == 0 && data[3] == 0, $sformatf(
          "table %0d entry %0d %s reads 0x%08h_%08h_%08h_%08h",
          table_id,
          index,
          when,
          data[3],
          data[2],
          data[1],
          data[0]
          ));
  endtask

  task expect_tables_clear(string when);
    int unsigned streams[5] = '{0, 3, SHAPED_STREAMS, SHAPED_STREAMS + UNSHAPED_STREAMS - 1,
                                WINDOW_STREAM};
    foreach (streams[i]) expect_entry_zero(TBL_STREAM, streams[i], when);
    foreach (regulator_cfg[index]) expect_entry_zero(TBL_REGULATOR, index, when);
    expect_entry_zero(TBL_DAMPER, 3, when);
    expect_entry_zero(TBL_DAMPER, 4 * (P - 1) + 3, when);
    expect_entry_zero(TBL_DAMPER, DAMPER_LINK_BASE, when);
    expect_entry_zero(TBL_DAMPER, DAMPER_LINK_BASE + P - 1, when);
    for (int part = 0; part < 3; part++)
      expect_entry_zero(TBL_METER_CFG, 4 * RESET_METER + part, when);
    for (int c = 0; c < NUM_TC; c++)
      apb_expect("CLASS_MIN", c, cht_tb_const("CLASS_MIN_RESET"));
    for (int p = 0; p < P; p++) apb_expect("PORT_MIN", p, cht_tb_const("PORT_MIN_RESET"));
    apb_expect("ALPHA", 0, cht_tb_const("ALPHA_RESET"));
    apb_expect("MARKED_ALPHA", 0, cht_tb_const("MARKED_ALPHA_RESET"));
  endtask

  // Meter WINDOW_METER with every field at a legal all-ones value (k of 25,
  // far offset 32, period 5) and every reserved bit written as 1
  localparam int unsigned WINDOW_METER = 5;

  task check_meter_reserved();
    logic [63:0]  half_written;
    logic [63:0]  half_wanted;
    logic [127:0] general_wanted;
    int unsigned  written[4];
    int unsigned  data[4];

    general_wanted = '0;
    general_wanted[0] = 1'b1;
    general_wanted[1] = 1'b1;
    general_wanted[6:2] = 5'd25;
    general_wanted[36:7] = '1;
    general_wanted[95:64] = '1;
    written = '{general_wanted[31:0], general_wanted[63:32] | 32'hFFFF_FFE0, 32'hFFFF_FFFF,
                32'hFFFF_FFFF};
    table_write(TBL_METER_CFG, 4 * WINDOW_METER, written);
    table_read(TBL_METER_CFG, 4 * WINDOW_METER, data);
    for (int word = 0; word < 4; word++)
      check(data[word] == general_wanted[32*word+:32], $sformatf(
            "meter %0d index 0 word %0d reads 0x%08h, expected 0x%08h",
            WINDOW_METER,
            word,
            data[word],
            general_wanted[32*word+:32]
            ));

    half_wanted        = '0;
    half_wanted[43:0]  = '1;
    half_wanted[49:44] = 6'd0;
    half_wanted[55:50] = 6'd32;
    half_wanted[56]    = 1'b1;
    half_wanted[57]    = 1'b1;
    half_wanted[60:58] = 3'd5;
    half_written       = half_wanted | 64'hE000_0000_0000_0000;
    for (int part = 1; part < 3; part++) begin
      written = '{half_written[31:0], half_written[63:32], half_written[31:0], half_written[63:32]};
      table_write(TBL_METER_CFG, 4 * WINDOW_METER + part, written);
      table_read(TBL_METER_CFG, 4 * WINDOW_METER + part, data);
      for (int word = 0; word < 4; word++)
        check(data[word] == half_wanted[32*(word%2)+:32], $sformatf(
              "meter %0d index %0d word %0d reads 0x%08h, expected 0x%08h",
              WINDOW_METER,
              part,
              word,
              data[word],
              half_wanted[32*(word%2)+:32]
              ));
    end

    table_write(TBL_METER_CFG, 4 * WINDOW_METER + 3, '{32'hFFFF_FFFF, 32'hFFFF_FFFF,
                                                       32'hFFFF_FFFF, 32'hFFFF_FFFF});
    expect_entry_zero(TBL_METER_CFG, 4 * WINDOW_METER + 3, "after a write of all ones");
  endtask

  task write_reset_meter();
    for (int part = 0; part < 3; part++)
      table_write(TBL_METER_CFG, 4 * RESET_METER + part, reset_meter_words[part]);
  endtask

  task test_ingress_tables_reset();
    int unsigned     data;
    int unsigned     words[4];
    int unsigned     ones[4] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    int unsigned     state;
    longint unsigned swap_cycles;
    longint unsigned discards_before;
    bit              known;

    default_streams();
    for (int s = 0; s < 4; s++)
      regulate_stream(s, 20 + s, RATE_ONE, 3000, 400_000, s == 3);
    for (int p = 0; p < P; p++) begin
      set_delta(p, 3, 5000);
      set_link_delay(p, 3);
    end
    for (int c = 0; c < NUM_TC; c++) class_min_cfg[c] = 4;
    for (int p = 0; p < P; p++) port_min_cfg[p] = 16;
    alpha_cfg          = 32'h1111_1111;
    thresholds_changed = 1;
    bring_up();
    apb_write("MARKED_ALPHA", 0, 32'hEEEE_EEEE);
    write_reset_meter();

    // The same contents in the other bank
    commit_config();
    apb_write("MARKED_ALPHA", 0, 32'hEEEE_EEEE);
    write_reset_meter();
    apb_write("SCRATCH", 0, 32'h5A5A_0001);
    apb_write("IRQ_DROP_SELECT", 0, 32'h0000_0F00);
    apb_write("MAX_FRAME", 0, 1600);
    max_frame = 1600;
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);
    apb_write("PORT_BYTE_LIMIT", P - 1, 400);
    apb_write("PORT_TC_SHAPED", 1, 32'h0000_00F1);
    apb_write("TIME_LOAD_VALUE", 0, 32'h1234_5678);
    queue_random(3 * P, 1514, 20, 300);
    drain(400_000);

    // Absent tables refused, TBL_SELECT kept
    apb_write("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    for (int table_id = 12; table_id < 16; table_id++) begin
      apb_write("TBL_SELECT", 0, table_id, 1);
      apb_expect("TBL_SELECT", 0, cht_tb_const("TABLE_STREAM"));
    end

    // Every field bit of a stream entry, and reserved meter bits ignored
    table_write(TBL_STREAM, WINDOW_STREAM, '{32'hFFFF_FFFF, 32'h3FFF_FFFF, 0, 0});
    table_read(TBL_STREAM, WINDOW_STREAM, words);
    check(words[0] == 32'hFFFF_FFFF && words[1] == 32'h3FFF_FFFF && words[2] == 0 && words[3] == 0,
          $sformatf("stream entry with every field at all ones reads 0x%08h_%08h_%08h_%08h",
                    words[3], words[2], words[1], words[0]));
    apb_expect("TBL_STATUS", 0, 0);
    check_meter_reserved();

    // A write of TBL_REG_STATE is answered and changes nothing. A frame of
    // stream 0 first gives regulator 20 a time that has not expired, because
    // the sweep may replace an expired one between the two reads.
    queue_frame(plain_frame(0, 1, 3, 200, 0));
    drain(100_000);
    reg_state(0, 20, state);
    void'(sb.regulator_state(0, 20, known));
    check(known, "bucket time of regulator 20 unknown to the model");
    table_write(TBL_REG_STATE, 20, ones);
    reg_state(0, 20, data);
    check(data == state, $sformatf("TBL_REG_STATE write moved BET of regulator 20 from %0d to %0d",
                                   state, data));

    // Core reset alone, with frames waiting far ahead
    apb_write("PRESCALE", 0, 3);
    for (int i = 0; i < 16; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, i % P, (i + 1) % P);
      spec.proc_lead = 50_000;
      queue_frame(make_frame(spec));
    end
    while (live.size() < 8) @(posedge vif.clk);
    core_reset_assert();
    send_queue.delete();
    reset_bookkeeping();
    wait_pclk(6);
    core_reset_release();
    wait_init();

    // Registers
    check_identity();
    apb_read("STATUS", 0, data);
    check((data & cht_tb_const("STATUS_ACTIVE_BANK")) == 0 &&
          (data & cht_tb_const("STATUS_SWAP_PENDING")) == 0, $sformatf(
          "STATUS reads 0x%08h after the core reset", data));
    apb_expect("SCRATCH", 0, 0);
    apb_expect("PRESCALE", 0, cht_tb_const("PRESCALE_RESET"));
    apb_expect("TIME_LOAD_VALUE", 0, 0);
    apb_expect("IRQ_STATUS", 0, 0);
    apb_expect("IRQ_ENABLE", 0, 0);
    apb_expect("IRQ_DROP_SELECT", 0, cht_tb_const("IRQ_DROP_SELECT_RESET"));
    apb_expect("TBL_SELECT", 0, 0);
    apb_expect("TBL_INDEX", 0, 0);
    for (int word = 0; word < 4; word++) apb_expect("TBL_DATA", word, 0);
    apb_expect("TBL_STATUS", 0, 0);
    for (int r = 0; r < NUM_DROP_REASONS; r++) apb_expect("DROP_COUNT", r, 0);
    for (int p = 0; p < P; p++) begin
      apb_expect("PORT_EDIT_MODE", p, cht_tb_const("EDIT_TRANSPARENT"));
      apb_expect("PORT_PCP_TC_MAP", p, cht_tb_const("PORT_PCP_TC_MAP_RESET"));
      apb_expect("PORT_LC_TC_MAP", p, cht_tb_const("PORT_LC_TC_MAP_RESET"));
      apb_expect("PORT_TC_SHAPED", p, cht_tb_const("PORT_TC_SHAPED_RESET"));
      apb_expect("PORT_BYTE_LIMIT", p, cht_tb_const("PORT_BYTE_LIMIT_RESET"));
    end

    // Both banks of every table, and streams that were enabled
    discards_before = discarded_count;
    expect_tables_clear("in bank 1 after the core reset");
    for (int s = 0; s < SHAPED_STREAMS + UNSHAPED_STREAMS; s += 5) begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, s % P, (s + 3) % P);
      spec.stream_valid  = 1;
      spec.stream        = s;
      spec.expect_reason = DROP_STREAM;
      queue_frame(make_frame(spec));
    end
    drain(100_000);
    swap_banks(swap_cycles);
    expect_tables_clear("in bank 0 after the core reset");
    for (int s = 2; s < SHAPED_STREAMS + UNSHAPED_STREAMS; s += 5) begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, s % P, (s + 3) % P);
      spec.stream_valid  = 1;
      spec.stream        = s;
      spec.expect_reason = DROP_STREAM;
      queue_frame(make_frame(spec));
    end
    drain(100_000);
    check(reason_count[DROP_STREAM] == 10 && discarded_count - discards_before == 10,
          "enabled streams did not drop with reason stream after the core reset");

    // Working again once written
    apb_write("TAG_ETHERTYPE", 0, lib.tag_ethertype);
    tag_ethertype = lib.tag_ethertype;
    commit_config();
    queue_random(2 * P, 1514, 20, 300);
    finish_test(400_000);
  endtask

  // ===========================================================================
  // Intake disabled
  // ===========================================================================
  // desc_ready follows a CONTROL write at most one clk cycle after the
  // transfer ends (interface specification, section 3.3.2), so it is checked
  // low in every core cycle from the first clk edge after the write of 0
  // until the write of 1 begins. Descriptors wait at the port with desc_valid
  // high meanwhile.

  localparam int unsigned INTAKE_STREAM = SHAPED_STREAMS + 1;  // unshaped
  localparam int unsigned INTAKE_WATCH = 2_000;  // cycles watched with a descriptor offered
  localparam int unsigned HELD_FRAMES = 4;
  localparam int unsigned HELD_LEAD = 20_000;  // ticks, keeps a descriptor in a shaper queue
  localparam int unsigned ADMIT_CYCLES = 1_000;  // ample time from intake to admission
  localparam int unsigned LOAD_STEP = 32'h0010_0000;

  // Port whose classes 3 and 7 change kind while the block is idle
  localparam int unsigned SWITCH_PORT = 3;
  localparam int unsigned SWITCH_STREAM = 4;  // shaped, latency class 0
  localparam int unsigned SWITCH_TC_SHAPED = 32'h78;  // classes 3 to 6
  localparam int unsigned SWITCH_LC_TC_MAP = 3 | (6 << 3) | (5 << 6) | (4 << 9);

  bit              intake_off;
  longint unsigned intake_off_cycles;
  longint unsigned intake_offered_cycles;

  task intake_monitor();
    forever begin
      @(posedge vif.clk);
      if (!intake_off) continue;
      intake_off_cycles++;
      if (vif.desc_valid === 1'b1) intake_offered_cycles++;
      if (vif.desc_ready !== 1'b0)
        fail($sformatf(
             "desc_ready %b with intake disabled (desc_valid %b, %0d cycles after the write of 0)",
             vif.desc_ready,
             vif.desc_valid,
             intake_off_cycles
             ));
    end
  endtask

  task intake_disable();
    apb_write("CONTROL", 0, 0);
    @(posedge vif.clk);
    intake_off = 1;
  endtask

  task intake_enable();
    intake_off = 0;
    apb_write("CONTROL", 0, cht_tb_const("CONTROL_INTAKE_ENABLE"));
  endtask

  task expect_idle(bit wanted, string when);
    int unsigned data;
    apb_read("STATUS", 0, data);
    check((data & cht_tb_const("STATUS_INIT_DONE")) != 0 &&
          ((data & cht_tb_const("STATUS_IDLE")) != 0) == wanted, $sformatf(
          "STATUS 0x%08h %s, expected idle %0d", data, when, wanted));
  endtask

  // Every accepted frame delivered or discarded, the one offered at the port aside
  task wait_accepted_done(longint unsigned limit);
    longint unsigned start = cycle;
    while (live.size() > (presenting != null) || !pbuf.idle() || !mac_idle()) begin
      @(posedge vif.clk);
      if (cycle - start > limit)
        fail($sformatf(
             "%0d accepted frames still in flight %0d cycles after intake was disabled",
             live.size() - (presenting != null),
             limit
             ));
    end
  endtask

  // Descriptors stay at the port for a while and none is taken
  task watch_held(string when);
    longint unsigned accepted_before = accepted_count;
    longint unsigned offered_before = intake_offered_cycles;
    wait_cycles(INTAKE_WATCH);
    check(accepted_count == accepted_before && presenting != null &&
          intake_offered_cycles - offered_before >= INTAKE_WATCH - 1, $sformatf(
          "%s: %0d descriptors taken, %0d of %0d cycles offered", when,
          accepted_count - accepted_before, intake_offered_cycles - offered_before, INTAKE_WATCH));
  endtask

  function int unsigned switch_pcp_map();
    int unsigned map = cht_tb_const("PORT_PCP_TC_MAP_RESET");
    map &= ~(32'h3F << 18);
    return map | (7 << 18) | (7 << 21);
  endfunction

  function cht_tb_frame switch_frame(bit shaped, int unsigned pcp, int unsigned ingress);
    frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, ingress, SWITCH_PORT);
    spec.length_max    = 600;
    spec.expect_reason = 0;
    if (shaped) begin
      spec.stream_valid = 1;
      spec.stream       = SWITCH_STREAM;
    end else spec.pcp = pcp;
    return make_frame(spec);
  endfunction

  task test_intake_disable();
    cht_tb_frame     held         [HELD_FRAMES];
    int unsigned     held_admitted;
    int unsigned     data;
    int unsigned     now_before;
    int unsigned     load_value;
    int unsigned     rdata;
    bit              error;
    bit              aborted;
    longint unsigned accepted_before;
    longint unsigned delivered_before;
    longint unsigned traffic_start;
    longint unsigned start;
    int unsigned     total;
    int unsigned     waiting;

    bring_up();
    fork
      intake_monitor();
    join_none

    // Empty but not idle, because intake is enabled
    expect_idle(0, "with intake enabled and every descriptor free");
    apb_read("NOW", 0, now_before);
    apb_write("TIME_LOAD_VALUE", 0, now_before + LOAD_STEP);
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_TIME_LOAD"), 1);
    apb_read("NOW", 0, data);
    check(data - now_before < 20_000, $sformatf(
          "NOW went from 0x%08h to 0x%08h across a time load refused with intake enabled",
          now_before, data));

    // One unshaped stream offered with intake off
    intake_disable();
    apb_expect("CONTROL", 0, 0);
    accepted_before  = accepted_count;
    delivered_before = delivered_count;
    for (int i = 0; i < 20; i++)
      queue_frame(plain_frame(INTAKE_STREAM, 1, 2, MIN_FRAME + 24 * i, 0));
    watch_held("one stream with intake off");
    expect_idle(1, "with every descriptor free and intake off");
    apb_expect("FREE_COUNT", 0, cfg.descriptors);
    intake_enable();
    drain(100_000);
    check(accepted_count - accepted_before == 20 && delivered_count - delivered_before == 20,
          $sformatf("%0d of 20 held descriptors taken and %0d delivered after intake was enabled",
                    accepted_count - accepted_before, delivered_count - delivered_before));

    // Far-ahead shaped frames, and both classes of the switch port in use
    for (int i = 0; i < HELD_FRAMES; i++) begin
      frame_spec_t spec = spec_route(ROUTE_SHAPED, i, (i + 5) % P);
      spec.stream        = 4 * i + 1;
      spec.length_max    = 600;
      spec.proc_lead     = HELD_LEAD;
      spec.expect_reason = 0;
      held[i]            = make_frame(spec);
      queue_frame(held[i]);
    end
    queue_frame(switch_frame(0, 6, 0));
    queue_frame(switch_frame(1, 0, 1));

    // Several streams running when intake is disabled
    for (int p = 0; p < P; p++) set_edit_mode(p, p % 3);
    queue_random(24 * P, 1514, gap_for_load(400, 60), 300);
    total         = HELD_FRAMES + 2 + 24 * P;
    traffic_start = accepted_count;
    start         = cycle;
    while (accepted_count - traffic_start < total / 3 ||
           cycle - held[HELD_FRAMES-1].accept_cycle < ADMIT_CYCLES) begin
      @(posedge vif.clk);
      if (cycle - start > 400_000) fail("traffic before the disable not accepted");
    end
    intake_disable();
    accepted_before = accepted_count;

    // Not idle while shaper queues hold descriptors
    held_admitted = 0;
    foreach (held[i])
    if (held[i].state == FRAME_ACCEPTED && cycle - held[i].accept_cycle > ADMIT_CYCLES)
      held_admitted++;
    check(held_admitted > 0, "no far-ahead frame waits in a shaper queue at the disable");
    apb_read("FREE_COUNT", 0, data);
    check(data <= cfg.descriptors - held_admitted, $sformatf(
          "FREE_COUNT %0d with %0d frames held in shaper queues", data, held_admitted));
    expect_idle(0, "with frames held in shaper queues");

    // Idle once every accepted frame has left
    wait_accepted_done(400_000);
    check(accepted_count == accepted_before && presenting != null, $sformatf(
          "%0d descriptors taken with intake off, descriptor offered %0d",
          accepted_count - accepted_before, presenting != null));
    apb_expect("FREE_COUNT", 0, cfg.descriptors);
    expect_idle(1, "after the drain with intake off");
    waiting = send_queue.size() + 1;
    $display("intake disabled after %0d of %0d frames, %0d waiting at the port",
             accepted_before - traffic_start, total, waiting);

    // Time load while idle
    apb_read("NOW", 0, now_before);
    load_value = now_before + LOAD_STEP;
    apb_write("TIME_LOAD_VALUE", 0, load_value);
    apb_write("COMMAND", 0, cht_tb_const("COMMAND_TIME_LOAD"));
    apb_read("NOW", 0, data);
    check(data - load_value < 2000, $sformatf(
          "NOW reads 0x%08h after loading 0x%08h while idle", data, load_value));

    // Classes 3 and 7 of the switch port change kind while idle
    apb_write("PORT_TC_SHAPED", SWITCH_PORT, SWITCH_TC_SHAPED);
    apb_write("PORT_LC_TC_MAP", SWITCH_PORT, SWITCH_LC_TC_MAP);
    apb_write("PORT_PCP_TC_MAP", SWITCH_PORT, switch_pcp_map());
    watch_held("after the time load and the class switch");
    for (int i = 0; i < 6; i++) begin
      queue_frame(switch_frame(0, 7, i % P));
      queue_frame(switch_frame(1, 0, (i + 1) % P));
    end
    waiting += 12;

    // Held descriptors taken once intake is enabled
    accepted_before = accepted_count;
    intake_enable();
    drain(400_000);
    check(accepted_count - accepted_before == waiting, $sformatf(
          "%0d of %0d waiting descriptors taken after intake was enabled",
          accepted_count - accepted_before, waiting));

    // CONTROL written in the first pclk cycle after an APB reset
    @(negedge vif.pclk);
    vif.presetn = 1'b0;
    wait_pclk(2);
    @(negedge vif.pclk);
    vif.presetn = 1'b1;
    apb_transfer(1, cht_tb_reg("CONTROL", 0), 0, rdata, error, aborted, 1);
    check(!error && !aborted, "CONTROL write in the first pclk cycle after the APB reset failed");
    @(posedge vif.clk);
    intake_off = 1;
    apb_expect("CONTROL", 0, 0);
    for (int i = 0; i < 6; i++) queue_frame(plain_frame(INTAKE_STREAM, 2, 1, 300, 0));
    watch_held("after the APB reset");
    accepted_before = accepted_count;
    intake_enable();
    drain(100_000);
    check(accepted_count - accepted_before == 6, $sformatf(
          "%0d of 6 descriptors taken after the APB reset", accepted_count - accepted_before));

    // CONTROL written in the first pclk cycle after a core reset is refused
    core_reset_assert();
    reset_bookkeeping();
    wait_pclk(6);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    accepted_before = accepted_count;
    begin
      frame_spec_t spec = spec_route(ROUTE_BEST_EFFORT, 0, 1);
      spec.expect_reason = 0;
      queue_frame(make_frame(spec));
    end
    apb_transfer(1, cht_tb_reg("CONTROL", 0), 0, rdata, error, aborted, 1);
    check(error && !aborted,
          "CONTROL write in the first pclk cycle after the core reset did not give PSLVERR");
    wait_init();
    apb_expect("CONTROL", 0, cht_tb_const("CONTROL_RESET"));
    drain(100_000);
    check(accepted_count - accepted_before == 1, "descriptor not taken after the core reset");

    $display("intake off for %0d cycles, descriptor offered in %0d of them", intake_off_cycles,
             intake_offered_cycles);
    finish_test(100_000);
  endtask

  // ===========================================================================
  // Idle after a late descriptor
  // ===========================================================================
  // A descriptor is taken a few cycles before the write of CONTROL 0 ends,
  // and STATUS is then read back to back. Whenever idle reads 1, every
  // descriptor taken before the read must have left through the read-request
  // or discard port, FREE_COUNT must read the whole pool and a time load must
  // be accepted. The load is issued at the first idle read, so a descriptor
  // still inside the block would meet the new time base, and the model would
  // then see a frame read before its eligibility time or with another fate.
  // Every other pair of trials starts right after the load of the trial
  // before, so the descriptor waits ahead of the regulator stage while the
  // stage refills its stored times.

  typedef enum int {
    IDLE_REGULATED,
    IDLE_DAMPED,
    IDLE_DROPPED
  } idle_kind_e;

  localparam int unsigned IDLE_TRIALS = 50;
  localparam int unsigned IDLE_REGULATED_STREAM = 0;  // shaped, latency class 0
  localparam int unsigned IDLE_DAMPED_STREAM = 1;  // shaped, latency class 1
  localparam int unsigned IDLE_REGULATED_PORT = 2;
  localparam int unsigned IDLE_DAMPED_PORT = 4;
  localparam int unsigned IDLE_INGRESS = 1;
  localparam int unsigned IDLE_LENGTH = 300;  // 1,200 ticks of bucket at 4 ticks per byte
  localparam int unsigned IDLE_BURST = 64;
  localparam int unsigned IDLE_DELTA = 600;
  localparam int unsigned IDLE_RESIDENCE = 100_000;
  localparam int unsigned IDLE_METER_FIRST = 2;  // one meter in each lane
  localparam int unsigned IDLE_READS = 400;  // STATUS reads per trial
  localparam int unsigned IDLE_STALL_READS = 6;
  localparam int unsigned IDLE_LOAD_BACK = 256;
  localparam int unsigned IDLE_LEFT_CYCLES = 20_000;

  bit              idle_keep_going;
  int unsigned     idle_violations;
  int              idle_edge;
  int unsigned     idle_caught           [3];
  int unsigned     idle_caught_behind;
  int unsigned     idle_reads_set;
  int unsigned     idle_loads;
  longint unsigned idle_write_lag_least;
  longint unsigned idle_write_lag_most;
  longint unsigned idle_read_lag_least;
  longint unsigned idle_read_lag_most;

  // With +idle_keep_going every violation is printed and the test fails at its end
  function void idle_violation(string message);
    idle_violations++;
    if (!idle_keep_going) fail(message);
    $display("idle violation %0d at cycle %0d: %s", idle_violations, cycle, message);
  endfunction

  function void judge_idle(string when);
    tb_checks++;
    foreach (live[handle]) begin
      if (live[handle].state != FRAME_ACCEPTED) continue;
      idle_violation($sformatf(
                     "STATUS.idle read 1 %s while handle 0x%04h of stream %0d, taken %0d cycles before the read ended, had neither a read request nor a discard",
                     when, handle, live[handle].desc.stream, cycle - live[handle].accept_cycle));
      return;
    end
  endfunction

  function cht_tb_frame idle_frame(idle_kind_e kind);
    frame_spec_t spec;
    case (kind)
      IDLE_REGULATED:
      return plain_frame(IDLE_REGULATED_STREAM, IDLE_INGRESS, IDLE_REGULATED_PORT, IDLE_LENGTH, -1);
      IDLE_DAMPED:
      return plain_frame(IDLE_DAMPED_STREAM, IDLE_INGRESS, IDLE_DAMPED_PORT, IDLE_LENGTH, -1);
      default: ;
    endcase
    spec               = spec_route(ROUTE_BEST_EFFORT, IDLE_INGRESS, IDLE_REGULATED_PORT);
    spec.stream_valid  = 1;
    spec.stream        = STREAM_UNWRITTEN;
    spec.length_max    = 600;
    spec.expect_reason = DROP_STREAM;
    return make_frame(spec);
  endfunction

  task wait_left(cht_tb_frame frame, string what);
    longint unsigned start = cycle;
    while (frame.state == FRAME_QUEUED || frame.state == FRAME_ACCEPTED) begin
      @(posedge vif.clk);
      if (cycle - start > IDLE_LEFT_CYCLES)
        fail($sformatf("%s not read or discarded within %0d cycles", what, IDLE_LEFT_CYCLES));
    end
  endtask

  task time_load_command(output bit error);
    int unsigned rdata;
    bit          aborted;
    apb_transfer(1, cht_tb_reg("COMMAND", 0), cht_tb_const("COMMAND_TIME_LOAD"), rdata, error,
                  aborted);
    check(!aborted, "COMMAND write aborted");
  endtask

  task idle_trial(int unsigned trial, idle_kind_e kind, bit behind_load);
    cht_tb_frame     last;
    string           when;
    int unsigned     data;
    int unsigned     now_value;
    int unsigned     load_value;
    int              offset;
    bit              caught;
    bit              stalled;
    bit              loaded;
    bit              error;
    longint unsigned write_end;

    when = $sformatf("in trial %0d (%s%s)", trial, kind.name(), behind_load ? ", behind a load" : "");

    // Lead frame sets the bucket and group time
    if (!behind_load) drain(200_000);
    if (!behind_load && kind != IDLE_DROPPED) begin
      cht_tb_frame lead = idle_frame(kind);
      queue_frame(lead);
      wait_left(lead, {"lead frame ", when});
    end

    // Load value written ahead
    apb_read("NOW", 0, now_value);
    load_value = now_value - $urandom_range(IDLE_LOAD_BACK);
    apb_write("TIME_LOAD_VALUE", 0, load_value);

    // Last descriptor offered near the end of the write of CONTROL 0
    stalled = kind == IDLE_DROPPED;
    if (stalled) pbuf.discard_stall_percent = 100;
    last   = idle_frame(kind);
    offset = idle_edge - $urandom_range(8);
    if (offset < 0) offset = 0;
    last.not_before = cycle + offset;
    queue_frame(last);
    apb_write("CONTROL", 0, 0);
    write_end = cycle;
    caught    = last.state != FRAME_QUEUED;
    if (caught) begin
      idle_caught[kind]++;
      if (behind_load) idle_caught_behind++;
      idle_edge += 1;
      if (write_end - last.accept_cycle < idle_write_lag_least)
        idle_write_lag_least = write_end - last.accept_cycle;
      if (write_end - last.accept_cycle > idle_write_lag_most)
        idle_write_lag_most = write_end - last.accept_cycle;
    end else idle_edge -= 4;

    // STATUS back to back until idle
    loaded = 0;
    for (int reads = 0; reads < IDLE_READS && !loaded; reads++) begin
      if (stalled && reads == IDLE_STALL_READS) begin
        pbuf.discard_stall_percent = 0;
        stalled                    = 0;
      end
      apb_read("STATUS", 0, data);
      check((data & cht_tb_const("STATUS_INIT_DONE")) != 0, $sformatf("STATUS reads 0x%08h", data));
      if (reads == 0 && caught) begin
        if (cycle - last.accept_cycle < idle_read_lag_least)
          idle_read_lag_least = cycle - last.accept_cycle;
        if (cycle - last.accept_cycle > idle_read_lag_most)
          idle_read_lag_most = cycle - last.accept_cycle;
      end

      // A discard held at the port keeps the block busy
      if ((data & cht_tb_const("STATUS_IDLE")) == 0) begin
        if (stalled && reads == 1 && caught) begin
          time_load_command(error);
          tb_checks++;
          if (!error) begin
            idle_violation({"time load accepted while a discard waited at the stalled port ", when});
            loaded = 1;
            idle_loads++;
            last_key.delete();
          end
        end
        continue;
      end

      // Time load at the first idle read
      idle_reads_set++;
      judge_idle(when);
      time_load_command(error);
      tb_checks++;
      if (error) idle_violation({"time load refused right after STATUS.idle read 1 ", when});
      else begin
        loaded = 1;
        idle_loads++;
        last_key.delete();
      end
      apb_read("FREE_COUNT", 0, data);
      tb_checks++;
      if (data != cfg.descriptors)
        idle_violation($sformatf("FREE_COUNT %0d after STATUS.idle read 1 %s", data, when));
      if (loaded) begin
        apb_read("NOW", 0, data);
        check(data - load_value < 2000, $sformatf(
              "NOW reads 0x%08h after loading 0x%08h %s", data, load_value, when));
      end
    end
    check(loaded, $sformatf("no time load accepted within %0d STATUS reads %s", IDLE_READS, when));
    pbuf.discard_stall_percent = 0;

    apb_write("CONTROL", 0, cht_tb_const("CONTROL_INTAKE_ENABLE"));
  endtask

  task test_intake_idle();
    longint unsigned start;
    int unsigned     write_cycles = 0;

    default_streams();
    regulate_stream(IDLE_REGULATED_STREAM, 0, 4 * RATE_ONE, IDLE_BURST, IDLE_RESIDENCE, 0);
    regulate_stream(IDLE_DAMPED_STREAM, 1, 4 * RATE_ONE, IDLE_BURST, IDLE_RESIDENCE, 1);
    set_delta(IDLE_DAMPED_PORT, 1, IDLE_DELTA);
    set_link_delay(IDLE_INGRESS, 0);
    programs.delete();
    for (int m = 0; m < 2; m++) begin
      stream_cfg[IDLE_REGULATED_STREAM+m].meter_valid = 1;
      stream_cfg[IDLE_REGULATED_STREAM+m].meter       = IDLE_METER_FIRST + m;
      programs[IDLE_METER_FIRST+m]                    = program_leaky(0, 8, 5, 64'd1 << 40);
    end
    programs_with_streams = 1;
    idle_keep_going       = $test$plusargs("idle_keep_going");
    bring_up();

    // Length of a CONTROL write in core cycles
    for (int i = 0; i < 4; i++) begin
      start = cycle;
      apb_write("CONTROL", 0, cht_tb_const("CONTROL_INTAKE_ENABLE"));
      if (cycle - start > write_cycles) write_cycles = cycle - start;
    end
    idle_edge            = 2 * write_cycles / 3;
    idle_write_lag_least = '1;
    idle_read_lag_least  = '1;

    for (int trial = 0; trial < IDLE_TRIALS; trial++)
      idle_trial(trial, trial % 10 == 9 ? IDLE_DROPPED : idle_kind_e'(trial % 2), trial % 4 >= 2);

    $display(
        "intake idle: %0d trials, last descriptor taken before intake closed in %0d regulated, %0d damped and %0d dropped trials (%0d of them behind a load), %0d to %0d cycles before the CONTROL write ended and %0d to %0d cycles before the first STATUS read ended, %0d idle reads, %0d time loads, %0d violations (CONTROL write %0d cycles)",
        IDLE_TRIALS, idle_caught[IDLE_REGULATED], idle_caught[IDLE_DAMPED],
        idle_caught[IDLE_DROPPED], idle_caught_behind, idle_write_lag_least, idle_write_lag_most,
        idle_read_lag_least, idle_read_lag_most, idle_reads_set, idle_loads, idle_violations,
        write_cycles);
    check(idle_caught[IDLE_REGULATED] >= 10 && idle_caught[IDLE_DAMPED] >= 10 &&
          idle_caught[IDLE_DROPPED] >= 2 && idle_caught_behind >= 10, "too few descriptors taken just before intake closed");
    check(idle_violations == 0, $sformatf("%0d idle violations", idle_violations));
    finish_test(200_000);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task run_test();
    case (test_name)
      "ingress_unshaped_regulated": test_ingress_unshaped_regulated();
      "ingress_command_pair":       test_ingress_command_pair();
      "ingress_irq":                test_ingress_irq();
      "ingress_tables_reset":       test_ingress_tables_reset();
      "intake_disable":             test_intake_disable();
      "intake_idle":                test_intake_idle();
      default:                      super.run_test();
    endcase
  endtask

endclass
