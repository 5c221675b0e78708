// =============================================================================
// cht_tb_models.sv : frame library, packet-buffer and MAC models
// =============================================================================

import "DPI-C" function int unsigned cht_tb_crc_start();
import "DPI-C" function int unsigned cht_tb_crc_beat(
  int unsigned crc,
  longint unsigned data,
  int count
);

typedef enum int {
  FRAME_QUEUED,
  FRAME_ACCEPTED,
  FRAME_READ,
  FRAME_SENT,
  FRAME_DELIVERED,
  FRAME_DISCARDED,
  FRAME_RECLAIMED
} cht_tb_state_e;

// =============================================================================
// One frame from descriptor to MAC
// =============================================================================

class cht_tb_frame;
  int unsigned        handle;
  int unsigned        lib_index;
  cht_pkg::cht_desc_t desc;
  byte unsigned       data                [$];

  // Injected faults
  bit                 bad_fcs;
  bit                 read_error;
  bit                 length_error;

  // Driver controls
  longint unsigned    not_before;
  int unsigned        gap;
  int                 proc_lead;
  int unsigned        rx_age;

  // Expected fate from the test, -1 when only the model decides
  int                 expect_reason;
  int unsigned        edit_mode;

  // Observed fate
  cht_tb_state_e      state;
  longint unsigned    accept_cycle;
  longint unsigned    read_cycle;
  int unsigned        accept_time;
  bit                 route_known;
  bit                 route_shaped;
  int unsigned        route_latency_class;
  int unsigned        read_time;
  longint unsigned    done_cycle;
  int unsigned        reason;
  int unsigned        t2;
  int unsigned        eligibility;
  bit                 tag_seen;
  int unsigned        tag_t1;

  // Forwarded between chained instances: arrival times set by the link
  // model, the frame as the MAC took it, and the talker's send time
  bit                 fixed_times;
  int unsigned        fixed_rx_time;
  int unsigned        fixed_proc_time;
  int unsigned        origin;
  longint unsigned    t2_cycle;
  byte unsigned       sent                [$];

  function new();
    state         = FRAME_QUEUED;
    expect_reason = -1;
    rx_age        = 40;
  endfunction
endclass

// =============================================================================
// Frame library from gen_frames.py
// =============================================================================

class cht_tb_frame_lib;
  localparam int unsigned MAGIC = 32'h4348_5446;

  int unsigned  count;
  int unsigned  tag_ethertype;
  int unsigned  offset        [ $];
  int unsigned  length        [ $];
  int unsigned  pcp           [ $];
  bit           tag_present   [ $];
  int unsigned  tag_delay     [ $];
  byte unsigned bytes         [];

  function void add(int unsigned frame_offset, int unsigned frame_length, int unsigned frame_pcp,
                    bit frame_tag, int unsigned frame_delay);
    offset.push_back(frame_offset);
    length.push_back(frame_length);
    pcp.push_back(frame_pcp);
    tag_present.push_back(frame_tag);
    tag_delay.push_back(frame_delay);
    count = offset.size();
  endfunction

  // Random frame of a length range, tag: 0 without, 1 with, -1 either
  function int pick(int unsigned min_length, int unsigned max_length, int tag);
    int candidates[$];
    for (int i = 0; i < count; i++) begin
      if (length[i] < min_length || length[i] > max_length) continue;
      if (tag >= 0 && int'(tag_present[i]) != tag) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function void copy(int unsigned index, ref byte unsigned data[$]);
    data.delete();
    for (int unsigned i = 0; i < length[index]; i++) data.push_back(bytes[offset[index]+i]);
  endfunction
endclass

// =============================================================================
// Frame checks
// =============================================================================

function automatic bit cht_tb_fcs_good(const ref byte unsigned data[$]);
  int unsigned     crc;
  longint unsigned word;
  int unsigned     fcs;
  int              body;
  if (data.size() < 5) return 0;
  body = data.size() - 4;
  crc  = cht_tb_crc_start();
  for (int i = 0; i < body; i += 8) begin
    word = 0;
    for (int b = 0; b < 8 && i + b < body; b++) word |= longint'(data[i+b]) << (8 * b);
    crc = cht_tb_crc_beat(crc, word, (body - i < 8) ? body - i : 8);
  end
  fcs = {data[body+3], data[body+2], data[body+1], data[body]};
  return fcs == crc;
endfunction

function automatic void cht_tb_set_fcs(ref byte unsigned data[$], input bit good);
  int unsigned     crc;
  longint unsigned word;
  int              body;
  body = data.size() - 4;
  crc  = cht_tb_crc_start();
  for (int i = 0; i < body; i += 8) begin
    word = 0;
    for (int b = 0; b < 8 && i + b < body; b++) word |= longint'(data[i+b]) << (8 * b);
    crc = cht_tb_crc_beat(crc, word, (body - i < 8) ? body - i : 8);
  end
  if (!good) crc = ~crc;
  for (int b = 0; b < 4; b++) data[body+b] = byte'(crc >> (8 * b));
endfunction

// =============================================================================
// Packet buffer
// =============================================================================
// Serves each port's read requests in order. A frame starts no earlier than
// its request cycle plus a random latency in [latency_min, latency_max].

class cht_tb_pbuf;
  int unsigned            ports;
  int unsigned            latency_min;
  int unsigned            latency_max;
  int unsigned            gap_percent;
  int unsigned            rdreq_stall_percent;
  int unsigned            discard_stall_percent;

  cht_tb_frame            pending               [cht_pkg::MAX_PORTS] [$];
  longint unsigned        due                   [cht_pkg::MAX_PORTS] [$];
  cht_tb_frame            active                [cht_pkg::MAX_PORTS];
  int unsigned            next_beat             [cht_pkg::MAX_PORTS];
  longint unsigned        largest_wait;

  // Drive values for the next cycle
  bit                     tvalid                [cht_pkg::MAX_PORTS];
  logic            [63:0] tdata                 [cht_pkg::MAX_PORTS];
  logic            [ 7:0] tkeep                 [cht_pkg::MAX_PORTS];
  bit                     tlast                 [cht_pkg::MAX_PORTS];
  bit                     tuser                 [cht_pkg::MAX_PORTS];
  bit                     rdreq_ready;
  bit                     discard_ready;

  function new(int unsigned ports);
    this.ports  = ports;
    latency_min = 4;
    latency_max = 16;
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < cht_pkg::MAX_PORTS; p++) begin
      pending[p].delete();
      due[p].delete();
      active[p]    = null;
      next_beat[p] = 0;
      tvalid[p]    = 0;
      tdata[p]     = '0;
      tkeep[p]     = '0;
      tlast[p]     = 0;
      tuser[p]     = 0;
    end
    rdreq_ready   = 0;
    discard_ready = 0;
  endfunction

  function void request(cht_tb_frame frame, int unsigned port, longint unsigned cycle);
    longint unsigned start;
    start = cycle + $urandom_range(latency_max, latency_min);
    pending[port].push_back(frame);
    due[port].push_back(start);
  endfunction

  function int unsigned beats(cht_tb_frame frame);
    return (frame.data.size() + 7) / 8;
  endfunction

  function void load_beat(int unsigned port);
    cht_tb_frame frame;
    int unsigned first;
    int unsigned count;
    frame = active[port];
    first = next_beat[port] * 8;
    count = frame.data.size() - first;
    if (count > 8) count = 8;
    tdata[port] = '0;
    tkeep[port] = '0;
    for (int b = 0; b < count; b++) begin
      tdata[port][8*b+:8] = frame.data[first+b];
      tkeep[port][b]      = 1'b1;
    end
    tlast[port]  = (next_beat[port] + 1 == beats(frame));
    tuser[port]  = frame.read_error && tlast[port];
    tvalid[port] = 1;
  endfunction

  // A beat was taken. Returns the frame when that was its last beat.
  function cht_tb_frame beat_taken(int unsigned port);
    cht_tb_frame frame;
    frame        = active[port];
    tvalid[port] = 0;
    next_beat[port]++;
    if (next_beat[port] == beats(frame)) begin
      active[port] = null;
      return frame;
    end
    return null;
  endfunction

  function void step(longint unsigned cycle);
    for (int p = 0; p < ports; p++) begin
      if (tvalid[p]) continue;
      if (active[p] == null && pending[p].size() != 0 && due[p][0] <= cycle) begin
        if (cycle - due[p][0] > largest_wait) largest_wait = cycle - due[p][0];
        active[p]    = pending[p].pop_front();
        next_beat[p] = 0;
        void'(due[p].pop_front());
      end
      if (active[p] != null && $urandom_range(99) >= gap_percent) load_beat(p);
    end
    rdreq_ready   = $urandom_range(99) >= rdreq_stall_percent;
    discard_ready = $urandom_range(99) >= discard_stall_percent;
  endfunction

  function bit idle();
    for (int p = 0; p < ports; p++) if (active[p] != null || pending[p].size() != 0) return 0;
    return 1;
  endfunction
endclass

// =============================================================================
// MAC
// =============================================================================
// Paced at line rate in units of Mb/s per cycle, where a byte costs
// 8 bits x 480 cycles per microsecond. Credit accrues only while a frame is
// open or owed, so an idle MAC banks none.

class cht_tb_mac;
  localparam int BYTE_COST = 8 * 480;
  localparam int PREAMBLE = 8;
  localparam int GAP = 12;

  int unsigned     ports;
  int              rate;
  int unsigned     stall_percent;
  int unsigned     stall_longest;

  int              credit           [cht_pkg::MAX_PORTS];
  int unsigned     stall            [cht_pkg::MAX_PORTS];
  bit              open             [cht_pkg::MAX_PORTS];
  byte unsigned    bytes            [cht_pkg::MAX_PORTS] [$];
  bit              abort            [cht_pkg::MAX_PORTS];
  int unsigned     t2               [cht_pkg::MAX_PORTS];
  longint unsigned t2_cycle         [cht_pkg::MAX_PORTS];
  longint unsigned cycle;
  longint unsigned accepted_bytes   [cht_pkg::MAX_PORTS];
  longint unsigned frames           [cht_pkg::MAX_PORTS];
  bit              protocol_error;
  string           protocol_message;

  bit              tready           [cht_pkg::MAX_PORTS];

  // Frame capture, one file for every MAC of the run
  static int       capture_file;
  static longint unsigned captured;

  function new(int unsigned ports, int unsigned line_rate_mbps);
    this.ports    = ports;
    rate          = line_rate_mbps;
    stall_longest = 8;
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < cht_pkg::MAX_PORTS; p++) begin
      credit[p] = 0;
      stall[p]  = 0;
      open[p]   = 0;
      abort[p]  = 0;
      bytes[p].delete();
      tready[p] = 0;
    end
  endfunction

  // One accepted beat. Returns 1 when it closed a frame.
  function bit beat(int unsigned port, logic [63:0] data, logic [7:0] keep, bit last, bit user,
                    int unsigned now);
    int count;
    count = 0;
    if (!open[port]) begin
      open[port]  = 1;
      abort[port] = 0;
      t2[port]    = now;
      t2_cycle[port] = cycle;
      bytes[port].delete();
      credit[port] -= PREAMBLE * BYTE_COST;
    end
    for (int b = 0; b < 8; b++) begin
      if (keep[b]) begin
        if (b != count) begin
          protocol_error   = 1;
          protocol_message = $sformatf("port %0d tkeep %b not contiguous", port, keep);
        end
        bytes[port].push_back(data[8*b+:8]);
        count++;
      end
    end
    if (!last && count != 8) begin
      protocol_error   = 1;
      protocol_message = $sformatf("port %0d partial beat tkeep %b before tlast", port, keep);
    end
    if (user && !last) begin
      protocol_error   = 1;
      protocol_message = $sformatf("port %0d tuser before tlast", port);
    end
    abort[port] |= user;
    credit[port] -= count * BYTE_COST;
    accepted_bytes[port] += count;
    if (last) begin
      open[port] = 0;
      frames[port]++;
      credit[port] -= GAP * BYTE_COST;
    end
    return last;
  endfunction

  // ===========================================================================
  // Frame capture
  // ===========================================================================

  static function void capture_open(string path);
    if (capture_file != 0) return;
    capture_file = $fopen(path, "w");
    if (capture_file == 0) $fatal(1, "cannot open the frame capture %s", path);
  endfunction

  static function bit capturing();
    return capture_file != 0;
  endfunction

  // The closed frame of a port with what the scoreboard expects of it. The
  // file is flushed per frame because a failing test stops without closing it.
  function void capture(int unsigned unit, int unsigned port, bit fcs_good, bit tag_written,
                        int unsigned ethertype, bit [7:0] flags, bit [7:0] mask,
                        int unsigned delay_low, int unsigned delay_high);
    if (capture_file == 0) return;
    $fwrite(capture_file, "unit=%0d port=%0d fcs=%s", unit, port, fcs_good ? "good" : "bad");
    if (tag_written)
      $fwrite(capture_file, " tag=written ethertype=%04h flags=%02h mask=%02h delay=%0d-%0d",
              16'(ethertype), flags, mask, delay_low, delay_high);
    else $fwrite(capture_file, " tag=none");
    $fwrite(capture_file, " bytes=");
    foreach (bytes[port][i]) $fwrite(capture_file, "%02h", bytes[port][i]);
    $fwrite(capture_file, "\n");
    $fflush(capture_file);
    captured++;
  endfunction

  function void step();
    for (int p = 0; p < ports; p++) begin
      if (open[p] || credit[p] < 0) credit[p] += rate;
      if (credit[p] > 8 * BYTE_COST) credit[p] = 8 * BYTE_COST;
      if (stall[p] != 0) stall[p]--;
      else if (stall_percent != 0 && $urandom_range(99) < stall_percent)
        stall[p] = $urandom_range(stall_longest, 1);
      tready[p] = credit[p] >= 0 && stall[p] == 0;
    end
  endfunction
endclass
