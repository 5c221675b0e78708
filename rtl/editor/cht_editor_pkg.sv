// =============================================================================
// cht_editor_pkg.sv : egress editor internal types and helpers
// =============================================================================

package cht_editor_pkg;

  import cht_pkg::*;

  localparam int BEAT_BYTES = AXIS_KEEP_W;
  localparam int RX_COUNT_W = LEN_W + 1;  // received bytes, saturating

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  typedef logic [AXIS_DATA_W-1:0] beat_data_t;
  typedef logic [AXIS_KEEP_W-1:0] beat_keep_t;
  typedef logic [3:0] beat_count_t;
  typedef logic [RX_COUNT_W-1:0] byte_count_t;

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum logic [2:0] {
    OP_PASS    = 3'd0,  // transparent
    OP_KEEP    = 3'd1,  // strip mode, no tag
    OP_INSERT  = 3'd2,
    OP_REWRITE = 3'd3,  // insert mode, tag present
    OP_STRIP   = 3'd4
  } edit_op_e;

  // Job fields kept in the job FIFO
  typedef struct packed {
    edit_mode_t mode;
    len_t       length;
    time_t      t1;
    logic       tag_present;
    logic       marked;
    logic       shaped;
    lc_t        latency_class;
  } editor_job_t;

  // Beat as it arrives from the packet buffer, with the tag EtherType
  // sampled in its handshake cycle
  typedef struct packed {
    beat_data_t  data;
    beat_keep_t  keep;
    logic        last;
    logic        user;
    logic [15:0] ethertype;
  } editor_axis_beat_t;

  // Received beat after FCS removal, zero beyond keep
  typedef struct packed {
    beat_data_t  data;
    beat_keep_t  keep;
    logic        last;
    logic [15:0] ethertype;
  } editor_rx_beat_t;

  // Received frame summary, one per frame
  typedef struct packed {
    logic        fcs_bad;
    logic        read_error;
    byte_count_t count;
  } editor_status_t;

  // Edited beat, FCS not yet appended in editing modes
  typedef struct packed {
    beat_data_t  data;
    beat_keep_t  keep;
    logic        last;
    logic        first;
    logic        edit;        // new FCS appended
    logic        delay_slot;  // bytes 0 to 3 take the delay
    time_t       t1;
    len_t        length;
    byte_count_t charge;      // bytes charged by transmission selection
  } editor_edit_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic beat_keep_t keep_of(beat_count_t count);
    beat_keep_t keep;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      keep[lane] = (32'(lane) < 32'(count));
    end
    return keep;
  endfunction

  function automatic beat_data_t lanes_of(beat_keep_t keep);
    beat_data_t mask;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      mask[lane*8+:8] = {8{keep[lane]}};
    end
    return mask;
  endfunction

  // Byte count of a contiguous keep, decoded without an adder
  function automatic beat_count_t count_of(beat_keep_t keep);
    beat_count_t count;
    count[3] = keep[7];
    count[2] = keep[3] && !keep[7];
    count[1] = (keep[1] && !keep[3]) || (keep[5] && !keep[7]);
    count[0] = (keep[0] && !keep[1]) || (keep[2] && !keep[3]) || (keep[4] && !keep[5]) ||
               (keep[6] && !keep[7]);
    return count;
  endfunction

endpackage
