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
// Wire record of one frame
// =============================================================================
// Times are those of the MAC's acceptance of a beat, at which its bytes go on
// the wire. A pause runs from the last beat of one fragment to the first
// beat of the next, so it holds the mCRC, the gap, the express frames sent
// in between and the next preamble.

typedef struct {
  longint unsigned cycle;
  longint unsigned sync;
  longint          shift;
} cht_tb_wire_time_t;

typedef struct {
  cht_tb_wire_time_t start;
  cht_tb_wire_time_t resume;
  int unsigned       offset;
  bit                for_hold;
} cht_tb_pause_t;

class cht_tb_wire_record;
  int unsigned       port;
  int unsigned       channel;
  int unsigned       handle;
  int unsigned       length;
  longint unsigned   offered_cycle;
  cht_tb_wire_time_t first;
  cht_tb_wire_time_t last;
  cht_tb_pause_t     pauses        [$];

  function longint unsigned paused_cycles();
    longint unsigned total = 0;
    foreach (pauses[i]) total += pauses[i].resume.cycle - pauses[i].start.cycle;
    return total;
  endfunction
endclass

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

  // Channel of the read request, and the frame's time on the wire
  int unsigned        channel;
  cht_tb_wire_record  on_wire;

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
// Serves the read requests of each port and channel in order, the two
// channels of a port independently. A frame starts no earlier than its
// request cycle plus a random latency in [latency_min, latency_max].

class cht_tb_pbuf;
  localparam int CHANNELS = cht_pkg::CHANNELS;

  int unsigned            ports;
  int unsigned            latency_min;
  int unsigned            latency_max;
  int unsigned            gap_percent;
  int unsigned            rdreq_stall_percent;
  int unsigned            discard_stall_percent;

  cht_tb_frame            pending               [cht_pkg::MAX_PORTS][CHANNELS] [$];
  longint unsigned        due                   [cht_pkg::MAX_PORTS][CHANNELS] [$];
  cht_tb_frame            active                [cht_pkg::MAX_PORTS][CHANNELS];
  int unsigned            next_beat             [cht_pkg::MAX_PORTS][CHANNELS];
  longint unsigned        largest_wait;

  // Drive values for the next cycle
  bit                     tvalid                [cht_pkg::MAX_PORTS][CHANNELS];
  logic            [63:0] tdata                 [cht_pkg::MAX_PORTS][CHANNELS];
  logic            [ 7:0] tkeep                 [cht_pkg::MAX_PORTS][CHANNELS];
  bit                     tlast                 [cht_pkg::MAX_PORTS][CHANNELS];
  bit                     tuser                 [cht_pkg::MAX_PORTS][CHANNELS];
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
      for (int ch = 0; ch < CHANNELS; ch++) begin
        pending[p][ch].delete();
        due[p][ch].delete();
        active[p][ch]    = null;
        next_beat[p][ch] = 0;
        tvalid[p][ch]    = 0;
        tdata[p][ch]     = '0;
        tkeep[p][ch]     = '0;
        tlast[p][ch]     = 0;
        tuser[p][ch]     = 0;
      end
    end
    rdreq_ready   = 0;
    discard_ready = 0;
  endfunction

  function void request(cht_tb_frame frame, int unsigned port, int unsigned channel,
                        longint unsigned cycle);
    longint unsigned start;
    start = cycle + $urandom_range(latency_max, latency_min);
    pending[port][channel].push_back(frame);
    due[port][channel].push_back(start);
  endfunction

  function int unsigned beats(cht_tb_frame frame);
    return (frame.data.size() + 7) / 8;
  endfunction

  function void load_beat(int unsigned port, int unsigned channel);
    cht_tb_frame frame;
    int unsigned first;
    int unsigned count;
    frame = active[port][channel];
    first = next_beat[port][channel] * 8;
    count = frame.data.size() - first;
    if (count > 8) count = 8;
    tdata[port][channel] = '0;
    tkeep[port][channel] = '0;
    for (int b = 0; b < count; b++) begin
      tdata[port][channel][8*b+:8] = frame.data[first+b];
      tkeep[port][channel][b]      = 1'b1;
    end
    tlast[port][channel]  = (next_beat[port][channel] + 1 == beats(frame));
    tuser[port][channel]  = frame.read_error && tlast[port][channel];
    tvalid[port][channel] = 1;
  endfunction

  // A beat was taken. Returns the frame when that was its last beat.
  function cht_tb_frame beat_taken(int unsigned port, int unsigned channel);
    cht_tb_frame frame;
    frame                 = active[port][channel];
    tvalid[port][channel] = 0;
    next_beat[port][channel]++;
    if (next_beat[port][channel] == beats(frame)) begin
      active[port][channel] = null;
      return frame;
    end
    return null;
  endfunction

  // The preemptable channel draws no random number while it has nothing to
  // send, so runs without preemptable frames repeat those made before it
  function void step_channel(longint unsigned cycle, int unsigned p, int unsigned ch);
    if (tvalid[p][ch]) return;
    if (active[p][ch] == null && pending[p][ch].size() != 0 && due[p][ch][0] <= cycle) begin
      if (cycle - due[p][ch][0] > largest_wait) largest_wait = cycle - due[p][ch][0];
      active[p][ch]    = pending[p][ch].pop_front();
      next_beat[p][ch] = 0;
      void'(due[p][ch].pop_front());
    end
    if (active[p][ch] != null && $urandom_range(99) >= gap_percent) load_beat(p, ch);
  endfunction

  function void step(longint unsigned cycle);
    for (int p = 0; p < ports; p++)
    for (int ch = 0; ch < CHANNELS; ch++) step_channel(cycle, p, ch);
    rdreq_ready   = $urandom_range(99) >= rdreq_stall_percent;
    discard_ready = $urandom_range(99) >= discard_stall_percent;
  endfunction

  function bit idle();
    for (int p = 0; p < ports; p++)
    for (int ch = 0; ch < CHANNELS; ch++)
    if (active[p][ch] != null || pending[p][ch].size() != 0) return 0;
    return 1;
  endfunction
endclass

// =============================================================================
// MAC with a merge sublayer
// =============================================================================
// One wire per port, paced at line rate in units of Mb/s per cycle, where a
// byte costs 8 bits x 480 cycles per microsecond. Credit accrues only while
// a frame is being sent or owed, so an idle MAC banks none. Channel 0 is the
// express client and channel 1 the preemptable client (IEEE 802.3 clause
// 99).
//
// The merge sublayer pauses a preemptable frame for an express frame that
// waits, or for a hold, once the current fragment holds at least 60 bytes
// and at least 64 bytes of the frame remain. A pause costs an mCRC and a
// gap, and the continuation fragment a preamble with SMD-C and fragment
// count (8 bytes, as a frame's preamble and SFD). Beats are 8 bytes, so
// fragments end on 8-byte boundaries. The frame length comes from the
// testbench's ledger, because the model keeps no bytes of a client ahead of
// the wire. For the same reason a hold stops the preemptable client at the
// next point at which the frame may pause rather than at once, and at frame
// boundaries. A partner without preemption never has a frame paused, and a
// hold then keeps only the next preemptable frame from starting.

class cht_tb_mac;
  localparam int CHANNELS = cht_pkg::CHANNELS;
  localparam int BYTE_COST = 8 * 480;
  localparam int PREAMBLE = 8;
  localparam int GAP = 12;
  localparam int MCRC = 4;
  localparam int FRAGMENT_LEAST = 60;
  localparam int REMAINDER_LEAST = 64;

  int unsigned            ports;
  int                     rate;
  int unsigned            stall_percent;
  int unsigned            stall_longest;
  int unsigned            pre_stall_percent;

  int                     credit            [cht_pkg::MAX_PORTS];
  int unsigned            stall             [cht_pkg::MAX_PORTS];
  int unsigned            pre_stall         [cht_pkg::MAX_PORTS];
  bit                     open              [cht_pkg::MAX_PORTS] [CHANNELS];
  byte unsigned           bytes             [cht_pkg::MAX_PORTS] [CHANNELS] [$];
  bit                     abort             [cht_pkg::MAX_PORTS] [CHANNELS];
  int unsigned            t2                [cht_pkg::MAX_PORTS] [CHANNELS];
  longint unsigned        t2_cycle          [cht_pkg::MAX_PORTS] [CHANNELS];
  longint unsigned        cycle;
  longint unsigned        accepted_bytes    [cht_pkg::MAX_PORTS] [CHANNELS];
  longint unsigned        frames            [cht_pkg::MAX_PORTS] [CHANNELS];
  bit                     protocol_error;
  string                  protocol_message;

  // Merge sublayer
  bit                     preempting        [cht_pkg::MAX_PORTS];
  bit                     paused            [cht_pkg::MAX_PORTS];
  int unsigned            fragment_bytes    [cht_pkg::MAX_PORTS];
  int unsigned            pre_length        [cht_pkg::MAX_PORTS];
  bit                     pause_for_hold    [cht_pkg::MAX_PORTS];
  longint unsigned        pauses            [cht_pkg::MAX_PORTS];
  longint unsigned        hold_pauses       [cht_pkg::MAX_PORTS];

  // Inputs of the ending cycle, set by the environment before step
  bit                     valid             [cht_pkg::MAX_PORTS] [CHANNELS];
  bit                     hold              [cht_pkg::MAX_PORTS];
  longint unsigned        sync_time;
  longint                 sync_shift;

  // Wire records of the open frames, and the cycle each client's next frame
  // was first offered
  cht_tb_wire_record      record            [cht_pkg::MAX_PORTS] [CHANNELS];
  longint unsigned        offered           [cht_pkg::MAX_PORTS] [CHANNELS];
  bit                     offered_seen      [cht_pkg::MAX_PORTS] [CHANNELS];

  bit                     tready            [cht_pkg::MAX_PORTS] [CHANNELS];

  // Frame capture, one file for every MAC of the run
  static int              capture_file;
  static longint unsigned captured;

  function new(int unsigned ports, int unsigned line_rate_mbps);
    this.ports    = ports;
    rate          = line_rate_mbps;
    stall_longest = 8;
    for (int p = 0; p < cht_pkg::MAX_PORTS; p++) preempting[p] = 1;
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < cht_pkg::MAX_PORTS; p++) begin
      credit[p]         = 0;
      stall[p]          = 0;
      pre_stall[p]      = 0;
      paused[p]         = 0;
      fragment_bytes[p] = 0;
      pre_length[p]     = 0;
      hold[p]           = 0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        open[p][ch]  = 0;
        abort[p][ch] = 0;
        bytes[p][ch].delete();
        tready[p][ch]       = 0;
        valid[p][ch]        = 0;
        record[p][ch]       = null;
        offered_seen[p][ch] = 0;
      end
    end
  endfunction

  function cht_tb_wire_time_t now();
    cht_tb_wire_time_t at;
    at.cycle = cycle;
    at.sync  = sync_time;
    at.shift = sync_shift;
    return at;
  endfunction

  // One accepted beat. Returns 1 when it closed a frame.
  function bit beat(int unsigned port, int unsigned channel, logic [63:0] data, logic [7:0] keep,
                    bit last, bit user, int unsigned now_local);
    int count;
    count = 0;
    if (!open[port][channel]) begin
      open[port][channel]     = 1;
      abort[port][channel]    = 0;
      t2[port][channel]       = now_local;
      t2_cycle[port][channel] = cycle;
      bytes[port][channel].delete();
      credit[port] -= PREAMBLE * BYTE_COST;
      record[port][channel] = new();
      record[port][channel].port = port;
      record[port][channel].channel = channel;
      record[port][channel].first = now();
      record[port][channel].offered_cycle = offered_seen[port][channel] ? offered[port][channel] :
                                                                          cycle;
      offered_seen[port][channel] = 0;
      if (channel == 1) fragment_bytes[port] = 0;
    end else if (channel == 1 && paused[port]) begin
      cht_tb_pause_t pause = record[port][1].pauses[$];
      pause.resume              = now();
      record[port][1].pauses[$] = pause;
      paused[port]              = 0;
      fragment_bytes[port]      = 0;
      credit[port] -= PREAMBLE * BYTE_COST;
    end
    for (int b = 0; b < 8; b++) begin
      if (keep[b]) begin
        if (b != count) begin
          protocol_error = 1;
          protocol_message =
              $sformatf("port %0d channel %0d tkeep %b not contiguous", port, channel, keep);
        end
        bytes[port][channel].push_back(data[8*b+:8]);
        count++;
      end
    end
    if (!last && count != 8) begin
      protocol_error = 1;
      protocol_message =
          $sformatf("port %0d channel %0d partial beat tkeep %b before tlast", port, channel, keep);
    end
    if (user && !last) begin
      protocol_error   = 1;
      protocol_message = $sformatf("port %0d channel %0d tuser before tlast", port, channel);
    end
    abort[port][channel] |= user;
    credit[port] -= count * BYTE_COST;
    accepted_bytes[port][channel] += count;
    if (channel == 1) fragment_bytes[port] += count;
    if (last) begin
      open[port][channel] = 0;
      frames[port][channel]++;
      credit[port] -= GAP * BYTE_COST;
      record[port][channel].last   = now();
      record[port][channel].length = bytes[port][channel].size();
      if (channel == 1) pre_length[port] = 0;
    end
    return last;
  endfunction

  // The preemptable frame may end its fragment here
  function bit may_pause(int unsigned port);
    int unsigned sent = bytes[port][1].size();
    return preempting[port] && fragment_bytes[port] >= FRAGMENT_LEAST && pre_length[port] != 0 &&
        pre_length[port] >= sent + REMAINDER_LEAST;
  endfunction

  function void pause(int unsigned port, bit for_hold);
    cht_tb_pause_t entry;
    entry.start    = now();
    entry.offset   = bytes[port][1].size();
    entry.for_hold = for_hold;
    record[port][1].pauses.push_back(entry);
    paused[port] = 1;
    pauses[port]++;
    if (for_hold) hold_pauses[port]++;
    credit[port] -= (MCRC + GAP) * BYTE_COST;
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
  function void capture(int unsigned unit, int unsigned port, int unsigned channel, bit fcs_good,
                        bit tag_written, int unsigned ethertype, bit [7:0] flags, bit [7:0] mask,
                        int unsigned delay_low, int unsigned delay_high);
    if (capture_file == 0) return;
    $fwrite(capture_file, "unit=%0d port=%0d", unit, port);
    if (channel != 0) $fwrite(capture_file, " channel=%0d", channel);
    $fwrite(capture_file, " fcs=%s", fcs_good ? "good" : "bad");
    if (tag_written)
      $fwrite(
          capture_file,
          " tag=written ethertype=%04h flags=%02h mask=%02h delay=%0d-%0d",
          16'(ethertype),
          flags,
          mask,
          delay_low,
          delay_high
      );
    else $fwrite(capture_file, " tag=none");
    $fwrite(capture_file, " bytes=");
    foreach (bytes[port][channel][i]) $fwrite(capture_file, "%02h", bytes[port][channel][i]);
    $fwrite(capture_file, "\n");
    $fflush(capture_file);
    captured++;
  endfunction

  // ===========================================================================
  // Readies of the next cycle
  // ===========================================================================
  // With no preemptable frame every cycle is decided as before the merge
  // sublayer existed, with the same random draws.

  function void step();
    for (int p = 0; p < ports; p++) begin
      bit sending = open[p][0] || (open[p][1] && !paused[p]);
      bit express_waiting;
      bit wire_free;
      bit express_ready;
      bit pre_ready;

      if (sending || credit[p] < 0) credit[p] += rate;
      if (credit[p] > 8 * BYTE_COST) credit[p] = 8 * BYTE_COST;
      if (stall[p] != 0) stall[p]--;
      else if (stall_percent != 0 && $urandom_range(99) < stall_percent)
        stall[p] = $urandom_range(stall_longest, 1);
      if (pre_stall[p] != 0) pre_stall[p]--;
      else if (pre_stall_percent != 0 && $urandom_range(99) < pre_stall_percent)
        pre_stall[p] = $urandom_range(stall_longest, 1);

      for (int ch = 0; ch < CHANNELS; ch++)
      if (valid[p][ch] && !open[p][ch] && !offered_seen[p][ch]) begin
        offered[p][ch]      = cycle;
        offered_seen[p][ch] = 1;
      end

      express_waiting = valid[p][0] && !open[p][0];
      wire_free       = credit[p] >= 0;
      express_ready   = wire_free && stall[p] == 0;
      pre_ready       = wire_free && pre_stall[p] == 0;

      if (open[p][0]) begin
        tready[p][0] = express_ready;
        tready[p][1] = 0;
      end else if (open[p][1] && !paused[p]) begin
        if ((express_waiting || hold[p]) && may_pause(p)) begin
          pause(p, !express_waiting);
          tready[p][0] = 0;
          tready[p][1] = 0;
        end else begin
          tready[p][0] = 0;
          tready[p][1] = pre_ready;
        end
      end else if (express_waiting || hold[p] || !(open[p][1] || valid[p][1])) begin
        tready[p][0] = express_ready;
        tready[p][1] = 0;
      end else begin
        tready[p][0] = 0;
        tready[p][1] = pre_ready;
      end
    end
  endfunction
endclass
