// =============================================================================
// cht_editor_tb.sv : egress editor unit testbench
// =============================================================================

module cht_editor_tb;

  import cht_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LATENCY_CYCLES = 4;
  localparam int STRIP_LATENCY_CYCLES = 5;

  // ===========================================================================
  // Frame record
  // ===========================================================================

  class editor_frame;
    byte unsigned        bytes                                                   [$];
    int                  error_beat;  // -1 for no read error
    cht_job_t            job;
    logic         [ 1:0] mode;  // register value at the dequeue
    logic         [15:0] ethertype;
    bit                  job_taken;
    int                  phase;
    int                  period;  // expected frame period in back-to-back phases
    longint              in_cycle;  // first input beat accepted
  endclass

  // ===========================================================================
  // Clock, reset, time
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n;
  time_t  now;
  longint cycle;

  always #1 clk = ~clk;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic     [            1:0] edit_mode;
  logic     [           15:0] tag_ethertype;
  logic                       job_valid;
  logic                       job_ready;
  cht_job_t                   job;
  logic                       s_axis_tvalid;
  logic                       s_axis_tready;
  logic     [AXIS_DATA_W-1:0] s_axis_tdata;
  logic     [AXIS_KEEP_W-1:0] s_axis_tkeep;
  logic                       s_axis_tlast;
  logic                       s_axis_tuser;
  logic                       m_axis_tvalid;
  logic                       m_axis_tready;
  logic     [AXIS_DATA_W-1:0] m_axis_tdata;
  logic     [AXIS_KEEP_W-1:0] m_axis_tkeep;
  logic                       m_axis_tlast;
  logic                       m_axis_tuser;
  logic     [            3:0] mac_bytes;
  logic                       fcs_error;
  logic                       read_error;
  logic                       length_error;

  cht_editor #(
      .CFG  (CFG),
      .job_t(cht_job_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_ethertype(tag_ethertype),
      .now          (now),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .mac_bytes    (mac_bytes),
      .fcs_error    (fcs_error),
      .read_error   (read_error),
      .length_error (length_error)
  );

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string             test_name;
  int unsigned       seed;
  int                frame_total;
  int                gap_percent;  // input gaps
  int                stall_percent;  // MAC stalls
  int                job_gap_percent;
  int                fcs_bad_percent;
  int                read_error_percent;
  int                length_percent;
  int                tag_percent;
  int                mode_change_percent;
  int                frame_mode_percent;  // mode changes between two dequeues
  int                fixed_mode;  // -1 for changing modes
  bit                short_frames;
  bit                long_frames;
  bit                back_to_back;
  int                reset_count;

  int unsigned       checks;
  int                mode_switches;
  logic        [1:0] previous_mode;
  int                generated;
  int                completed;
  longint            last_progress;

  editor_frame       job_queue                                                [$];
  editor_frame       send_queue                                               [$];
  editor_frame       expect_queue                                             [$];

  function automatic void fail(string message);
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, message, cycle);
    $fatal(1, "editor testbench failure");
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic int unsigned zlib_crc(byte unsigned bytes[$], int count);
    int unsigned crc = 0;
    for (int index = 0; index < count; index++) begin
      crc = tb_crc32_byte(crc, bytes[index]);
    end
    return crc;
  endfunction

  function automatic int unsigned read_le32(byte unsigned bytes[$], int first);
    return {bytes[first+3], bytes[first+2], bytes[first+1], bytes[first]};
  endfunction

  function automatic bit editing(logic [1:0] mode);
    return (mode == EDIT_INSERT) || (mode == EDIT_STRIP);
  endfunction

  function automatic int output_length(editor_frame frame);
    int base;
    base = (frame.job.length < 64) ? 64 : int'(frame.job.length);
    if (!editing(frame.mode)) begin
      return frame.bytes.size();
    end else if (frame.mode == EDIT_INSERT) begin
      return frame.job.tag_present ? base : base + 8;
    end else begin
      return !frame.job.tag_present ? base : ((base - 8 < 64) ? 64 : base - 8);
    end
  endfunction

  // Edited length charged by transmission selection
  function automatic int charge_of(editor_frame frame);
    int length;
    length = int'(frame.job.length);
    case (frame.mode)
      EDIT_INSERT: return frame.job.tag_present ? length : length + 8;
      EDIT_STRIP:  return !frame.job.tag_present ? length : ((length - 8 < 64) ? 64 : length - 8);
      default:     return length;
    endcase
  endfunction

  function automatic void expected_frame(editor_frame frame, time_t t2,
                                         output byte unsigned result[$], output bit abort,
                                         output bit [2:0] events);
    int           received;
    int           data_count;
    int           total;
    bit           fcs_bad;
    bit           read_bad;
    bit           length_bad;
    time_t        delay;
    byte unsigned tag        [8];
    byte unsigned value;
    int unsigned  crc;

    received = frame.bytes.size();
    fcs_bad = (received < 4) ||
        (zlib_crc(frame.bytes, received - 4) != read_le32(frame.bytes, received - 4));
    read_bad = (frame.error_beat >= 0);
    length_bad = (received != int'(frame.job.length));
    events = {fcs_bad, read_bad, length_bad};
    result = {};

    if (!editing(frame.mode)) begin
      result = frame.bytes;
      abort  = read_bad || length_bad;
      return;
    end
    abort = 1'b0;

    delay = t2 - frame.job.t1;
    if (delay[31]) begin
      delay = '1;
    end
    tag[0]     = frame.ethertype[15:8];
    tag[1]     = frame.ethertype[7:0];
    tag[2]     = {frame.job.marked, frame.job.shaped, 4'b0, frame.job.latency_class};
    tag[3]     = 8'h00;
    tag[4]     = delay[31:24];
    tag[5]     = delay[23:16];
    tag[6]     = delay[15:8];
    tag[7]     = delay[7:0];

    data_count = (received >= 4) ? received - 4 : 0;
    total      = output_length(frame);
    for (int position = 0; position < total - 4; position++) begin
      int source;
      source = position;
      if (frame.mode == EDIT_INSERT && !frame.job.tag_present && position >= 12) begin
        source = position - 8;
      end
      if (frame.mode == EDIT_STRIP && frame.job.tag_present && position >= 12) begin
        source = position + 8;
      end
      value = (source < data_count) ? frame.bytes[source] : 8'h00;
      if (frame.mode == EDIT_INSERT && !frame.job.tag_present && position >= 12 &&
          position < 20) begin
        value = tag[position-12];
      end
      if (frame.mode == EDIT_INSERT && frame.job.tag_present && position >= 14 &&
          position < 20) begin
        value = tag[position-12];
      end
      result.push_back(value);
    end

    crc = zlib_crc(result, result.size());
    if (fcs_bad || read_bad || length_bad) begin
      crc = ~crc;
    end
    for (int index = 0; index < 4; index++) begin
      result.push_back(crc[index*8+:8]);
    end
  endfunction

  // ===========================================================================
  // Frame generator
  // ===========================================================================

  function automatic int pick_length();
    int choice;
    choice = $urandom_range(99);
    if (choice < 30) begin
      return $urandom_range(80, 60);
    end else if (choice < 40) begin
      return $urandom_range(1522, 1490);
    end else begin
      return $urandom_range(1522, 60);
    end
  endfunction

  function automatic time_t pick_t1();
    int choice;
    choice = $urandom_range(99);
    if (choice < 70) begin
      return now - time_t'($urandom_range(5000));
    end else if (choice < 80) begin
      return now + time_t'($urandom_range(200, 1));
    end else if (choice < 90) begin
      return now - 32'h7FFF_FF00 + time_t'($urandom_range(400));
    end else begin
      return time_t'($urandom);
    end
  endfunction

  function automatic void make_frame(int length, bit with_tag, int phase, int period);
    editor_frame frame;
    int          body;
    int unsigned crc;
    int          beats;

    frame        = new();
    frame.phase  = phase;
    frame.period = period;
    body         = with_tag ? length + 8 : length;

    // Body, optional tag, good FCS
    for (int index = 0; index < body - 4; index++) begin
      frame.bytes.push_back(8'($urandom));
    end
    if (with_tag) begin
      frame.bytes[12] = 8'h89;
      frame.bytes[13] = 8'($urandom);
    end
    crc = zlib_crc(frame.bytes, frame.bytes.size());
    for (int index = 0; index < 4; index++) begin
      frame.bytes.push_back(crc[index*8+:8]);
    end

    frame.job               = '0;
    frame.job.port          = port_t'($urandom_range(CFG.ports - 1));
    frame.job.handle        = handle_t'($urandom);
    frame.job.length        = len_t'(frame.bytes.size());
    frame.job.t1            = pick_t1();
    frame.job.tag_present   = with_tag;
    frame.job.marked        = 1'($urandom);
    frame.job.shaped        = 1'($urandom);
    frame.job.latency_class = lc_t'($urandom);
    frame.job.traffic_class = tc_t'($urandom);

    // The dequeue reads the port register, and the job carries the value
    frame.mode              = edit_mode;
    frame.job.edit_mode     = edit_mode;
    if (generated > 0 && frame.mode != previous_mode) begin
      mode_switches++;
    end
    previous_mode = frame.mode;

    // Errors
    if ($urandom_range(99) < fcs_bad_percent) begin
      int flipped;
      flipped              = $urandom_range(frame.bytes.size() - 1);
      frame.bytes[flipped] = frame.bytes[flipped] ^ 8'(1 << $urandom_range(7));
    end
    if ($urandom_range(99) < length_percent) begin
      int delta;
      delta = $urandom_range(24, 1);
      if ($urandom_range(1) == 0 && int'(frame.job.length) > delta) begin
        frame.job.length = frame.job.length - len_t'(delta);
      end else begin
        frame.job.length = frame.job.length + len_t'(delta);
      end
    end
    if (short_frames) begin
      case ($urandom_range(
          3
      ))
        0: begin  // received frame ends early
          frame.bytes = frame.bytes[0:$urandom_range(39, 0)];
        end
        1: begin  // job shorter than the received frame
          frame.job.length = len_t'($urandom_range(63, 1));
        end
        2: begin  // received frame longer than the job
          repeat ($urandom_range(40, 1)) frame.bytes.push_back(8'($urandom));
        end
        default: ;
      endcase
    end
    if (long_frames) begin
      // Received length past the job length by 2^16 or 2^17 bytes, good FCS
      repeat (4) void'(frame.bytes.pop_back());
      repeat (1 << $urandom_range(17, 16)) frame.bytes.push_back(8'($urandom));
      crc = zlib_crc(frame.bytes, frame.bytes.size());
      for (int index = 0; index < 4; index++) begin
        frame.bytes.push_back(crc[index*8+:8]);
      end
    end
    beats = (frame.bytes.size() + 7) / 8;
    frame.error_beat = ($urandom_range(99) < read_error_percent) ? int'($urandom_range(beats - 1)) :
        -1;

    job_queue.push_back(frame);
    send_queue.push_back(frame);
    expect_queue.push_back(frame);
    generated++;
  endfunction

  // ===========================================================================
  // Job driver
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      bit free;
      free = !job_valid;
      if (job_valid && job_ready) begin
        job_queue[0].job_taken = 1'b1;
        void'(job_queue.pop_front());
        last_progress = cycle;
        free          = 1'b1;
      end
      if (free) begin
        if (job_queue.size() > 0 && $urandom_range(99) >= job_gap_percent) begin
          job_valid <= 1'b1;
          job       <= job_queue[0].job;
        end else begin
          job_valid <= 1'b0;
          job       <= cht_job_t'({$urandom, $urandom, $urandom});
        end
      end
    end
  end

  // ===========================================================================
  // Packet buffer model
  // ===========================================================================

  int send_beat;
  bit wait_for_job;

  task automatic drive_beat(editor_frame frame, int beat);
    logic [AXIS_DATA_W-1:0] data;
    logic [AXIS_KEEP_W-1:0] keep;
    int                     size;
    size = frame.bytes.size();
    for (int lane = 0; lane < 8; lane++) begin
      if (beat * 8 + lane < size) begin
        data[lane*8+:8] = frame.bytes[beat*8+lane];
        keep[lane]      = 1'b1;
      end else begin
        data[lane*8+:8] = 8'($urandom);
        keep[lane]      = 1'b0;
      end
    end
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= data;
    s_axis_tkeep  <= keep;
    s_axis_tlast  <= (beat * 8 + 8 >= size);
    s_axis_tuser  <= (beat == frame.error_beat);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      send_beat = 0;
    end else begin
      bit free;
      free = !s_axis_tvalid;
      if (s_axis_tvalid && s_axis_tready) begin
        editor_frame frame;
        frame         = send_queue[0];
        last_progress = cycle;
        if (send_beat == 0) begin
          frame.ethertype = tag_ethertype;
          frame.in_cycle  = cycle;
        end
        if (s_axis_tlast) begin
          void'(send_queue.pop_front());
          send_beat = 0;
        end else begin
          send_beat++;
        end
        free = 1'b1;
      end
      if (free) begin
        if (send_queue.size() > 0 && $urandom_range(
                99
            ) >= gap_percent && (!wait_for_job || send_queue[0].job_taken || send_beat != 0)) begin
          drive_beat(send_queue[0], send_beat);
        end else begin
          s_axis_tvalid <= 1'b0;
          s_axis_tdata  <= {$urandom, $urandom};
          s_axis_tkeep  <= 8'($urandom);
          s_axis_tlast  <= 1'($urandom);
          s_axis_tuser  <= 1'($urandom);
        end
      end
    end
  end

  // ===========================================================================
  // MAC model and checks
  // ===========================================================================

  byte unsigned                               received_bytes       [$];
  bit                                         frame_open;
  time_t                                      frame_t2;
  longint                                     frame_start_cycle;
  longint                                     previous_start_cycle;
  int                                         previous_phase;
  bit                                         last_abort;
  int                                         charge_expected;
  int                                         charge_left;
  int                                         charge_reported;
  int                                         shortfall_left;
  int                                         report_due;
  bit                                         close_due;
  int                                         transparent_short;
  int                                         transparent_long;
  int                                         clipped_frames;
  bit                                         events_due;
  bit           [                        2:0] events_expected;
  logic                                       held_valid;
  logic         [AXIS_DATA_W+AXIS_KEEP_W+1:0] held_beat;

  function automatic int ones(logic [7:0] keep);
    int count = 0;
    for (int lane = 0; lane < 8; lane++) begin
      count += int'(keep[lane]);
    end
    return count;
  endfunction

  function automatic void close_charge();
    check(charge_reported == charge_expected, $sformatf(
          "frame %0d reported %0d bytes on mac_bytes, charge %0d",
          completed - 1,
          charge_reported,
          charge_expected
          ));
  endfunction

  function automatic int first_latency(logic [1:0] mode);
    return (mode == EDIT_STRIP) ? STRIP_LATENCY_CYCLES : LATENCY_CYCLES;
  endfunction

  function automatic void finish_frame();
    editor_frame        frame;
    byte unsigned       expected[$];
    bit                 abort;
    bit           [2:0] events;
    int                 size;
    int unsigned        crc;

    if (expect_queue.size() == 0) begin
      fail("output frame without a sent frame");
    end
    frame = expect_queue.pop_front();
    expected_frame(frame, frame_t2, expected, abort, events);
    size = received_bytes.size();

    check(size == expected.size(), $sformatf(
          "frame %0d length %0d, expected %0d (mode %0d tag %0d job %0d rx %0d)",
          completed,
          size,
          expected.size(),
          frame.mode,
          frame.job.tag_present,
          frame.job.length,
          frame.bytes.size()
          ));
    for (int index = 0; index < size; index++) begin
      if (received_bytes[index] != expected[index]) begin
        fail($sformatf(
             "frame %0d byte %0d is %02x, expected %02x (mode %0d tag %0d)",
             completed,
             index,
             received_bytes[index],
             expected[index],
             frame.mode,
             frame.job.tag_present
             ));
      end
    end
    checks++;
    check(last_abort == abort, $sformatf(
          "frame %0d abort %0d, expected %0d", completed, last_abort, abort));

    // Written FCS against zlib
    if (editing(frame.mode)) begin
      crc = zlib_crc(received_bytes, size - 4);
      if (|events) begin
        crc = ~crc;
      end
      check(
          read_le32(received_bytes, size - 4) == crc, $sformatf(
          "frame %0d FCS %08x, zlib gives %08x", completed, read_le32(received_bytes, size - 4), crc
          ));
    end

    // Back-to-back period and latency
    if (back_to_back) begin
      if (frame.phase == previous_phase) begin
        check(frame_start_cycle - previous_start_cycle == longint'(frame.period), $sformatf(
              "frame %0d period %0d, expected %0d",
              completed,
              frame_start_cycle - previous_start_cycle,
              frame.period
              ));
      end else begin
        check(frame_start_cycle - frame.in_cycle == first_latency(frame.mode), $sformatf(
              "phase %0d first beat latency %0d, expected %0d",
              frame.phase,
              frame_start_cycle - frame.in_cycle,
              first_latency(
                  frame.mode
              )
              ));
      end
      if (frame.phase != previous_phase) begin
        strip_rate_first = frame_start_cycle;
      end
      strip_rate_last      = frame_start_cycle;
      previous_phase       = frame.phase;
      previous_start_cycle = frame_start_cycle;
    end

    if (!editing(frame.mode) && size < charge_of(frame)) begin
      transparent_short++;
    end else if (!editing(frame.mode) && size > charge_of(frame)) begin
      transparent_long++;
    end else if (size > charge_of(frame)) begin
      clipped_frames++;
    end

    events_due      = 1'b1;
    events_expected = events;
    completed++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !s_axis_tready && !job_ready && !m_axis_tvalid && mac_bytes == 0 &&
            !fcs_error && !read_error && !length_error,
          "outputs active in reset");
      received_bytes = {};
      frame_open     = 1'b0;
      events_due     = 1'b0;
      held_valid     = 1'b0;
      shortfall_left = 0;
      report_due     = 0;
      close_due      = 1'b0;
      m_axis_tready <= 1'b0;
    end else begin
      // Event pulses one cycle after the last beat
      check({fcs_error, read_error, length_error} == (events_due ? events_expected : 3'b000),
            $sformatf(
            "events %b, expected %b",
            {
              fcs_error, read_error, length_error
            },
            events_due ? events_expected : 3'b000
            ));
      events_due = 1'b0;

      // Bytes of the previous cycle, reported one cycle late
      check(mac_bytes == 4'(report_due), $sformatf(
            "mac_bytes %0d, expected %0d for the previous cycle", mac_bytes, report_due));
      charge_reported += int'(mac_bytes);
      report_due = 0;
      if (close_due) begin
        close_charge();
        close_due = 1'b0;
      end

      // Bytes due against the charge of the frame
      if (shortfall_left > 0) begin
        int part;
        part = (shortfall_left > 8) ? 8 : shortfall_left;
        check(!m_axis_tvalid, "beat presented while a shortfall is counted");
        report_due = part;
        shortfall_left -= part;
        last_progress = cycle;
        if (shortfall_left == 0) begin
          close_due = 1'b1;
        end
      end else if (m_axis_tvalid && m_axis_tready) begin
        int part;
        if (!frame_open) begin
          if (expect_queue.size() == 0) begin
            fail("output beat without a sent frame");
          end
          charge_expected = charge_of(expect_queue[0]);
          charge_left     = charge_expected;
          charge_reported = 0;
        end
        part = (ones(m_axis_tkeep) < charge_left) ? ones(m_axis_tkeep) : charge_left;
        report_due = part;
        charge_left -= part;
        if (m_axis_tlast) begin
          shortfall_left = charge_left;
        end
      end

      if (held_valid) begin
        check(
            m_axis_tvalid && held_beat == {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser},
            "output beat changed while stalled");
      end
      held_valid = m_axis_tvalid && !m_axis_tready;
      held_beat  = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

      if (m_axis_tvalid && m_axis_tready) begin
        last_progress = cycle;
        if (!frame_open) begin
          frame_open        = 1'b1;
          frame_t2          = now;
          frame_start_cycle = cycle;
        end
        check(m_axis_tlast || m_axis_tkeep == 8'hFF, "partial beat before the last");
        check(m_axis_tkeep != 0 && ((m_axis_tkeep & (m_axis_tkeep + 8'd1)) == 0),
              "tkeep not contiguous");
        check(!m_axis_tuser || m_axis_tlast, "abort before the last beat");
        for (int lane = 0; lane < 8; lane++) begin
          if (m_axis_tkeep[lane]) begin
            received_bytes.push_back(m_axis_tdata[lane*8+:8]);
          end
        end
        if (m_axis_tlast) begin
          last_abort = m_axis_tuser;
          finish_frame();
          received_bytes = {};
          frame_open     = 1'b0;
          if (shortfall_left == 0) begin
            close_due = 1'b1;
          end
        end
      end

      m_axis_tready <= ($urandom_range(99) >= stall_percent);
    end
  end

  // ===========================================================================
  // Local time
  // ===========================================================================

  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Reset in mid-frame
  // ===========================================================================

  // The core reset aborts every stream, so all frames in flight are dropped
  // by the models and checking restarts with the next generated frame.
  task automatic pulse_reset();
    int length;
    length = $urandom_range(5, 1);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    job_queue    = {};
    send_queue   = {};
    expect_queue = {};
    rst_n <= 1'b1;
    @(posedge clk);
    check(!s_axis_tready && !job_ready && mac_bytes == 0,
          "ready or bytes in the first cycle after reset");
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_idle();
    while (expect_queue.size() > 0 || shortfall_left > 0) begin
      @(posedge clk);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "no progress for %0d cycles, %0d frames outstanding",
             WATCHDOG_CYCLES,
             expect_queue.size()
             ));
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_random();
    int resets_left;
    int reset_at;
    resets_left = reset_count;
    reset_at    = (reset_count > 0) ? frame_total / (reset_count + 1) : frame_total + 1;
    for (int index = 0; index < frame_total; index++) begin
      while (expect_queue.size() >= 12) begin
        @(posedge clk);
        if ($urandom_range(999) < mode_change_percent * 10) begin
          edit_mode     <= (fixed_mode >= 0) ? 2'(fixed_mode) : 2'($urandom);
          tag_ethertype <= 16'($urandom);
        end
        if (cycle - last_progress > WATCHDOG_CYCLES) begin
          fail($sformatf("no progress for %0d cycles", WATCHDOG_CYCLES));
        end
      end
      if (resets_left > 0 && index == reset_at * (reset_count - resets_left + 1)) begin
        // Wait until a frame is open at the MAC, then reset in its middle
        while (!frame_open) @(posedge clk);
        repeat ($urandom_range(6)) @(posedge clk);
        pulse_reset();
        resets_left--;
      end
      if ($urandom_range(99) < frame_mode_percent) begin
        edit_mode = 2'($urandom);
      end
      make_frame(pick_length(), $urandom_range(99) < tag_percent, 0, 0);
    end
    wait_idle();
  endtask

  // Lengths include the tag, so each phase offers the same stored frames
  int b2b_lengths[] = '{
      64,
      65,
      66,
      67,
      68,
      69,
      70,
      71,
      72,
      73,
      74,
      75,
      76,
      77,
      78,
      79,
      80,
      1514,
      1515,
      1516,
      1517,
      1518,
      1519,
      1520,
      1521,
      1522
  };

  function automatic int b2b_period(logic [1:0] mode, bit with_tag, int length);
    int out_length;
    case (mode)
      EDIT_INSERT: out_length = with_tag ? length : length + 8;
      EDIT_STRIP:  out_length = !with_tag ? length : ((length - 8 < 64) ? 64 : length - 8);
      default:     out_length = length;
    endcase
    return ((length + 7) / 8 > (out_length + 7) / 8) ? (length + 7) / 8 : (out_length + 7) / 8;
  endfunction

  task automatic run_back_to_back();
    int phase;
    phase = 0;
    for (int mode = 0; mode < 3; mode++) begin
      for (int with_tag = 0; with_tag < 2; with_tag++) begin
        foreach (b2b_lengths[step]) begin
          edit_mode <= 2'(mode);
          @(posedge clk);
          phase++;
          for (int index = 0; index < 6; index++) begin
            make_frame(b2b_lengths[step] - (with_tag ? 8 : 0), 1'(with_tag), phase, b2b_period(
                       2'(mode), 1'(with_tag), b2b_lengths[step]));
          end
          wait_idle();
        end
      end
    end
  endtask

  // Strip mode at 64 stored bytes, tagged and untagged frames mixed, must
  // keep one beat per cycle on both streams
  localparam int STRIP_RATE_FRAMES = 48;
  localparam int STRIP_RATE_PERIOD = 8;

  longint strip_rate_first;
  longint strip_rate_last;

  task automatic run_strip_rate();
    int tagged_frames;
    edit_mode = EDIT_STRIP;
    tagged_frames    = 0;
    for (int index = 0; index < STRIP_RATE_FRAMES; index++) begin
      bit with_tag;
      with_tag = (index % 4 != 3) && 1'($urandom);
      tagged_frames += int'(with_tag);
      make_frame(with_tag ? 56 : 64, with_tag, 1, STRIP_RATE_PERIOD);
    end
    wait_idle();
    check(tagged_frames >= STRIP_RATE_FRAMES / 4, "too few tagged frames in the strip rate run");
    check(
        strip_rate_last - strip_rate_first == longint'((STRIP_RATE_FRAMES - 1) * STRIP_RATE_PERIOD),
        $sformatf(
        "%0d strip frames took %0d cycles from first to last start, expected %0d",
        STRIP_RATE_FRAMES,
        strip_rate_last - strip_rate_first,
        (STRIP_RATE_FRAMES - 1) * STRIP_RATE_PERIOD
        ));
    $display("strip rate: %0d frames of 64 bytes (%0d tagged), %0d cycles per frame",
             STRIP_RATE_FRAMES, tagged_frames,
             (strip_rate_last - strip_rate_first) / (STRIP_RATE_FRAMES - 1));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));

    frame_total         = 300;
    gap_percent         = 20;
    stall_percent       = 30;
    job_gap_percent     = 30;
    fcs_bad_percent     = 10;
    read_error_percent  = 5;
    length_percent      = 5;
    tag_percent         = 50;
    mode_change_percent = 1;
    frame_mode_percent  = 0;
    fixed_mode          = -1;
    short_frames        = 1'b0;
    long_frames         = 1'b0;
    back_to_back        = 1'b0;
    reset_count         = 0;
    wait_for_job        = 1'($urandom);

    case (test_name)
      "random":      ;
      "transparent": fixed_mode = EDIT_TRANSPARENT;
      "insert":      fixed_mode = EDIT_INSERT;
      "strip":       fixed_mode = EDIT_STRIP;
      "short": begin
        short_frames = 1'b1;
        frame_total  = 200;
      end
      "long", "long_insert": begin
        fixed_mode          = (test_name == "long") ? EDIT_TRANSPARENT : EDIT_INSERT;
        long_frames         = 1'b1;
        fcs_bad_percent     = 0;
        read_error_percent  = 0;
        length_percent      = 0;
        mode_change_percent = 0;
        frame_total         = 12;
      end
      "reset": begin
        reset_count = 4;
      end
      "charge": begin
        short_frames   = 1'b1;
        length_percent = 40;
      end
      "charge_transparent": begin
        fixed_mode     = EDIT_TRANSPARENT;
        short_frames   = 1'b1;
        length_percent = 40;
      end
      "mode_change": begin
        mode_change_percent = 0;
        frame_mode_percent  = 50;
        tag_percent         = 70;
      end
      "b2b", "strip_rate": begin
        gap_percent        = 0;
        stall_percent      = 0;
        job_gap_percent    = 0;
        fcs_bad_percent    = 0;
        read_error_percent = 0;
        length_percent     = 0;
        back_to_back       = 1'b1;
        wait_for_job       = 1'b1;
      end
      default:       fail($sformatf("unknown test %s", test_name));
    endcase
    $display("editor test %s seed %0d build %0d ports", test_name, seed, CFG.ports);

    checks               = 0;
    mode_switches        = 0;
    previous_mode        = '0;
    strip_rate_first     = 0;
    strip_rate_last      = 0;
    generated            = 0;
    completed            = 0;
    previous_phase       = -1;
    previous_start_cycle = 0;
    shortfall_left       = 0;
    report_due           = 0;
    close_due            = 1'b0;
    transparent_short    = 0;
    transparent_long     = 0;
    clipped_frames       = 0;
    last_progress        = 0;
    cycle                = 0;
    now                  = 32'hFFFF_FF00 - time_t'($urandom_range(4000));
    edit_mode            = (fixed_mode >= 0) ? 2'(fixed_mode) : 2'($urandom);
    tag_ethertype        = 16'($urandom);
    rst_n                = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(!s_axis_tready && !job_ready && mac_bytes == 0,
          "ready or bytes in the first cycle after reset");

    if (test_name == "strip_rate") begin
      run_strip_rate();
    end else if (back_to_back) begin
      run_back_to_back();
    end else begin
      run_random();
    end

    check(job_queue.size() == 0 && send_queue.size() == 0, "frames left unsent");
    check(completed > 0, "no frame completed");
    check(shortfall_left == 0 && report_due == 0 && !close_due,
          "shortfall not reported by the end of the test");
    if (test_name == "long") begin
      check(transparent_long == generated, "a long frame was not passed longer than its charge");
    end
    if (test_name == "mode_change") begin
      check(mode_switches > frame_total / 4, $sformatf(
            "only %0d mode changes between dequeues", mode_switches));
    end
    if (test_name == "charge" || test_name == "charge_transparent") begin
      check(transparent_short > 0 && transparent_long > 0,
            "no transparent frame shorter and longer than its charge");
    end
    $display("editor test %s: %0d frames generated, %0d checked", test_name, generated, completed);
    $display("charge: %0d transparent short, %0d transparent long, %0d edited beyond the charge",
             transparent_short, transparent_long, clipped_frames);
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
