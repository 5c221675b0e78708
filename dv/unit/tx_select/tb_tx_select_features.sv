// =============================================================================
// tb_tx_select_features.sv : directed shaper, DRR and gate cases
// =============================================================================

module tb_tx_select_features;
  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int NUM_TQ = tx_queues(CFG);
  localparam int PORTS = CFG.ports;
  localparam int WATCHDOG = 400000;
  localparam int NS_PER_CYCLE = 2;
  localparam int QM_HIDE = 3;
  localparam int FLIGHT_LIMIT = 8;
  localparam int MASK_W_TB = 8;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           enable;
  cht_csr_t                       csr;
  time_t                          now;
  logic         [NUM_TQ-1:0]      tq_nonempty;
  cht_tx_rec_t  [NUM_TQ-1:0]      tq_head;
  logic                           dequeue_valid;
  logic                           dequeue_ready;
  cht_dequeue_t                   dequeue;
  logic         [ PORTS-1:0][CHANNELS-1:0][3:0] mac_bytes;
  logic         [ PORTS-1:0][CHANNELS-1:0]      frame_sent;
  logic         [ PORTS-1:0][CHANNELS-1:0]      port_allow;
  logic         [ PORTS-1:0]                    hold_request;
  logic         [SYNC_W-1:0]      sync_time;
  logic                           sync_time_valid;
  cht_tbl_req_t                   tbl_req;
  cht_tbl_rsp_t                   tbl_rsp;
  logic         [ PORTS-1:0]      gate_bank;

  cht_tx_select #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .csr            (csr),
      .now            (now),
      .sync_time      (sync_time),
      .sync_time_valid(sync_time_valid),
      .tq_nonempty    (tq_nonempty),
      .tq_head        (tq_head),
      .dequeue_valid  (dequeue_valid),
      .dequeue_ready  (dequeue_ready),
      .dequeue        (dequeue),
      .mac_bytes      (mac_bytes),
      .frame_sent     (frame_sent),
      .port_allow     (port_allow),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .gate_bank      (gate_bank),
      .hold_request   (hold_request)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Queue manager and MAC models
  // ===========================================================================
  // Each queue holds frames of one length and tag state. A dequeued head
  // hides for three cycles, as the queue manager's successor load does.
  // port_allow of the express channel is low while 8 frames are in flight,
  // counted up to frame_sent, which is shown with the byte report of the
  // frame's last byte. The preemptable channel stays idle.

  typedef struct {
    int port;
    int traffic_class;
    int cycle;
    longint sync_ns;
    longint offset;
    int length;
    logic channel;
  } record_t;

  int          backlog     [NUM_TQ];
  int          frame_length[NUM_TQ];
  logic        frame_tagged[NUM_TQ];
  int          hide_until  [NUM_TQ];
  int          length_low  [NUM_TQ];
  int          length_high [NUM_TQ];
  int          owed        [ PORTS];
  int          owed_from   [ PORTS] [$];
  int          owed_bytes  [ PORTS] [$];
  int          owed_record [ PORTS] [$];
  int          owed_frames [ PORTS] [$];
  int          in_flight   [ PORTS];
  int          pre_frames  [ PORTS] [$];
  int          pre_from    [ PORTS] [$];
  int          pre_flight  [ PORTS];
  logic        pre_mac_run;
  logic        one_channel;
  longint      sync_seen   [int];
  logic        hold_seen   [int];
  int          hold_port;
  time_t       all_seen    [int];
  logic [MASK_W_TB-1:0] mask_seen [int];
  record_t     records     [     $];
  int unsigned checks;
  longint      sync_jump;
  int          sync_drop;
  longint      sync_offset;
  int          jump_cycle  [     $];
  longint      jump_offset [     $];
  int          cycle;
  string       test_name;
  logic        debug;

  // Line-rate MAC, in fifths of a nanosecond so both byte times are exact
  localparam longint BYTE_FIFTHS = (CFG.line_rate_mbps >= 10000) ? 4 : 16;

  // A frame starts on the wire once its bytes are owed and the previous
  // frame and its gap have passed. It holds the wire for its wire length
  // (preamble, edited bytes, gap), and each edited byte is reported in the
  // first cycle whose synchronized time has reached the end of that byte.
  class line_mac;
    localparam int PREAMBLE_BYTES = 8;
    localparam int WIRE_EXTRA = 20;

    longint wire_free       [PORTS];
    longint busy_since      [PORTS];
    longint byte_due        [PORTS] [$];
    int     bytes_left      [PORTS] [$];
    longint wire_start[int];
    longint wire_end[int];

    function void clear();
      foreach (wire_free[port]) begin
        wire_free[port]  = 0;
        busy_since[port] = 0;
        byte_due[port].delete();
        bytes_left[port].delete();
      end
      wire_start.delete();
      wire_end.delete();
    endfunction

    function void start(int port, int index, int edited_bytes, longint now_fifths);
      longint first = (wire_free[port] > now_fifths) ? wire_free[port] : now_fifths;
      if (wire_free[port] < now_fifths) busy_since[port] = now_fifths;
      wire_start[index] = first;
      wire_end[index]   = first + longint'(edited_bytes + WIRE_EXTRA) * BYTE_FIFTHS;
      wire_free[port]   = wire_end[index];
      byte_due[port].push_back(first + longint'(PREAMBLE_BYTES + 1) * BYTE_FIFTHS);
      bytes_left[port].push_back(edited_bytes);
    endfunction

    function logic [3:0] report(int port, longint now_fifths, output logic ended);
      logic [3:0] reported = '0;
      ended = 1'b0;
      while (reported < 8 && byte_due[port].size() != 0 && byte_due[port][0] <= now_fifths) begin
        reported++;
        byte_due[port][0] += BYTE_FIFTHS;
        bytes_left[port][0]--;
        if (bytes_left[port][0] == 0) begin
          void'(byte_due[port].pop_front());
          void'(bytes_left[port].pop_front());
          ended = 1'b1;
        end
      end
      return reported;
    endfunction

    function int unreported(int port);
      int total = 0;
      foreach (bytes_left[port][index]) total += bytes_left[port][index];
      return total;
    endfunction
  endclass

  line_mac mac = new();
  logic    mac_line_rate;

  // Loop bounds of step(), set at run time. A constant bound lets Verilator
  // unroll the loops at every caller, which slows the C++ build by minutes.
  int      port_count;
  int      queue_count;

  task automatic fail(input string message);
    $display("TEST FAILED cycle=%0d %s", cycle, message);
    $fatal(1, "tb_tx_select_features: %s", message);
  endtask

  task automatic check(input logic condition, input string message);
    if (!condition) fail(message);
    checks++;
  endtask

  function automatic int edited(input int port, input int queue);
    int length = frame_length[queue];
    case (csr.port[port].edit_mode)
      EDIT_INSERT: return frame_tagged[queue] ? length : length + 8;
      EDIT_STRIP: begin
        if (!frame_tagged[queue]) return length;
        return (length - 8 < 64) ? 64 : length - 8;
      end
      default: return length;
    endcase
  endfunction

  // Edited bytes dequeued and not yet reported
  function automatic int owed_bytes_total(input int port);
    int total = 0;
    foreach (owed_bytes[port][index]) total += owed_bytes[port][index];
    return total + owed[port] + mac.unreported(port);
  endfunction

  // The MAC runs on wire time, which is synchronized time less every jump
  // made so far. A frame accepted in cycle a was selected in a - 1 with the
  // gate view of a - 5, whose s was driven in a - 7, so its wire time is
  // read in the time base of that cycle.
  localparam int VIEW_AGE = 7;

  function automatic longint offset_of(input int accepted);
    longint offset = 0;
    foreach (jump_cycle[index]) begin
      if (jump_cycle[index] <= accepted - VIEW_AGE) offset = jump_offset[index];
    end
    return offset;
  endfunction

  // Wire time in synchronized nanoseconds, rounded outwards
  function automatic longint wire_start_ns(input int index);
    return mac.wire_start.exists(index) ? mac.wire_start[index] / 5 + records[index].offset : -1;
  endfunction

  function automatic longint wire_end_ns(input int index);
    return mac.wire_end.exists(index) ? (mac.wire_end[index] + 4) / 5 + records[index].offset : -1;
  endfunction

  function automatic longint wire_fifths();
    return (longint'(sync_time) - sync_offset) * 5;
  endfunction

  task automatic step();
    logic        [NUM_TQ-1:0]      shown;
    cht_tx_rec_t [NUM_TQ-1:0]      heads;
    logic        [ PORTS-1:0][CHANNELS-1:0][3:0] beats;
    logic        [ PORTS-1:0][CHANNELS-1:0]      ends;
    logic        [ PORTS-1:0][CHANNELS-1:0]      allow;

    cycle++;
    if (cycle > WATCHDOG) fail("cycle watchdog expired");
    if (one_channel) begin
      if (hold_request !== '0) begin
        fail($sformatf("hold_request=%b with no hold bit set", hold_request));
      end
      if (dequeue_valid && dequeue.channel !== 1'b0) fail("dequeue on the preemptable channel");
    end
    sync_seen[cycle] = longint'(sync_time);
    hold_seen[cycle] = hold_request[hold_port];
    all_seen[cycle]  = dut.projected_all[0];
    mask_seen[cycle] = dut.g_port[0].u_port.u_gate.final_view.mask;

    if (dequeue_valid && dequeue_ready) begin
      record_t record;
      int      queue;
      queue = int'(dequeue.port) * NUM_TC + int'(dequeue.traffic_class);
      if (backlog[queue] == 0 || cycle < hide_until[queue]) begin
        fail($sformatf("dequeue of queue %0d without a head", queue));
      end
      if (backlog[queue] > 0) backlog[queue]--;
      hide_until[queue]    = cycle + 1 + QM_HIDE;
      record.port          = int'(dequeue.port);
      record.traffic_class = int'(dequeue.traffic_class);
      record.cycle         = cycle;
      record.sync_ns       = longint'(sync_time);
      record.offset        = offset_of(cycle);
      record.length        = frame_length[queue];
      record.channel       = dequeue.channel;
      records.push_back(record);
      if (dequeue.channel) begin
        pre_frames[record.port].push_back(edited(record.port, queue));
        pre_from[record.port].push_back(cycle + 3);
        pre_flight[record.port]++;
      end else begin
        owed_from[record.port].push_back(cycle + 3);
        owed_bytes[record.port].push_back(edited(record.port, queue));
        owed_record[record.port].push_back(records.size() - 1);
        in_flight[record.port]++;
      end
      if (length_high[queue] > length_low[queue]) begin
        frame_length[queue] = $urandom_range(length_high[queue], length_low[queue]);
      end
    end

    beats = '0;
    ends  = '0;
    allow = '1;
    for (int port = 0; port < port_count; port++) begin
      if (frame_sent[port][0]) in_flight[port]--;
      // Owed frames to the MAC, which is either paced at the line rate or
      // drains 8 bytes a cycle once the count holds them
      while (owed_from[port].size() != 0 && owed_from[port][0] <= cycle) begin
        if (mac_line_rate) begin
          mac.start(port, owed_record[port][0], owed_bytes[port][0], wire_fifths());
        end else begin
          owed[port] += owed_bytes[port][0];
          owed_frames[port].push_back(owed_bytes[port][0]);
        end
        void'(owed_from[port].pop_front());
        void'(owed_bytes[port].pop_front());
        void'(owed_record[port].pop_front());
      end
      if (mac_line_rate) begin
        beats[port][0] = mac.report(port, wire_fifths(), ends[port][0]);
      end else begin
        beats[port][0] = 4'((owed[port] < 8) ? owed[port] : 8);
        owed[port] -= int'(beats[port][0]);
        if (beats[port][0] != 0) begin
          owed_frames[port][0] -= int'(beats[port][0]);
          if (owed_frames[port][0] <= 0) begin
            if (owed_frames[port].size() > 1) owed_frames[port][1] += owed_frames[port][0];
            void'(owed_frames[port].pop_front());
            ends[port][0] = 1'b1;
          end
        end
      end
      // Preemptable MAC, 8 bytes a cycle while it runs
      if (frame_sent[port][1]) pre_flight[port]--;
      if (pre_mac_run && pre_frames[port].size() != 0 && pre_from[port][0] <= cycle) begin
        int take = (pre_frames[port][0] < 8) ? pre_frames[port][0] : 8;
        beats[port][1] = 4'(take);
        pre_frames[port][0] -= take;
        if (pre_frames[port][0] == 0) begin
          void'(pre_frames[port].pop_front());
          void'(pre_from[port].pop_front());
          ends[port][1] = 1'b1;
        end
      end
      allow[port][0] = in_flight[port] < FLIGHT_LIMIT;
      allow[port][1] = pre_flight[port] < FLIGHT_LIMIT;
    end
    mac_bytes  <= beats;
    frame_sent <= ends;
    port_allow <= allow;

    for (int queue = 0; queue < queue_count; queue++) begin
      shown[queue]             = backlog[queue] != 0 && cycle + 1 >= hide_until[queue];
      heads[queue]             = '0;
      heads[queue].id          = desc_id_t'(queue);
      heads[queue].length      = len_t'(frame_length[queue]);
      heads[queue].tag_present = frame_tagged[queue];
    end
    tq_nonempty <= shown;
    tq_head     <= heads;
    now         <= now + 1'b1;
    sync_time       <= sync_time + SYNC_W'(NS_PER_CYCLE) + SYNC_W'(sync_jump);
    sync_time_valid <= sync_drop == 0;
    if (sync_drop > 0) sync_drop--;
    if (sync_jump != 0) begin
      sync_offset += sync_jump;
      jump_cycle.push_back(cycle + 1);
      jump_offset.push_back(sync_offset);
    end
    sync_jump = 0;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      step();
    end
  endtask

  // ===========================================================================
  // Table bus
  // ===========================================================================

  task automatic table_write(input table_e table_id, input logic bank, input int index,
                             input logic [TBL_DATA_W-1:0] data);
    int           waited;
    cht_tbl_req_t request;
    request.valid    = 1'b1;
    request.write    = 1'b1;
    request.table_id = table_id;
    request.bank     = bank;
    request.index    = TBL_INDEX_W'(index);
    request.wdata    = data;
    tbl_req <= request;
    waited = 0;
    do begin
      @(posedge clk);
      step();
      waited++;
      if (waited > 10) fail("table write not answered");
    end while (!tbl_rsp.done);
    tbl_req <= '0;
    @(posedge clk);
    step();
  endtask

  task automatic table_read(input table_e table_id, input logic bank, input int index,
                            output logic [TBL_DATA_W-1:0] data);
    int           waited;
    cht_tbl_req_t request;
    request.valid    = 1'b1;
    request.write    = 1'b0;
    request.table_id = table_id;
    request.bank     = bank;
    request.index    = TBL_INDEX_W'(index);
    request.wdata    = '0;
    tbl_req <= request;
    waited = 0;
    do begin
      @(posedge clk);
      data = tbl_rsp.rdata;
      step();
      waited++;
      if (waited > 10) fail("table read not answered");
    end while (!tbl_rsp.done);
    tbl_req <= '0;
    @(posedge clk);
    step();
  endtask

  function automatic logic [TBL_DATA_W-1:0] shaper_word(input int algorithm, input int slope,
                                                        input int hi_credit, input int lo_credit,
                                                        input int quantum);
    logic [TBL_DATA_W-1:0] word;
    word         = '0;
    word[1:0]    = 2'(algorithm);
    word[55:32]  = 24'(slope);
    word[79:64]  = 16'(hi_credit);
    word[95:80]  = 16'(lo_credit);
    word[111:96] = 16'(quantum);
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] entry_word(input int mask, input int interval);
    logic [TBL_DATA_W-1:0] word;
    word        = '0;
    word[7:0]   = 8'(mask);
    word[63:32] = 32'(interval);
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] schedule_word(
      input longint base_time, input int cycle_time, input int last_entry, input logic list_enable);
    logic [TBL_DATA_W-1:0] word;
    word        = '0;
    word[63:0]  = 64'(base_time);
    word[95:64] = 32'(cycle_time);
    word[99:96] = 4'(last_entry);
    word[100]   = list_enable;
    return word;
  endfunction

  function automatic logic [TBL_DATA_W-1:0] timing_word(input int hold_mask, input int lead);
    logic [TBL_DATA_W-1:0] word;
    word         = '0;
    word[7:0]    = 8'(hold_mask);
    word[47:32]  = 16'(lead);
    word[87:64]  = (CFG.line_rate_mbps >= 10000) ? 24'h00_CCCC : 24'h03_3333;
    word[111:96] = (CFG.line_rate_mbps >= 10000) ? 16'h1400 : 16'h0500;
    return word;
  endfunction

  function automatic int count_records(input int port, input int traffic_class,
                                       input int first_cycle, input int last_cycle);
    int total = 0;
    foreach (records[index]) begin
      if (records[index].port == port && records[index].traffic_class == traffic_class
          && records[index].cycle >= first_cycle && records[index].cycle <= last_cycle) begin
        total++;
      end
    end
    return total;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  // Every expected figure below is worked out by hand from the rules of the
  // specification, not read back from the design.

  // 64-byte untagged frames, I = 0.5 byte per tick. Insert mode charges
  // W = 64 + 8 + 20 = 92 bytes, so one frame every 92 / 0.5 = 184 ticks.
  // Transparent mode charges 84 bytes, one frame every 168 ticks. The first
  // frame is selected in the cycle its head appears, which is not yet a
  // backlogged cycle, so the first gap is one tick longer.
  task automatic case_cbs_insert();
    int intervals[2];
    int previous;
    int seen;
    int gap;
    csr.port[0].edit_mode = EDIT_INSERT;
    csr.port[1].edit_mode = EDIT_TRANSPARENT;
    intervals = '{184, 168};
    for (int port = 0; port < 2; port++) begin
      table_write(TBL_SHAPER, 1'b0, port * NUM_TC + 5, shaper_word(1, 32'h00_8000, 4000, 2000, 0));
      frame_length[port*NUM_TC+5] = 64;
      frame_tagged[port*NUM_TC+5] = 1'b0;
      backlog[port*NUM_TC+5]      = -1;
    end
    run_cycles(6000);
    for (int port = 0; port < 2; port++) begin
      previous = -1;
      seen     = 0;
      foreach (records[index]) begin
        if (records[index].port == port) begin
          if (debug) $display("port %0d dequeue at %0d", port, records[index].cycle);
          if (previous >= 0) begin
            gap = (seen == 1) ? intervals[port] + 1 : intervals[port];
            check(records[index].cycle - previous == gap, $sformatf(
                  "port %0d dequeues %0d cycles apart, expected %0d",
                  port,
                  records[index].cycle - previous,
                  gap
                  ));
          end
          previous = records[index].cycle;
          seen++;
        end
      end
      // 6000 ticks at one frame per interval, the first frame at once
      check(seen >= 6000 / intervals[port] - 1 && seen <= 6000 / intervals[port] + 1, $sformatf(
            "port %0d sent %0d frames", port, seen));
    end
  endtask

  // Quanta 1,000 and 3,000 bytes, 84-byte wire lengths. Class 0 sends one
  // frame without a visit (deficit 0), then the pointer visits class 1,
  // which sends 36 frames (3,000 - 35 * 84 = 60 is still 0 or more), class 0
  // sends 11 (916 - 10 * 84 = 76), class 1 36 again (2,976 - 35 * 84 = 36).
  task automatic case_drr();
    int expected_runs[4];
    int run_class[4];
    int index;
    int bytes[2];
    expected_runs         = '{1, 36, 11, 36};
    run_class             = '{0, 1, 0, 1};
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_SHAPER, 1'b0, 0, shaper_word(2, 0, 0, 0, 1000));
    table_write(TBL_SHAPER, 1'b0, 1, shaper_word(2, 0, 0, 0, 3000));
    for (int class_index = 0; class_index < 2; class_index++) begin
      frame_length[class_index] = 64;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end
    run_cycles(20000);
    index = 0;
    for (int run = 0; run < 4; run++) begin
      for (int frame = 0; frame < expected_runs[run]; frame++) begin
        check(records[index].traffic_class == run_class[run], $sformatf(
              "dequeue %0d is class %0d, expected class %0d (run %0d)",
              index,
              records[index].traffic_class,
              run_class[run],
              run
              ));
        index++;
      end
    end
    bytes = '{0, 0};
    foreach (records[record_index]) bytes[records[record_index].traffic_class] += 84;
    // Each class is within one quantum plus one frame of R * Q
    check(
        bytes[1] - 3 * bytes[0] <= 3 * (1000 + 84) + (3000 + 84)
          && 3 * bytes[0] - bytes[1] <= 3 * (1000 + 84) + (3000 + 84),
        $sformatf("DRR bytes %0d and %0d do not follow quanta 1:3", bytes[0], bytes[1]));
    $display("drr: class 0 %0d bytes, class 1 %0d bytes", bytes[0], bytes[1]);
  endtask

  // Class 0 is open from T0 to T0 + 2,000 ns of every 4,000 ns cycle, with
  // a lead of 100 ns. Two 1,500-byte frames wait (W = 1,520, 1,216 ns at
  // 0.8 ns per byte, 4,864 ns at 3.2). The first starts at T0 + 100 at the
  // earliest. In the large build it ends by T0 + 1,316, so the second, which
  // cannot start before that, would end after T0 + 2,000 and must wait for
  // T0 + 4,000. The small build opens 8,000 ns of a 16,000 ns cycle: the
  // first frame ends by T0 + 4,964 and the second would end after 9,828.
  task automatic case_gate_guard();
    longint t0;
    int     window;
    int     cycle_time;
    int     duration;
    mac_line_rate         = 1'b1;
    t0                    = 20000;
    window                = (CFG.line_rate_mbps >= 10000) ? 2000 : 8000;
    cycle_time            = (CFG.line_rate_mbps >= 10000) ? 4000 : 16000;
    duration              = (CFG.line_rate_mbps >= 10000) ? 1216 : 4864;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h01, window));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h80, cycle_time - window));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 100));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, cycle_time, 1, 1'b1));
    frame_length[0] = 1500;
    frame_tagged[0] = 1'b0;
    backlog[0]      = 2;
    while (longint'(sync_time) < t0 + 3 * cycle_time) run_cycles(1);
    check(records.size() == 2, $sformatf("%0d frames sent, expected 2", records.size()));
    // First frame in the first window, early enough to end in it
    check(records[0].sync_ns >= t0 && records[0].sync_ns + 100 + duration <= t0 + window, $sformatf(
          "first frame dequeued at %0d ns", records[0].sync_ns));
    // Second frame only in the next window
    check(
        records[1].sync_ns >= t0 + cycle_time
          && records[1].sync_ns + 100 + duration <= t0 + cycle_time + window,
        $sformatf(
        "second frame dequeued at %0d ns, expected in [%0d, %0d)",
        records[1].sync_ns,
        t0 + cycle_time,
        t0 + cycle_time + window
        ));
    check(gate_bank[0] == 1'b0, "gate_bank of port 0 is not bank 0");
  endtask

  // Bank 0 opens class 0 and bank 1 class 1, both for the whole 2,000 ns
  // cycle of two entries (1,000 ns each). The swap falls 300 ns into a
  // cycle, before the last entry, so the new list starts at the next cycle
  // boundary T: no class 1 frame before T, and no class 0 frame after T,
  // because an 84-byte frame needs 68 ns before the gate closes.
  // A port fits at least 2,000 / N - 1 frames of N ns into each cycle, with
  // N = 68 ns for 84 wire bytes at 0.8 ns per byte and 269 ns at 3.2.
  task automatic case_list_swap();
    longint t0;
    longint boundary;
    int     swap_cycle;
    int     flip_cycle;
    int     per_cycle;
    mac_line_rate         = 1'b1;
    t0                    = 20000;
    per_cycle             = 2000 / ((CFG.line_rate_mbps >= 10000) ? 68 : 269) - 1;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    for (int bank = 0; bank < 2; bank++) begin
      int mask = (bank == 0) ? 8'h01 : 8'h02;
      table_write(TBL_GATE, 1'(bank), 0, entry_word(mask, 1000));
      table_write(TBL_GATE, 1'(bank), 1, entry_word(mask, 1000));
      table_write(TBL_GATE, 1'(bank), 17, timing_word(8'h00, 0));
      table_write(TBL_GATE, 1'(bank), 16, schedule_word(t0, 2000, 1, 1'b1));
    end
    for (int class_index = 0; class_index < 2; class_index++) begin
      frame_length[class_index] = 64;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end
    while (longint'(sync_time) < t0 + 3 * 2000 + 300) run_cycles(1);
    @(negedge clk);
    csr.active_bank = 1'b1;
    swap_cycle      = cycle;
    boundary        = t0 + 4 * 2000;
    flip_cycle      = -1;
    while (longint'(sync_time) < t0 + 6 * 2000) begin
      run_cycles(1);
      if (flip_cycle < 0 && gate_bank[0] == 1'b1) flip_cycle = cycle;
    end
    check(count_records(0, 0, 0, swap_cycle) >= 3 * per_cycle, $sformatf(
          "class 0 sent %0d frames before the swap", count_records(0, 0, 0, swap_cycle)));
    foreach (records[index]) begin
      if (records[index].traffic_class == 1) begin
        check(records[index].sync_ns >= boundary, $sformatf(
              "class 1 dequeued at %0d ns, before the cycle start at %0d",
              records[index].sync_ns,
              boundary
              ));
      end else begin
        check(records[index].sync_ns < boundary, $sformatf(
              "class 0 dequeued at %0d ns, after the cycle start at %0d",
              records[index].sync_ns,
              boundary
              ));
      end
    end
    check(count_records(0, 1, 0, cycle) >= 2 * per_cycle, $sformatf(
          "class 1 sent %0d frames after the swap", count_records(0, 1, 0, cycle)));
    // The engine sees s one cycle late and enters the entry when s reaches it
    check(flip_cycle >= 0, "gate_bank never showed bank 1");
    $display("list_swap: gate_bank flipped %0d cycles after the swap", flip_cycle - swap_cycle);
    check(
        (longint'(flip_cycle - swap_cycle) * NS_PER_CYCLE + t0 + 3 * 2000 + 300 >= boundary)
          && (longint'(flip_cycle - swap_cycle) * NS_PER_CYCLE + t0 + 3 * 2000 + 300
              <= boundary + 3 * NS_PER_CYCLE),
        "gate_bank did not flip at the cycle start");
  endtask

  // Every class of every port backlogged with 64-byte frames. Classes 0 to 3
  // are DRR and 4 to 7 CBS at 0.25 byte per tick, so both levels send.
  // Every port runs a one-entry list with all gates open. Each port
  // gets a slot every 2 * ports cycles, beyond its 8-cycle gated hold, so a
  // dequeue must be accepted in exactly every second cycle.
  task automatic case_slot();
    int first_cycle;
    int accepted;
    for (int port = 0; port < PORTS; port++) begin
      csr.port[port].edit_mode = EDIT_TRANSPARENT;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        int queue = port * NUM_TC + class_index;
        int algorithm = (class_index < 4) ? 2 : 1;
        table_write(TBL_SHAPER, 1'b0, queue, shaper_word(algorithm, 24'h00_4000, 4000, 2000, 200));
        frame_length[queue] = 64;
        frame_tagged[queue] = 1'b0;
        backlog[queue]      = -1;
      end
      table_write(TBL_GATE, 1'b0, port * 32, entry_word(8'hFF, 1000000));
      table_write(TBL_GATE, 1'b0, port * 32 + 17, timing_word(8'h00, 50));
      table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(
                  longint'(sync_time) + 200, 100_000_000, 0, 1'b1));
    end
    run_cycles(400);
    first_cycle = cycle;
    records.delete();
    run_cycles(4000);
    accepted = records.size();
    check(accepted == 2000, $sformatf("%0d dequeues in 4,000 cycles, expected 2,000", accepted));
    for (int index = 1; index < records.size(); index++) begin
      check(records[index].cycle - records[index-1].cycle == 2, $sformatf(
            "dequeues %0d cycles apart at cycle %0d",
            records[index].cycle - records[index-1].cycle,
            records[index].cycle
            ));
    end
    for (int port = 0; port < PORTS; port++) begin
      check(dut.view_running[port], $sformatf("gate list of port %0d is not running", port));
    end
    check(count_records(0, 0, 0, cycle) > 0 && count_records(0, 7, 0, cycle) > 0,
          "port 0 did not serve both DRR and CBS classes");
    $display("slot: %0d dequeues from cycle %0d", accepted, first_cycle);
  endtask

  // Entries read back as written, in both banks, and other tables unanswered
  task automatic case_tables();
    logic [TBL_DATA_W-1:0] data;
    logic [TBL_DATA_W-1:0] expected;
    expected = shaper_word(1, 24'hAB_CDEF, 1234, 4321, 777);
    table_write(TBL_SHAPER, 1'b1, NUM_TQ - 1, expected);
    table_read(TBL_SHAPER, 1'b1, NUM_TQ - 1, data);
    check(data == expected, $sformatf("shaper entry read %h", data));
    table_read(TBL_SHAPER, 1'b0, NUM_TQ - 1, data);
    check(data == '0, "shaper entry of the other bank changed");
    expected = entry_word(8'h5A, 32'h1234_5678);
    table_write(TBL_GATE, 1'b1, (PORTS - 1) * 32 + 15, expected);
    table_read(TBL_GATE, 1'b1, (PORTS - 1) * 32 + 15, data);
    check(data == expected, $sformatf("gate entry read %h", data));
    expected = schedule_word(64'h0123_4567_89AB_CDEF, 32'h0765_4321, 9, 1'b0);
    table_write(TBL_GATE, 1'b0, 16, expected);
    table_read(TBL_GATE, 1'b0, 16, data);
    check(data == expected, $sformatf("schedule read %h", data));
    table_read(TBL_GATE, 1'b1, 17, data);
    check(data == timing_word(8'hFF, 0), $sformatf("timing reset value read %h", data));
    table_read(TBL_GATE, 1'b0, 18, data);
    check(data == '0, "index outside the table read non-zero");
    tbl_req <= '{
        valid: 1'b1,
        write: 1'b0,
        table_id: TBL_STREAM,
        bank: 1'b0,
        index: '0,
        wdata: '0
    };
    repeat (8) begin
      @(posedge clk);
      check(!tbl_rsp.done && tbl_rsp.rdata == '0, "answered a table it does not own");
      step();
    end
    tbl_req <= '0;
  endtask

  // ===========================================================================
  // Gate, shaper and deficit limits
  // ===========================================================================

  function automatic int wire_ns(input int wire_bytes);
    return (CFG.line_rate_mbps >= 10000) ? (wire_bytes * 4 + 4) / 5 : (wire_bytes * 16 + 4) / 5;
  endfunction

  // A dequeue's sync_ns is taken at acceptance, up to six cycles after the
  // s that its gate check used, so a frame may end this much past its close
  localparam int CHECK_SLACK_NS = 8 * NS_PER_CYCLE;

  task automatic check_in_window(input int index, input longint open_ns, input longint close_ns);
    longint start_ns;
    start_ns = records[index].sync_ns;
    check(start_ns >= open_ns && start_ns + wire_ns(records[index].length + 20
          ) <= close_ns + CHECK_SLACK_NS, $sformatf(
          "class %0d dequeued at %0d ns outside its window [%0d, %0d)",
          records[index].traffic_class,
          start_ns,
          open_ns,
          close_ns
          ));
  endtask

  function automatic int count_between(input int traffic_class, input longint from_ns,
                                       input longint to_ns);
    int total = 0;
    foreach (records[index]) begin
      if (records[index].port == 0 && records[index].traffic_class == traffic_class
          && records[index].sync_ns >= from_ns && records[index].sync_ns < to_ns) begin
        total++;
      end
    end
    return total;
  endfunction

  // Bank 0 holds every gate shut and waits for T0 = 12,000 ns, with class 0
  // open for its whole cycle. The swap at 10,000 ns returns the port to idle
  // and it waits for bank 1's T1 = 14,000 ns. Bank 1 opens class 1 for the
  // first 1,000 ns of every 2,000 ns cycle, so no class 0 frame may leave.
  task automatic case_gate_wait_swap();
    longint t0;
    longint t1;
    longint phase;
    int     swap_cycle;
    int     flip_cycle;
    int     per_window;
    mac_line_rate         = 1'b1;
    t0                    = 12000;
    t1                    = 14000;
    per_window            = 1000 / wire_ns(84) - 1;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h01, 1000));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h01, 1000));
    table_write(TBL_GATE, 1'b1, 0, entry_word(8'h02, 1000));
    table_write(TBL_GATE, 1'b1, 1, entry_word(8'h00, 1000));
    for (int bank = 0; bank < 2; bank++) begin
      table_write(TBL_GATE, 1'(bank), 17, timing_word(8'h00, 0));
    end
    table_write(TBL_GATE, 1'b1, 16, schedule_word(t1, 2000, 1, 1'b1));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, 2000, 1, 1'b1));
    for (int class_index = 0; class_index < 2; class_index++) begin
      frame_length[class_index] = 64;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end

    while (longint'(sync_time) < t0 - 2000) run_cycles(1);
    check(records.size() == 0, $sformatf("%0d frames left while waiting", records.size()));
    check(gate_bank[0] == 1'b0, "gate_bank of port 0 is not bank 0 before the swap");
    @(negedge clk);
    csr.active_bank = 1'b1;
    swap_cycle      = cycle;
    flip_cycle      = -1;
    while (longint'(sync_time) < t1 + 4 * 2000) begin
      run_cycles(1);
      if (flip_cycle < 0 && gate_bank[0] == 1'b1) flip_cycle = cycle;
    end

    $display("gate_wait_swap: gate_bank flipped %0d cycles after the swap, %0d frames",
             flip_cycle - swap_cycle, records.size());
    if (records.size() != 0) begin
      $display("gate_wait_swap: first dequeue class %0d at %0d ns", records[0].traffic_class,
               records[0].sync_ns);
    end

    // Bank follows the active bank once the port is idle again
    check(flip_cycle >= 0 && flip_cycle - swap_cycle <= 4, $sformatf(
          "gate_bank showed bank 1 %0d cycles after the swap", flip_cycle - swap_cycle));
    foreach (records[index]) begin
      check(records[index].sync_ns >= t1, $sformatf(
            "dequeue at %0d ns before bank 1 starts at %0d", records[index].sync_ns, t1));
      check(records[index].traffic_class == 1, $sformatf(
            "class %0d dequeued at %0d ns, only class 1 has a window",
            records[index].traffic_class,
            records[index].sync_ns
            ));
      phase = (records[index].sync_ns >= t1) ? (records[index].sync_ns - t1) % 2000 : 0;
      check_in_window(index, records[index].sync_ns - phase, records[index].sync_ns - phase + 1000);
    end
    for (int window = 0; window < 4; window++) begin
      check(count_between(1, t1 + window * 2000, t1 + window * 2000 + 1000) >= per_window,
            $sformatf(
            "class 1 sent %0d frames in window %0d",
            count_between(
                1, t1 + window * 2000, t1 + window * 2000 + 1000
            ),
            window
            ));
    end
  endtask

  // Class 0 is open for the first 1,000 ns and class 1 for the second
  // 1,000 ns of a 2,000 ns cycle from T0. The enable bit of the running list
  // is cleared 300 ns into the fourth cycle, so the port finishes that cycle
  // and from its end E the hold mask opens class 2 alone. The MAC runs at
  // the line rate and the port at the reset byte limit of 192 bytes. Class 2
  // frames sent through the hold mask before T0 advance G(p) by their wire
  // time, so with a limit of 4,000 bytes the small build's wire stays busy
  // past E and no window of the list could be used.
  task automatic case_gate_list_disable();
    longint t0;
    longint list_end;
    longint phase;
    int     per_window;
    t0                     = 12000;
    list_end               = t0 + 4 * 2000;
    per_window             = 1000 / wire_ns(84) - 1;
    mac_line_rate          = 1'b1;
    csr.port[0].edit_mode  = EDIT_TRANSPARENT;
    csr.port[0].byte_limit = 16'd192;
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h01, 1000));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h02, 1000));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h04, 0));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, 2000, 1, 1'b1));
    for (int class_index = 0; class_index < 3; class_index++) begin
      frame_length[class_index] = 64;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end

    while (longint'(sync_time) < t0) run_cycles(1);
    $display("gate_list_disable: at T0 the wire is busy until %0d ns, O(p) holds %0d bytes",
             mac.wire_free[0] / 5, owed_bytes_total(0));
    while (longint'(sync_time) < t0 + 3 * 2000 + 300) run_cycles(1);
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, 2000, 1, 1'b0));
    while (longint'(sync_time) < list_end + 3 * 2000) run_cycles(1);
    for (int list_cycle = 0; list_cycle < 5; list_cycle++) begin
      $display("gate_list_disable: cycle %0d from %0d ns, classes 0 1 2 sent %0d %0d %0d",
               list_cycle, t0 + list_cycle * 2000, count_between(0, t0 + list_cycle * 2000,
                                                                 t0 + list_cycle * 2000 + 2000),
               count_between(1, t0 + list_cycle * 2000, t0 + list_cycle * 2000 + 2000),
               count_between(2, t0 + list_cycle * 2000, t0 + list_cycle * 2000 + 2000));
    end

    foreach (records[index]) begin
      case (records[index].traffic_class)
        0, 1: begin
          check(records[index].sync_ns >= t0 && records[index].sync_ns < list_end, $sformatf(
                "class %0d dequeued at %0d ns while the list was not running",
                records[index].traffic_class,
                records[index].sync_ns
                ));
          phase = (records[index].sync_ns - t0) % 2000;
          phase = (records[index].traffic_class == 0) ? phase : phase - 1000;
          check_in_window(index, records[index].sync_ns - phase,
                          records[index].sync_ns - phase + 1000);
        end
        2: begin
          // Held open in the wait state before T0 and in idle after E only
          check(records[index].sync_ns < t0 + CHECK_SLACK_NS || records[index].sync_ns >= list_end,
                $sformatf("class 2 dequeued at %0d ns while the list ran", records[index].sync_ns));
        end
        default: fail($sformatf("class %0d has no backlog", records[index].traffic_class));
      endcase
    end
    check(count_between(1, list_end - 1000, list_end) >= per_window, $sformatf(
          "class 1 sent %0d frames in the last entry of the disabled list",
          count_between(
              1, list_end - 1000, list_end
          )
          ));
    check(count_between(2, list_end, list_end + 3 * 2000) >= 3 * per_window, $sformatf(
          "class 2 sent %0d frames after the list stopped",
          count_between(
              2, list_end, list_end + 3 * 2000
          )
          ));
    check(count_between(2, 0, t0) > 0, "class 2 sent nothing while the list waited");
    check(gate_bank[0] == 1'b0, "gate_bank of port 0 left bank 0");
  endtask

  // ===========================================================================
  // Gate schedule in synchronized time
  // ===========================================================================
  // Each plan row is a list that ports 0 to plan_ports - 1 run from from_ns
  // to to_ns. A frame of a class in plan_classes must hold the wire, gap
  // included, inside one run of entries that open its class.

  typedef struct {
    longint from_ns;
    longint to_ns;
    longint base;
    int     cycle_time;
    int     entries;
    int     mask[16];
    int     interval[16];
  } plan_t;

  plan_t plan[$];
  int    plan_ports;
  int    plan_classes;

  // Per-port late start of a window's first frame: sync_time register,
  // engine step, the 4-cycle gate view, selection and the round robin of
  // the ports in use
  function automatic int late_ns(input int ports_used);
    return NS_PER_CYCLE * (10 + 2 * ports_used);
  endfunction

  // Fetch of an entry that becomes current after its start
  localparam int FETCH_NS = NS_PER_CYCLE * (2 * PORTS + 8);

  // Frames of duration ns that fit a window whose first frame is projected
  // from lead to lead + late after the window opens
  function automatic int fit(input longint window, input int lead, input int late,
                             input int duration);
    longint room = window - lead - late;
    return (room < duration) ? 0 : int'(room / duration);
  endfunction

  function automatic logic entry_at(input longint at_ns, output longint entry_start,
                                    output longint entry_end, output int mask);
    foreach (plan[row]) begin
      longint cycle_start;
      if (at_ns < plan[row].from_ns || at_ns >= plan[row].to_ns || at_ns < plan[row].base) continue;
      cycle_start = plan[row].base + (at_ns - plan[row].base) / plan[row].cycle_time
          * plan[row].cycle_time;
      entry_start = cycle_start;
      for (int entry = 0; entry < plan[row].entries; entry++) begin
        if (entry == plan[row].entries - 1) entry_end = cycle_start + plan[row].cycle_time;
        else entry_end = entry_start + plan[row].interval[entry];
        if (at_ns < entry_end) begin
          if (entry_start < plan[row].from_ns) entry_start = plan[row].from_ns;
          if (entry_end > plan[row].to_ns) entry_end = plan[row].to_ns;
          mask = plan[row].mask[entry];
          return 1'b1;
        end
        entry_start = entry_end;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic window_of(input int traffic_class, input longint at_ns,
                                     output longint open_ns, output longint close_ns);
    longint entry_start;
    longint entry_end;
    int     mask;
    if (!entry_at(at_ns, open_ns, close_ns, mask) || !mask[traffic_class]) return 1'b0;
    repeat (64) begin
      if (!entry_at(close_ns, entry_start, entry_end, mask) || !mask[traffic_class]) break;
      close_ns = entry_end;
    end
    repeat (64) begin
      if (!entry_at(open_ns - 1, entry_start, entry_end, mask) || !mask[traffic_class]) break;
      open_ns = entry_start;
    end
    return 1'b1;
  endfunction

  // Every planned frame dequeued before the given time, measured at the MAC
  task automatic check_wire(input longint dequeued_before);
    longint open_ns;
    longint close_ns;
    longint start_ns;
    longint end_ns;
    logic   opened;
    foreach (records[index]) begin
      if (records[index].port >= plan_ports || !plan_classes[records[index].traffic_class]
          || records[index].sync_ns >= dequeued_before) begin
        continue;
      end
      start_ns = wire_start_ns(index);
      end_ns   = wire_end_ns(index);
      check(start_ns >= 0, $sformatf(
            "port %0d class %0d frame dequeued at %0d ns never reached the wire",
            records[index].port,
            records[index].traffic_class,
            records[index].sync_ns
            ));
      opened = window_of(records[index].traffic_class, start_ns, open_ns, close_ns);
      check(opened && end_ns <= close_ns, $sformatf(
            "port %0d class %0d on the wire from %0d to %0d ns, outside every open window",
            records[index].port,
            records[index].traffic_class,
            start_ns,
            end_ns
            ));
    end
  endtask

  function automatic int count_wire(input int port, input int traffic_class, input longint from_ns,
                                    input longint to_ns);
    int     total = 0;
    longint start_ns;
    foreach (records[index]) begin
      start_ns = wire_start_ns(index);
      if (records[index].port == port && records[index].traffic_class == traffic_class
          && start_ns >= from_ns && start_ns < to_ns) begin
        total++;
      end
    end
    return total;
  endfunction

  task automatic check_count(input string label, input int port, input int traffic_class,
                             input longint from_ns, input longint to_ns, input int lowest,
                             input int highest);
    int seen = count_wire(port, traffic_class, from_ns, to_ns);
    if (debug && (seen < lowest || seen > highest)) begin
      foreach (records[index]) begin
        longint start_ns = wire_start_ns(index);
        if (records[index].port == port && start_ns >= from_ns - 1500 && start_ns < to_ns + 200)
        begin
          $display("port %0d class %0d cycle %0d dequeued %0d ns, wire %0d to %0d ns", port,
                   records[index].traffic_class, records[index].cycle, records[index].sync_ns,
                   start_ns, wire_end_ns(index));
        end
      end
    end
    check(seen >= lowest && seen <= highest, $sformatf(
          "%s: port %0d class %0d sent %0d frames from %0d to %0d ns, expected %0d to %0d",
          label,
          port,
          traffic_class,
          seen,
          from_ns,
          to_ns,
          lowest,
          highest
          ));
  endtask

  function automatic plan_t two_entry_plan(input longint base, input int first_mask,
                                           input int first_interval, input int cycle_time);
    plan_t row;
    row.from_ns     = base;
    row.to_ns       = base + 1000 * longint'(cycle_time);
    row.base        = base;
    row.cycle_time  = cycle_time;
    row.entries     = 2;
    row.mask        = '{default: 0};
    row.interval    = '{default: 0};
    row.mask[0]     = first_mask;
    row.interval[0] = first_interval;
    row.interval[1] = cycle_time - first_interval;
    return row;
  endfunction

  task automatic gated_ports(input int ports_used, input int classes, input int lead);
    plan_ports    = ports_used;
    mac_line_rate = 1'b1;
    for (int port = 0; port < ports_used; port++) begin
      csr.port[port].edit_mode  = EDIT_TRANSPARENT;
      csr.port[port].byte_limit = 16'd192;
      for (int bank = 0; bank < 2; bank++) begin
        table_write(TBL_GATE, 1'(bank), port * 32 + 17, timing_word(8'h00, lead));
      end
      for (int class_index = 0; class_index < classes; class_index++) begin
        frame_length[port*NUM_TC+class_index] = 64;
        frame_tagged[port*NUM_TC+class_index] = 1'b0;
        backlog[port*NUM_TC+class_index]      = -1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Swap while entry 0 is fetched
  // ---------------------------------------------------------------------------
  // Bank 0 opens class 0 for the first 600 ns and bank 1 class 1 for the
  // first 400 ns of a 1,000 ns cycle. Each trial enables the shadow bank's
  // list from Tn, then the active bank's list, which sends ports 0 to 3 to
  // wait and fetch entry 0, and swaps the banks k cycles after the last
  // write (k = 0 to 24). With the writes 5 cycles apart per port this
  // places the swap 0 to 40 cycles after the enable, so on some ports the
  // fetch is in flight. Every port must then run the other bank's list from
  // Tn and send only its class. The list is disabled in its third cycle, so
  // it stops at Tn + 3,000.

  task automatic case_gate_fetch_swap();
    localparam int USED = 4;
    localparam int LEAD = 40;
    int     first_interval [2];
    int     second_interval[2];
    int     lowest;
    int     highest;
    int     duration;
    longint next_base;
    logic   next_bank;
    first_interval  = '{600, 400};
    second_interval = '{400, 600};
    duration        = wire_ns(84);
    plan_classes    = 8'h03;
    gated_ports(USED, 2, LEAD);
    for (int port = 0; port < USED; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        table_write(TBL_GATE, 1'(bank), port * 32, entry_word(1 << bank, first_interval[bank]));
        table_write(TBL_GATE, 1'(bank), port * 32 + 1, entry_word(8'h00, second_interval[bank]));
      end
    end

    for (int trial = 0; trial < 25; trial++) begin
      next_bank = !csr.active_bank;
      next_base = longint'(sync_time) + 1500;
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, next_bank, port * 32 + 16, schedule_word(next_base, 1000, 1, 1'b1));
      end
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, !next_bank, port * 32 + 16, schedule_word(
                    longint'(sync_time) + 4000, 1000, 1, 1'b1));
      end
      run_cycles(trial);
      @(negedge clk);
      csr.active_bank = next_bank;
      plan.push_back(two_entry_plan(next_base, 1 << next_bank, first_interval[next_bank], 1000));
      plan[$].to_ns = next_base + 3000;

      while (longint'(sync_time) < next_base + 2100) run_cycles(1);
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, next_bank, port * 32 + 16, schedule_word(next_base, 1000, 1, 1'b0));
      end
      while (longint'(sync_time) < next_base + 3200) run_cycles(1);

      lowest  = fit(first_interval[next_bank], LEAD, late_ns(USED), duration);
      highest = fit(first_interval[next_bank], LEAD, 0, duration);
      for (int port = 0; port < USED; port++) begin
        check(gate_bank[port] == next_bank, $sformatf(
              "trial %0d: gate_bank of port %0d is not bank %0d", trial, port, next_bank));
        for (int list_cycle = 0; list_cycle < 3; list_cycle++) begin
          longint open_ns = next_base + list_cycle * 1000;
          check_count($sformatf("fetch_swap trial %0d", trial), port, int'(next_bank), open_ns,
                      open_ns + first_interval[next_bank], lowest, highest);
        end
      end
    end
    check_wire(longint'(sync_time));
    $display("gate_fetch_swap: %0d frames in 25 trials", records.size());
  endtask

  // ---------------------------------------------------------------------------
  // Swap and stop while waiting, under traffic
  // ---------------------------------------------------------------------------
  // While a port waits, bank 0 holds class 0 open and bank 1 class 1. The
  // lists open class 2 (bank 0) and class 3 (bank 1) for a single 3,000 ns
  // entry. Each trial sends ports 0 to 3 to wait on the active bank's list,
  // swaps to the other bank, whose list is enabled from Tn, and disables
  // that list 2 * trial cycles later. The wait state has no exit on a
  // disabled list, so a port that was already waiting on the new list runs
  // its one cycle from Tn and returns to idle at its end. A disable that
  // lands before the port has left idle keeps it idle. Both outcomes are
  // accepted while the disable lands within 12 cycles of the swap, and
  // from then on the cycle must run. The line idles only at the end of a
  // list cycle. Every frame moves the projection by its exact wire time, so
  // G(p) stays within lead plus 1 ns of the wire however long the line has
  // been busy. The lowest count of the list's class therefore allows, beside
  // lead, the selection latency and that nanosecond, only for the wire time
  // that the MAC still owes at Tn for the frames sent through the hold mask.
  // This count fails a projection that gains 0.8 ns per frame at 10 Gb/s
  // over the 13,730 ns of busy line before the list of trial 2.

  task automatic case_gate_swap_stop();
    localparam int USED = 4;
    localparam int LEAD = 40;
    localparam int LIST_NS = 3000;
    int     first_index;
    int     swap_cycle;
    int     stop_cycle;
    int     duration;
    int     lowest;
    longint held_end;
    longint room;
    longint busy_from   [USED];
    int     listed;
    int     old_class;
    int     new_class;
    longint next_base;
    longint end_ns;
    logic   next_bank;
    duration     = wire_ns(84);
    plan_classes = 8'h0C;
    gated_ports(USED, 4, LEAD);
    for (int port = 0; port < USED; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        table_write(TBL_GATE, 1'(bank), port * 32, entry_word(8'h04 << bank, LIST_NS));
        table_write(TBL_GATE, 1'(bank), port * 32 + 17, timing_word(8'h01 << bank, LEAD));
      end
    end

    for (int trial = 0; trial < 21; trial++) begin
      next_bank   = !csr.active_bank;
      old_class   = int'(!next_bank);
      new_class   = int'(next_bank);
      next_base   = longint'(sync_time) + 1200;
      end_ns      = next_base + LIST_NS + 2000;
      first_index = records.size();
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, next_bank, port * 32 + 16, schedule_word(next_base, LIST_NS, 0, 1'b1
                    ));
      end
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, !next_bank, port * 32 + 16, schedule_word(
                    longint'(sync_time) + 9000, LIST_NS, 0, 1'b1));
      end
      run_cycles(100);
      @(negedge clk);
      csr.active_bank = next_bank;
      swap_cycle      = cycle;
      run_cycles(2 * trial);
      stop_cycle = cycle;
      for (int port = 0; port < USED; port++) begin
        table_write(TBL_GATE, next_bank, port * 32 + 16, schedule_word(next_base, LIST_NS, 0, 1'b0
                    ));
      end
      plan.push_back(two_entry_plan(next_base, 8'h04 << next_bank, LIST_NS, LIST_NS));
      plan[$].entries = 1;
      plan[$].to_ns   = next_base + LIST_NS;
      while (longint'(sync_time) < next_base) run_cycles(1);
      for (int port = 0; port < USED; port++) busy_from[port] = mac.busy_since[port];
      while (longint'(sync_time) < end_ns) run_cycles(1);

      for (int index = first_index; index < records.size(); index++) begin
        int served = records[index].traffic_class;
        check(served != 2 + old_class, $sformatf(
              "trial %0d: port %0d sent class %0d at %0d ns, the old list never runs",
              trial,
              records[index].port,
              served,
              records[index].sync_ns
              ));
        if (served == old_class) begin
          check(records[index].cycle <= swap_cycle + 10, $sformatf(
                "trial %0d: port %0d sent class %0d %0d cycles after the swap",
                trial,
                records[index].port,
                served,
                records[index].cycle - swap_cycle
                ));
        end
        if (served == new_class) begin
          check(records[index].cycle >= swap_cycle + 2, $sformatf(
                "trial %0d: port %0d sent class %0d before the swap",
                trial,
                records[index].port,
                served
                ));
        end
      end

      for (int port = 0; port < USED; port++) begin
        string label = $sformatf("swap_stop trial %0d", trial);
        listed = count_wire(port, 2 + new_class, next_base, next_base + LIST_NS);

        // Wire time still owed at Tn, in fifths of a nanosecond
        held_end = 5 * next_base;
        foreach (records[index]) begin
          if (records[index].port != port || records[index].traffic_class == 2 + new_class
              || records[index].sync_ns >= next_base + 8 * NS_PER_CYCLE
              || !mac.wire_end.exists(index)) begin
            continue;
          end
          if (mac.wire_end[index] > held_end) held_end = mac.wire_end[index];
        end
        room = 5 * longint'(LIST_NS - LEAD - late_ns(USED) - 1) - (held_end - 5 * next_base);
        lowest = (room < 0) ? 0 : int'(room / (84 * BYTE_FIFTHS));
        if (port == 0) begin
          $display(
              "gate_swap_stop: trial %0d port 0 sent %0d class %0d frames in its list cycle, %0d ns after the line went busy, %0d ns owed at Tn, lowest %0d",
              trial, listed, 2 + new_class, next_base - busy_from[0] / 5,
              (held_end - 5 * next_base) / 5, lowest);
        end
        if (listed != 0 || stop_cycle + 5 * port - swap_cycle >= 12) begin
          check_count(label, port, 2 + new_class, next_base, next_base + LIST_NS, lowest, fit(
                      LIST_NS, LEAD, 0, duration));
          foreach (records[index]) begin
            if (index < first_index || records[index].port != port) continue;
            check(
                records[index].traffic_class != new_class
                  || records[index].sync_ns < next_base + 8 * NS_PER_CYCLE
                  || records[index].sync_ns >= next_base + LIST_NS,
                $sformatf(
                "%s: port %0d class %0d dequeued at %0d ns while the list ran",
                label,
                port,
                new_class,
                records[index].sync_ns
                ));
          end
        end

        // The hold mask keeps the line busy once the list has stopped
        check_count(label, port, new_class, next_base + LIST_NS + 400, end_ns - 300,
                    int'((end_ns - 300 - next_base - LIST_NS - 400) * 5 / (84 * BYTE_FIFTHS)) - 1,
                    1000);
      end
    end
    check_wire(longint'(sync_time));
    $display("gate_swap_stop: %0d frames in 21 trials, line busy from %0d ns", records.size(),
             mac.busy_since[0] / 5);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle end with the entry 0 fetch outstanding
  // ---------------------------------------------------------------------------
  // Entry 0 opens class 0 for 600 ns, entry 1 shuts every gate for 1,000 ns
  // and the last entry opens class 1 for the remaining 400 ns of a 2,000 ns
  // cycle. In every second cycle synchronized time jumps, during entry 1
  // with the wire idle, to 2j ns before the cycle end (j = 0 to 40). The
  // port then enters the last entry and fetches the next entry 0, and s
  // reaches the cycle end while that fetch may still be outstanding. The
  // next cycle must keep its time base, so its class 0 frames stay inside
  // the planned window and lose at most the fetch time.

  task automatic case_gate_cycle_fetch();
    localparam int USED = 4;
    localparam int LEAD = 40;
    localparam int CYCLES = 82;
    longint base;
    longint cycle_start;
    int     duration;
    int     late;
    duration     = wire_ns(84);
    plan_classes = 8'h03;
    gated_ports(USED, 2, LEAD);
    base = longint'(sync_time) + 1000;
    for (int port = 0; port < USED; port++) begin
      table_write(TBL_GATE, 1'b0, port * 32, entry_word(8'h01, 600));
      table_write(TBL_GATE, 1'b0, port * 32 + 1, entry_word(8'h00, 1000));
      table_write(TBL_GATE, 1'b0, port * 32 + 2, entry_word(8'h02, 400));
      table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(base, 2000, 2, 1'b1));
    end
    plan.push_back(two_entry_plan(base, 8'h01, 600, 2000));
    plan[0].entries     = 3;
    plan[0].interval[1] = 1000;
    plan[0].mask[2]     = 8'h02;
    plan[0].interval[2] = 400;
    plan[0].to_ns       = base + CYCLES * 2000;

    for (int list_cycle = 0; list_cycle < CYCLES; list_cycle++) begin
      cycle_start = base + list_cycle * 2000;
      while (longint'(sync_time) < cycle_start + 900) run_cycles(1);
      if (list_cycle == CYCLES - 1) begin
        for (int port = 0; port < USED; port++) begin
          table_write(TBL_GATE, 1'b0, port * 32 + 16, schedule_word(base, 2000, 2, 1'b0));
        end
      end
      if (list_cycle % 2 == 1) begin
        for (int port = 0; port < USED; port++) begin
          check(mac.wire_free[port] <= wire_fifths() && owed_from[port].size() == 0,
                $sformatf("port %0d wire busy at the time jump of cycle %0d", port, list_cycle));
        end
        @(negedge clk);
        sync_jump = cycle_start + 2000 - 2 * (list_cycle / 2) - (longint'(sync_time) +
                                                                  NS_PER_CYCLE);
      end
    end
    while (longint'(sync_time) < base + CYCLES * 2000 + 200) run_cycles(1);

    check_wire(longint'(sync_time));
    for (int list_cycle = 0; list_cycle < CYCLES; list_cycle++) begin
      cycle_start = base + list_cycle * 2000;
      late = late_ns(USED) + ((list_cycle % 2 == 0 && list_cycle > 0) ? FETCH_NS : 0);
      for (int port = 0; port < USED; port++) begin
        check_count($sformatf("cycle_fetch cycle %0d", list_cycle), port, 0, cycle_start,
                    cycle_start + 600, fit(600, LEAD, late, duration), fit(600, LEAD, 0, duration));
        if (list_cycle % 2 == 1) begin
          check_count($sformatf("cycle_fetch cycle %0d", list_cycle), port, 1, cycle_start + 1600,
                      cycle_start + 2000, 0, 0);
        end else begin
          check_count($sformatf("cycle_fetch cycle %0d", list_cycle), port, 1, cycle_start + 1600,
                      cycle_start + 2000, fit(400, LEAD, late_ns(USED), duration), fit(
                      400, LEAD, 0, duration));
        end
      end
    end
    check(gate_bank[0] == 1'b0, "gate_bank of port 0 left bank 0");
  endtask

  // ---------------------------------------------------------------------------
  // Window over three entries
  // ---------------------------------------------------------------------------
  // Entries 0 to 2 open classes 0, 1 and 2 for I ns each (500 ns in the
  // large build, 2,000 in the small), and entry 3 shuts them for I ns.
  // Class 1 sends 1,400-byte frames (W = 1,420), which need more than two
  // entries and fit the three, and class 2 700-byte frames (W = 720), which
  // need more than one entry and fit two. The gate check sees a window as
  // closing at the end of the entry after the current one, so class 1 may
  // never leave while the list runs, and class 2 leaves in every cycle.
  // After six cycles the list stops and the hold mask opens class 1 alone.

  task automatic case_gate_long_window();
    localparam int LEAD = 40;
    localparam int CYCLES = 6;
    int     interval;
    int     long_ns;
    int     middle_ns;
    longint base;
    longint list_end;
    interval     = (CFG.line_rate_mbps >= 10000) ? 500 : 2000;
    long_ns      = wire_ns(1420);
    middle_ns    = wire_ns(720);
    plan_classes = 8'h07;
    gated_ports(1, 3, LEAD);
    frame_length[1] = 1400;
    frame_length[2] = 700;
    check(long_ns > 2 * interval && long_ns + LEAD <= 3 * interval,
          "class 1 frames do not need exactly three entries");
    check(middle_ns + LEAD > interval && middle_ns + LEAD + late_ns(1) <= 2 * interval,
          "class 2 frames do not need exactly two entries");

    base     = longint'(sync_time) + 1000;
    list_end = base + CYCLES * 4 * interval;
    for (int entry = 0; entry < 4; entry++) begin
      table_write(TBL_GATE, 1'b0, entry, entry_word((entry < 3) ? 8'h07 : 8'h00, interval));
    end
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, 4 * interval, 3, 1'b1));
    plan.push_back(two_entry_plan(base, 8'h07, interval, 4 * interval));
    plan[0].entries     = 4;
    plan[0].mask[1]     = 8'h07;
    plan[0].interval[1] = interval;
    plan[0].mask[2]     = 8'h07;
    plan[0].interval[2] = interval;
    plan[0].interval[3] = interval;
    plan[0].to_ns       = list_end;

    while (longint'(sync_time) < list_end - 4 * interval + 100) run_cycles(1);
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, 4 * interval, 3, 1'b0));
    while (longint'(sync_time) < list_end + 100) run_cycles(1);
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h02, LEAD));
    while (longint'(sync_time) < list_end + 3 * long_ns) run_cycles(1);

    foreach (records[index]) begin
      if (records[index].traffic_class == 1) begin
        check(records[index].sync_ns >= list_end, $sformatf(
              "class 1 frame of %0d ns dequeued at %0d ns while the list ran",
              long_ns,
              records[index].sync_ns
              ));
      end else begin
        longint start_ns = wire_start_ns(index);
        check(start_ns < list_end, $sformatf(
              "class %0d on the wire at %0d ns after the list stopped",
              records[index].traffic_class,
              start_ns
              ));
      end
    end
    check_wire(list_end);
    for (int list_cycle = 0; list_cycle < CYCLES; list_cycle++) begin
      longint cycle_start = base + list_cycle * 4 * interval;
      check_count($sformatf("long_window cycle %0d", list_cycle), 0, 2, cycle_start,
                  cycle_start + 3 * interval, 1, 3 * interval / middle_ns);
      check_count($sformatf("long_window cycle %0d", list_cycle), 0, 0, cycle_start,
                  cycle_start + 3 * interval, 1, 3 * interval / wire_ns(84));
    end
    check(count_wire(0, 1, list_end, list_end + 3 * long_ns) >= 1,
          "class 1 sent nothing through the hold mask after the list");
    $display("long_window: classes 0 1 2 sent %0d %0d %0d", count_wire(0, 0, 0, list_end + 100000),
             count_wire(0, 1, 0, list_end + 100000), count_wire(0, 2, 0, list_end + 100000));
  endtask

  // 1,500-byte frames (W = 1,520) at I = 0.5 byte per tick. Port 0 has
  // lo_credit 500, so every charge stops at -500 and the class is eligible
  // again 1,000 ticks later: a dequeue every 1,004 cycles, the four extra
  // cycles being the charge latency and the selection. Port 1 has lo_credit
  // 2,000 and is charged the whole 1,520, one frame every 3,040 cycles. Its
  // first frame can wait a slot behind port 0 while its credit rises above
  // 0, so its first gap is taken within a few cycles of 3,040.
  task automatic case_cbs_floor();
    int lo_credit[2];
    int interval [2];
    int previous;
    int seen;
    lo_credit = '{500, 2000};
    interval  = '{1004, 3040};
    for (int port = 0; port < 2; port++) begin
      csr.port[port].edit_mode = EDIT_TRANSPARENT;
      table_write(TBL_SHAPER, 1'b0, port * NUM_TC + 5, shaper_word(
                  1, 32'h00_8000, 4000, lo_credit[port], 0));
      frame_length[port*NUM_TC+5] = 1500;
      frame_tagged[port*NUM_TC+5] = 1'b0;
      backlog[port*NUM_TC+5]      = -1;
    end
    run_cycles(13000);
    for (int port = 0; port < 2; port++) begin
      previous = -1;
      seen     = 0;
      foreach (records[index]) begin
        if (records[index].port != port) continue;
        if (previous >= 0) begin
          check(
              records[index].cycle - previous == interval[port]
                  || (port == 1 && seen == 1 && records[index].cycle - previous >= interval[port] - 4
                  && records[index].cycle - previous <= interval[port] + 2),
              $sformatf(
              "port %0d dequeues %0d cycles apart, expected %0d",
              port,
              records[index].cycle - previous,
              interval[port]
              ));
        end
        previous = records[index].cycle;
        seen++;
      end
      check(seen >= 13000 / interval[port], $sformatf("port %0d sent %0d frames", port, seen));
    end
  endtask

  // Class 5 of port 0 (84 wire bytes, I = 0.5, hi_credit 200) is backlogged
  // behind a shut hold mask for 2,000 cycles, so its credit stops at 200.
  // Opened, it sends three frames back to back (200 - 3 * 84 + accrual is
  // about -45), waits some 90 cycles for its credit to reach 0, and then
  // sends every 168 cycles as in cbs_insert.
  task automatic case_cbs_ceiling();
    int open_cycle;
    int gap;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 0));
    table_write(TBL_SHAPER, 1'b0, 5, shaper_word(1, 32'h00_8000, 200, 2000, 0));
    frame_length[5] = 64;
    frame_tagged[5] = 1'b0;
    backlog[5]      = -1;
    run_cycles(2000);
    check(records.size() == 0, $sformatf("%0d frames left through a shut gate", records.size()));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'hFF, 0));
    open_cycle = cycle;
    run_cycles(3000);
    check(records.size() >= 3 + 2900 / 168, $sformatf("%0d frames after opening", records.size()));
    for (int index = 1; index < records.size(); index++) begin
      gap = records[index].cycle - records[index-1].cycle;
      if (index < 3) begin
        check(gap <= 8, $sformatf("burst frame %0d came %0d cycles after the last", index, gap));
      end else if (index == 3) begin
        check(gap >= 85 && gap <= 100, $sformatf("fourth frame came %0d cycles after the burst", gap
              ));
      end else begin
        check(gap == 168, $sformatf(
              "frame %0d came %0d cycles after the last, expected 168", index, gap));
      end
    end
    check(records[0].cycle - open_cycle <= 10, "first frame late after the gate opened");
  endtask

  // ---------------------------------------------------------------------------
  // Deficit limits
  // ---------------------------------------------------------------------------
  // The model replays the dequeues of a port in order with the rules of the
  // deficit round robin, saturating both updates at -2^17 and 2^17 - 1. While
  // one class is held open it must be that class, and while both are open the
  // class the model offers.

  localparam longint DEFICIT_MAX = (longint'(1) << 17) - 1;
  localparam longint DEFICIT_MIN = -(longint'(1) << 17);

  int hold_cycle[PORTS][$];
  int hold_mask [PORTS][$];

  function automatic longint saturate(input longint value);
    if (value > DEFICIT_MAX) return DEFICIT_MAX;
    if (value < DEFICIT_MIN) return DEFICIT_MIN;
    return value;
  endfunction

  task automatic set_hold(input int port, input int mask);
    hold_cycle[port].push_back(cycle);
    hold_mask[port].push_back(mask);
    table_write(TBL_GATE, 1'b0, port * 32 + 17, timing_word(mask, 0));
  endtask

  task automatic check_deficits(input int port, input int quantum[2], input string label,
                                output longint peak, output int longest_run);
    longint deficit  [2];
    int     pointer;
    int     mask;
    int     settled;
    int     served;
    int     expected;
    int     run;
    logic   visit;
    deficit     = '{0, 0};
    pointer     = 0;
    peak        = 0;
    longest_run = 0;
    run         = 0;
    foreach (records[index]) begin
      if (records[index].port != port) continue;
      served  = records[index].traffic_class;
      mask    = 8'hFF;
      settled = 0;
      foreach (hold_cycle[port][phase]) begin
        if (hold_cycle[port][phase] <= records[index].cycle) begin
          mask    = hold_mask[port][phase];
          settled = records[index].cycle >= hold_cycle[port][phase] + 12;
        end
      end
      if (settled) begin
        if (mask == 8'h03) expected = (deficit[pointer] >= 0) ? pointer : 1 - pointer;
        else expected = (mask == 8'h01) ? 0 : 1;
        check(served == expected, $sformatf(
              "%s: dequeue at cycle %0d is class %0d, expected %0d (deficits %0d %0d, pointer %0d)",
              label,
              records[index].cycle,
              served,
              expected,
              deficit[0],
              deficit[1],
              pointer
              ));
      end
      visit = !(served == pointer && deficit[pointer] >= 0);
      if (visit) begin
        pointer         = served;
        deficit[served] = saturate(deficit[served] + quantum[served]);
        if (deficit[served] > peak) peak = deficit[served];
        run = 0;
      end
      deficit[served] = saturate(deficit[served] - (frame_length[port*NUM_TC+served] + 20));
      run++;
      if (run > longest_run) longest_run = run;
      if (deficit[served] > peak) peak = deficit[served];
      if (-deficit[served] > peak) peak = -deficit[served];
    end
  endtask

  // Port 0: both classes have quantum 65,535 and 84-byte wire lengths. The
  // hold mask hands the port to one class at a time, seven times, so every
  // hand-over is a visit and each class passes 2^17 - 1. Opened together,
  // the class in hand then keeps the port for about 1,500 frames.
  // Port 1: class 0 sends 1,500-byte frames with quantum 16 alone for 120
  // frames, so its deficit reaches -2^17 after 87. Opened with class 1
  // (quantum 840, 84-byte frames), class 0 must then send one frame per
  // visit and class 1 eleven or ten.
  task automatic case_drr_limits();
    int     quantum_upper[2];
    int     quantum_lower[2];
    longint peak;
    int     longest_run;
    quantum_upper = '{65535, 65535};
    quantum_lower = '{16, 840};
    for (int port = 0; port < 2; port++) begin
      csr.port[port].edit_mode = EDIT_TRANSPARENT;
      for (int class_index = 0; class_index < 2; class_index++) begin
        int queue = port * NUM_TC + class_index;
        int quantum = (port == 0) ? quantum_upper[class_index] : quantum_lower[class_index];
        table_write(TBL_SHAPER, 1'b0, queue, shaper_word(2, 0, 0, 0, quantum));
        frame_length[queue] = (port == 1 && class_index == 0) ? 1500 : 64;
        frame_tagged[queue] = 1'b0;
      end
    end
    set_hold(0, 8'h01);
    set_hold(1, 8'h01);
    for (int queue = 0; queue < 2; queue++) begin
      backlog[queue]        = -1;
      backlog[NUM_TC+queue] = -1;
    end

    for (int phase = 1; phase < 7; phase++) begin
      run_cycles(300);
      set_hold(0, (phase % 2 == 1) ? 8'h02 : 8'h01);
    end
    run_cycles(300);
    set_hold(0, 8'h03);
    while (count_records(1, 0, 0, cycle) < 120) run_cycles(1);
    set_hold(1, 8'h03);
    run_cycles(20000);

    check_deficits(0, quantum_upper, "upper", peak, longest_run);
    check(peak == DEFICIT_MAX, $sformatf("port 0 deficit peaked at %0d", peak));
    check(longest_run > 1400, $sformatf("port 0 longest run %0d frames", longest_run));
    $display("drr_limits: port 0 peak %0d, longest run %0d", peak, longest_run);
    check_deficits(1, quantum_lower, "lower", peak, longest_run);
    check(peak == -DEFICIT_MIN, $sformatf("port 1 deficit reached %0d", -peak));
    check(count_records(1, 1, 0, cycle) > 50, "port 1 class 1 was not served after opening");
    $display("drr_limits: port 1 class 1 sent %0d frames", count_records(1, 1, 0, cycle));
  endtask

  // ===========================================================================
  // Steps of synchronized time
  // ===========================================================================

  int     step_cycle[$];
  longint step_ns   [$];

  // Step synchronized time by delta ns, with sync_time_valid low in the
  // cycle that shows the new time
  task automatic sync_step(input longint delta);
    @(negedge clk);
    step_ns.push_back(longint'(sync_time) + NS_PER_CYCLE + delta);
    sync_jump = delta;
    sync_drop = 1;
    run_cycles(1);
    step_cycle.push_back(cycle);
  endtask

  // Stop the traffic and let the MAC finish every frame
  task automatic drain_port(input int port);
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      backlog[port*NUM_TC+class_index] = 0;
    end
    run_cycles(20);
    while (owed_from[port].size() != 0 || mac.unreported(port) != 0) run_cycles(1);
  endtask

  // Every frame of port 0 must hold the wire inside one open window of its
  // class, in the time base of the s its gate check used. Overruns are
  // counted before the check fails, with the cycles from the last step.
  task automatic check_step_windows(input string label);
    int     overruns = 0;
    longint worst = 0;
    int     first_after = -1;
    int     last_after = -1;
    longint open_ns;
    longint close_ns;
    foreach (records[index]) begin
      longint start_ns = wire_start_ns(index);
      longint end_ns = wire_end_ns(index);
      logic   opened;
      int     after;
      if (records[index].port != 0) continue;
      check(start_ns >= 0, $sformatf("%s: frame accepted in cycle %0d never reached the wire",
                                     label, records[index].cycle));
      opened = window_of(records[index].traffic_class, start_ns, open_ns, close_ns);
      if (opened && end_ns <= close_ns) continue;
      after = -1;
      foreach (step_cycle[step]) begin
        if (step_cycle[step] <= records[index].cycle) after = records[index].cycle - step_cycle[step];
      end
      overruns++;
      if (opened && end_ns - close_ns > worst) worst = end_ns - close_ns;
      if (first_after < 0 || after < first_after) first_after = after;
      if (after > last_after) last_after = after;
      if (debug || overruns <= 4) begin
        $display("%s: class %0d accepted %0d cycles after a step, wire %0d to %0d ns, %s %0d ns",
                 label, records[index].traffic_class, after, start_ns, end_ns,
                 opened ? "window closes at" : "no open window, window of start", close_ns);
      end
    end
    $display("%s: %0d frames, %0d outside their windows, worst overrun %0d ns, %0d to %0d cycles after a step",
             label, records.size(), overruns, worst, first_after, last_after);
    check(overruns == 0, $sformatf("%s: %0d frames outside their windows", label, overruns));
  endtask

  // ---------------------------------------------------------------------------
  // Forward steps
  // ---------------------------------------------------------------------------
  // Entry 0 opens classes 0 to 3 and entry 1 classes 4 to 7, each for half of
  // a 6,000 ns cycle (18,000 ns in the small build), with a lead of 150 ns and
  // a byte limit of 6,000. Every class stays backlogged with frames of 800 to
  // 1,500 bytes, so O(p) is several frames deep when synchronized time jumps
  // three cycle times forward in the middle of entry 0 of list cycle 3. The
  // jump is repeated three more times, four list cycles apart. Each list
  // cycle that follows a step in full must carry at least as many frames of
  // each half as fit its window from lead plus the selection latency.

  task automatic case_sync_step_forward();
    localparam int LEAD = 150;
    localparam int STEPS = 4;
    int     scale;
    int     half;
    int     cycle_time;
    int     lowest;
    longint base;
    longint resume;
    scale      = (CFG.line_rate_mbps >= 10000) ? 1 : 3;
    half       = 3000 * scale;
    cycle_time = 2 * half;
    lowest     = fit(half, LEAD, late_ns(1), wire_ns(1520));
    mac_line_rate          = 1'b1;
    plan_ports             = 1;
    plan_classes           = 8'hFF;
    csr.port[0].edit_mode  = EDIT_TRANSPARENT;
    csr.port[0].byte_limit = 16'd6000;
    base                   = longint'(sync_time) + 20000 * scale;
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h0F, half));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'hF0, half));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, LEAD));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, cycle_time, 1, 1'b1));
    plan.push_back(two_entry_plan(base, 8'h0F, half, cycle_time));
    plan[0].mask[1] = 8'hF0;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      length_low[class_index]   = 800;
      length_high[class_index]  = 1500;
      frame_length[class_index] = 800 + 100 * class_index;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end

    for (int step = 0; step < STEPS; step++) begin
      longint at = base + longint'(3 + 7 * step) * cycle_time + half / 2;
      while (longint'(sync_time) < at) run_cycles(1);
      sync_step(3 * cycle_time);
    end
    while (longint'(sync_time) < base + 31 * longint'(cycle_time)) run_cycles(1);
    drain_port(0);

    check_step_windows("sync_step_forward");
    for (int step = 0; step < STEPS; step++) begin
      resume = base + longint'(7 + 7 * step) * cycle_time;
      check(count_wire_mask(0, 8'h0F, resume, resume + half, 0) >= lowest, $sformatf(
            "step %0d: classes 0 to 3 sent %0d frames in the cycle from %0d ns, expected %0d",
            step, count_wire_mask(0, 8'h0F, resume, resume + half, 0), resume, lowest));
      check(count_wire_mask(0, 8'hF0, resume + half, resume + cycle_time, 0) >= lowest, $sformatf(
            "step %0d: classes 4 to 7 sent %0d frames in the cycle from %0d ns, expected %0d",
            step, count_wire_mask(0, 8'hF0, resume + half, resume + cycle_time, 0), resume, lowest
            ));
    end
  endtask

  // Frames of the classes in mask that start on the wire in [from_ns, to_ns),
  // counting records from first_index on
  function automatic int count_wire_mask(input int port, input int mask, input longint from_ns,
                                         input longint to_ns, input int first_index);
    int     total = 0;
    longint start_ns;
    for (int index = first_index; index < records.size(); index++) begin
      start_ns = wire_start_ns(index);
      if (records[index].port == port && mask[records[index].traffic_class]
          && start_ns >= from_ns && start_ns < to_ns) begin
        total++;
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Backward step
  // ---------------------------------------------------------------------------
  // Every class is open for the first 2,000 ns of a 3,000 ns cycle and
  // classes 0 to 3 for the rest (three times longer in the small build). The
  // base lies five cycles in the past, the byte limit is 2,000 and every
  // class sends frames of 64 to 400 bytes. After 6,000 cycles synchronized
  // time steps back by three cycle times. The port must be served again
  // within two list cycles of the step, and in every list cycle after that.
  // Classes 0 to 3 are never shut, so in the small build, where the limit
  // holds 6,400 ns of wire time, they keep G(p) past every close of entry 0
  // and classes 4 to 7 are not expected to be served.

  task automatic case_sync_step_backward();
    localparam int LEAD = 150;
    int     scale;
    int     first;
    int     cycle_time;
    int     resumed;
    int     first_index;
    longint base;
    longint stepped_ns;
    longint from_ns;
    scale      = (CFG.line_rate_mbps >= 10000) ? 1 : 3;
    first      = 2000 * scale;
    cycle_time = 3000 * scale;
    mac_line_rate          = 1'b1;
    plan_ports             = 1;
    plan_classes           = 8'hFF;
    csr.port[0].edit_mode  = EDIT_TRANSPARENT;
    csr.port[0].byte_limit = 16'd2000;

    // Move synchronized time on far enough for a base five cycles back
    @(negedge clk);
    sync_jump = 10 * cycle_time;
    run_cycles(2);
    base = longint'(sync_time) - 5 * longint'(cycle_time);

    table_write(TBL_GATE, 1'b0, 0, entry_word(8'hFF, first));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h0F, cycle_time - first));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, LEAD));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(base, cycle_time, 1, 1'b1));
    plan.push_back(two_entry_plan(base, 8'hFF, first, cycle_time));
    plan[0].mask[1] = 8'h0F;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      length_low[class_index]   = 64;
      length_high[class_index]  = 400;
      frame_length[class_index] = 64 + 40 * class_index;
      frame_tagged[class_index] = 1'b0;
      backlog[class_index]      = -1;
    end

    run_cycles(6000);
    first_index = records.size();
    sync_step(-3 * longint'(cycle_time));
    stepped_ns = step_ns[0];
    while (longint'(sync_time) < stepped_ns + 8 * longint'(cycle_time)) run_cycles(1);
    drain_port(0);

    check_step_windows("sync_step_backward");
    if (debug) begin
      for (int index = first_index; index < records.size(); index++) begin
        $display("class %0d accepted %0d sync %0d wire %0d to %0d", records[index].traffic_class,
                 records[index].cycle, records[index].sync_ns, wire_start_ns(index), wire_end_ns(index));
      end
    end
    resumed = -1;
    foreach (records[index]) begin
      if (resumed < 0 && records[index].cycle >= step_cycle[0] + VIEW_AGE) resumed = index;
    end
    check(resumed >= 0, "port 0 sent nothing after the step");
    $display("sync_step_backward: first dequeue %0d cycles and %0d ns after the step",
             records[resumed].cycle - step_cycle[0], records[resumed].sync_ns - stepped_ns);
    check(records[resumed].sync_ns - stepped_ns <= 2 * cycle_time, $sformatf(
          "first dequeue %0d ns after the step, expected within two list cycles of %0d ns",
          records[resumed].sync_ns - stepped_ns, cycle_time));
    from_ns = base + ((stepped_ns - base) / cycle_time + 2) * cycle_time;
    for (int list_cycle = 0; list_cycle < 5; list_cycle++) begin
      longint open_ns = from_ns + list_cycle * longint'(cycle_time);
      int served = 0;
      for (int index = first_index; index < records.size(); index++) begin
        if (records[index].cycle >= step_cycle[0] + VIEW_AGE && records[index].sync_ns >= open_ns
            && records[index].sync_ns < open_ns + cycle_time) begin
          served++;
        end
      end
      check(served >= 1, $sformatf("no dequeue in the list cycle from %0d ns after the step",
                                   open_ns));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // First cycle whose synchronized time has reached a time, and the first
  // cycle from a given one on in which a sampled bit takes a value
  function automatic int reach_cycle(input longint target);
    for (int index = 1; index <= cycle; index++) begin
      if (sync_seen.exists(index) && sync_seen[index] >= target) return index;
    end
    return -1;
  endfunction

  function automatic int request_cycle(input int from, input logic value);
    for (int index = from; index <= cycle; index++) begin
      if (hold_seen.exists(index) && hold_seen[index] == value) return index;
    end
    return -1;
  endfunction

  // Port 0 runs entry 0 (all gates, hold 0, 1,000 ns) and entry 1 (classes 0
  // to 3, hold 1) in a 2,000 ns cycle from T0. hold_request must follow each
  // entry start 7 cycles after the cycle in which sync_time reaches it, and
  // the gate view's mask 6 cycles after it. A preemptable 200-byte frame is
  // dequeued during the hold, after which Xa(p) must advance with s while
  // the request stays high.
  task automatic case_hold_level();
    longint t0;
    int     reach;
    int     change;
    int     advanced;
    int     ahead;
    one_channel = 1'b0;
    t0          = ((longint'(sync_time) + 3000) / 2) * 2;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_SHAPER, 1'b0, 3, shaper_word(0, 0, 0, 0, 0) | (TBL_DATA_W'(1) << 2));
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'hFF, 1000));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h0F, 1000) | (TBL_DATA_W'(1) << 8));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'hFF, 0));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, 2000, 1, 1'b1));
    frame_length[3] = 200;
    frame_tagged[3] = 1'b0;
    while (!hold_request[0] && longint'(sync_time) < t0 + 2000) run_cycles(1);
    backlog[3] = 1;
    while (longint'(sync_time) < t0 + 4100) run_cycles(1);

    check(records.size() == 1 && records[0].channel == 1'b1 && records[0].traffic_class == 3,
          "the preemptable frame was not dequeued once on channel 1");
    for (int boundary = 1; boundary <= 4; boundary++) begin
      logic level;
      level  = boundary % 2 == 1;
      reach  = reach_cycle(t0 + 1000 * boundary);
      change = request_cycle(reach, level);
      check(change == reach + 7, $sformatf(
            "hold_request took %0d at cycle %0d, %0d cycles after sync_time reached %0d",
            level, change, change - reach, t0 + 1000 * boundary));
      check(mask_seen[reach + 5] != mask_seen[reach + 6]
            && mask_seen[reach + 6] == (level ? 8'h0F : 8'hFF), $sformatf(
            "gate mask of entry %0d not in the view 6 cycles after its start", boundary % 2));
    end

    // Xa moves with s in every cycle after a cycle with the request high
    advanced = 0;
    ahead    = 0;
    for (int index = request_cycle(1, 1) + 1; index < cycle; index++) begin
      if (hold_seen[index-1] && index != records[0].cycle + 5) begin
        check(all_seen[index+1] - all_seen[index] == time_t'(sync_seen[index] - sync_seen[index-1]),
              $sformatf("Xa did not advance with s at cycle %0d", index));
        advanced++;
        if (time_before(time_t'(sync_seen[index]), all_seen[index])) ahead++;
      end
    end
    check(advanced > 500 && ahead > 50, $sformatf(
          "Xa checked in %0d held cycles, %0d of them ahead of s", advanced, ahead));
    $display("hold_level: Xa advanced in %0d held cycles, %0d ahead of s", advanced, ahead);
  endtask

  // Port 1 starts a list 2,500 ns in the past, with entry 0 (hold 0) and
  // entry 1 (hold 1) of 1,000 ns each in a 2,000 ns cycle. The engine steps
  // through both entries of the first cycle to entry 0 of the second, so the
  // request must pulse once, for at most one fetch, and then follow each
  // entry start 7 cycles after the cycle in which sync_time reaches it.
  task automatic case_hold_past();
    int     fetch_cycles;
    longint t0;
    int     written;
    int     rise;
    int     fall;
    int     reach;
    int     change;
    one_channel  = 1'b0;
    hold_port    = 1;
    fetch_cycles = 2 * PORTS + 6;
    while (longint'(sync_time) < 6000) run_cycles(1);
    t0 = longint'(sync_time) - 2500;
    table_write(TBL_GATE, 1'b0, 32, entry_word(8'hFF, 1000));
    table_write(TBL_GATE, 1'b0, 32 + 1, entry_word(8'h0F, 1000) | (TBL_DATA_W'(1) << 8));
    table_write(TBL_GATE, 1'b0, 32 + 17, timing_word(8'hFF, 0));
    table_write(TBL_GATE, 1'b0, 32 + 16, schedule_word(t0, 2000, 1, 1'b1));
    written = cycle;
    check(longint'(sync_time) + 4 * fetch_cycles * NS_PER_CYCLE < t0 + 3000,
          "the list did not start early enough in entry 0 of the second cycle");
    while (longint'(sync_time) < t0 + 5000) run_cycles(1);

    rise  = request_cycle(written, 1);
    fall  = request_cycle(rise, 0);
    reach = reach_cycle(t0 + 3000);
    check(rise > written && fall > rise && fall - rise <= fetch_cycles && fall < reach, $sformatf(
          "catch-up pulse from cycle %0d to %0d, list written in %0d, entry 1 starts in %0d",
          rise, fall, written, reach));
    check(request_cycle(fall, 1) == reach + 7, $sformatf(
          "hold_request rose in cycle %0d after the catch-up, expected %0d",
          request_cycle(fall, 1), reach + 7));
    reach  = reach_cycle(t0 + 4000);
    change = request_cycle(reach, 0);
    check(change == reach + 7, $sformatf(
          "hold_request fell in cycle %0d, %0d cycles after sync_time reached %0d",
          change, change - reach, t0 + 4000));
    $display("hold_past: catch-up pulse of %0d cycles", fall - rise);
  endtask

  // Port 0 runs entry 0 (nothing open, hold 0, 1,000 ns), entry 1 (class 3,
  // hold 1, N + 400 ns) and entry 2 (class 0, hold 1, M + 100 ns), with
  // lead 0 and h = 200 ns. Class 3 is preemptable and sends one 500-byte
  // frame (N = 416 ns at 0.8 ns per byte, 1,664 ns at 3.2) at the start of
  // entry 1, so Xa(p) leads s by close to N for the rest of the hold, and
  // Ga(p) > s + h. The hold has lasted far more than h when entry 2 opens,
  // so the express start is s and a 200-byte class 0 frame (M = 176 ns at
  // 0.8, 704 ns at 3.2) fits the window with about 100 ns to spare. Were
  // the start held at s + h, the frame would need 100 ns more than the
  // window has, and class 0 would not be sent at all.
  task automatic case_hold_window();
    localparam int HOLDOVER = 200;
    longint t0;
    int     preempt_ns;
    int     express_ns;
    int     advance;
    int     window;
    longint open_ns;
    int     reach;
    int     express_index;
    one_channel = 1'b0;
    pre_mac_run = 1'b0;
    preempt_ns  = wire_ns(520);
    express_ns  = wire_ns(220);
    advance     = preempt_ns + 400;
    window      = express_ns + 100;
    t0          = ((longint'(sync_time) + 3000) / 2) * 2;
    open_ns     = t0 + 1000 + advance;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    csr.port[0].holdover  = HOLDOVER_W'(HOLDOVER);
    table_write(TBL_SHAPER, 1'b0, 3, shaper_word(0, 0, 0, 0, 0) | (TBL_DATA_W'(1) << 2));
    table_write(TBL_GATE, 1'b0, 0, entry_word(8'h00, 1000));
    table_write(TBL_GATE, 1'b0, 1, entry_word(8'h08, advance) | (TBL_DATA_W'(1) << 8));
    table_write(TBL_GATE, 1'b0, 2, entry_word(8'h01, window) | (TBL_DATA_W'(1) << 8));
    table_write(TBL_GATE, 1'b0, 17, timing_word(8'h00, 0));
    table_write(TBL_GATE, 1'b0, 16, schedule_word(t0, 1000 + advance + window, 2, 1'b1));
    frame_length[0] = 200;
    frame_length[3] = 500;
    frame_tagged[0] = 1'b0;
    frame_tagged[3] = 1'b0;
    backlog[0]      = 1;
    backlog[3]      = 1;
    while (longint'(sync_time) < open_ns + window + 1000) run_cycles(1);

    check(count_records(0, 3, 0, cycle) == 1, "class 3 was not dequeued once");
    reach = reach_cycle(open_ns);
    check(time_t'(all_seen[reach] - time_t'(sync_seen[reach])) > time_t'(HOLDOVER), $sformatf(
          "Xa leads s by %0d ns when the window opens, not more than h",
          all_seen[reach] - time_t'(sync_seen[reach])));
    express_index = -1;
    foreach (records[index]) begin
      if (records[index].traffic_class == 0) express_index = index;
    end
    check(count_records(0, 0, 0, cycle) == 1 && express_index >= 0,
          "the express frame was not sent in the protected window");
    check(hold_seen[records[express_index].cycle] == 1'b1,
          "the express frame was dequeued with hold_request low");
    check_in_window(express_index, open_ns, open_ns + window);
    $display("hold_window: express frame dequeued at %0d ns, window from %0d ns",
             records[express_index].sync_ns, open_ns);
  endtask

  // Class 2 is express and class 5 preemptable in bank 0, and both become
  // backlogged together: the express class goes first although class 5 has
  // the higher priority. With the preemptable MAC stopped, a swap to bank 1
  // makes class 5 express while three of its frames are in flight on
  // channel 1. It must wait for them, and be shown again exactly 2 cycles
  // after the frame_sent pulse of the last one.
  task automatic case_channels();
    int start;
    int last_sent;
    int shown;
    one_channel = 1'b0;
    pre_mac_run = 1'b0;
    csr.port[0].edit_mode = EDIT_TRANSPARENT;
    table_write(TBL_SHAPER, 1'b0, 5, shaper_word(0, 0, 0, 0, 0) | (TBL_DATA_W'(1) << 2));
    table_write(TBL_SHAPER, 1'b1, 5, shaper_word(0, 0, 0, 0, 0));
    frame_length[2] = 100;
    frame_length[5] = 200;
    frame_tagged[2] = 1'b0;
    frame_tagged[5] = 1'b0;
    backlog[2]      = 1;
    backlog[5]      = 3;
    start           = cycle;
    while (records.size() < 4 && cycle < start + 200) run_cycles(1);
    check(records.size() == 4, $sformatf("%0d frames dequeued, expected 4", records.size()));
    check(records[0].traffic_class == 2 && records[0].channel == 1'b0,
          "the express class did not go first");
    for (int index = 1; index < 4; index++) begin
      check(records[index].traffic_class == 5 && records[index].channel == 1'b1, $sformatf(
            "frame %0d is class %0d on channel %0d", index, records[index].traffic_class,
            records[index].channel));
    end
    run_cycles(10);
    check(dut.outstanding[0][1] == 3 * 200, $sformatf(
          "preemptable outstanding %0d, expected 600", dut.outstanding[0][1]));

    // Move class 5 while its frames wait
    backlog[5] = 2;
    @(negedge clk);
    csr.active_bank = 1'b1;
    run_cycles(200);
    check(records.size() == 4, "class 5 dequeued with frames in flight on the other channel");

    pre_mac_run = 1'b1;
    last_sent   = -1;
    shown       = -1;
    start       = cycle;
    while (shown < 0 && cycle < start + 400) begin
      run_cycles(1);
      if (frame_sent[0][1]) last_sent = cycle;
      if (dequeue_valid && shown < 0) shown = cycle;
    end
    check(last_sent > 0 && shown == last_sent + 2, $sformatf(
          "class 5 shown at cycle %0d, last frame_sent at %0d", shown, last_sent));
    check(dequeue.channel == 1'b0 && dequeue.traffic_class == 5,
          "the moved class was not requested on the express channel");
    run_cycles(20);
    check(dut.outstanding[0][1] == 0, "preemptable outstanding not back to 0");
    $display("channels: last frame_sent at %0d, class 5 shown at %0d", last_sent, shown);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cbs_insert";
    debug = $test$plusargs("debug");

    checks = 0;
    cycle  = 0;
    csr    = '0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      csr.port[port].byte_limit     = 16'd4000;
      csr.port[port].ticks_per_byte = (CFG.line_rate_mbps >= 10000) ? 24'h00_624E : 24'h01_8937;
    end
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      backlog[queue]      = 0;
      frame_length[queue] = 64;
      frame_tagged[queue] = 1'b0;
      hide_until[queue]   = 0;
      length_low[queue]   = 0;
      length_high[queue]  = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      owed[port] = 0;
      owed_frames[port].delete();
      in_flight[port] = 0;
      pre_frames[port].delete();
      pre_from[port].delete();
      pre_flight[port] = 0;
    end
    mac.clear();
    pre_mac_run     = 1'b1;
    one_channel     = 1'b1;
    hold_port       = 0;
    mac_line_rate   = $test$plusargs("line_rate_mac");
    sync_jump       = 0;
    sync_drop       = 0;
    sync_offset     = 0;
    port_count      = PORTS;
    queue_count     = NUM_TQ;

    rst_n           = 1'b0;
    enable          = 1'b0;
    now             = '0;
    sync_time       = 64'd1000;
    sync_time_valid = 1'b1;
    tq_nonempty     = '0;
    tq_head         = '0;
    dequeue_ready   = 1'b1;
    mac_bytes       = '0;
    frame_sent      = '0;
    port_allow      = '1;
    tbl_req         = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_cycles(4);

    // Ports are held until the rebase that follows reset, and the first gap
    // of cbs_insert counts from a selection made as soon as the head shows
    while (dut.resync) run_cycles(1);
    @(negedge clk);
    enable = 1'b1;

    case (test_name)
      "cbs_insert":        case_cbs_insert();
      "drr":               case_drr();
      "gate_guard":        case_gate_guard();
      "list_swap":         case_list_swap();
      "slot":              case_slot();
      "tables":            case_tables();
      "gate_wait_swap":    case_gate_wait_swap();
      "gate_list_disable": case_gate_list_disable();
      "gate_fetch_swap":   case_gate_fetch_swap();
      "gate_swap_stop":    case_gate_swap_stop();
      "gate_cycle_fetch":  case_gate_cycle_fetch();
      "gate_long_window":  case_gate_long_window();
      "cbs_floor":         case_cbs_floor();
      "cbs_ceiling":       case_cbs_ceiling();
      "drr_limits":        case_drr_limits();
      "sync_step_forward": case_sync_step_forward();
      "sync_step_backward": case_sync_step_backward();
      "hold_level":        case_hold_level();
      "hold_past":         case_hold_past();
      "channels":          case_channels();
      "hold_window":       case_hold_window();
      default:             fail($sformatf("unknown test %s", test_name));
    endcase

    if (checks == 0) fail("no checks made");
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
