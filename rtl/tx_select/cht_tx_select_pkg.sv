// =============================================================================
// cht_tx_select_pkg.sv : shaper and gate table types
// =============================================================================

package cht_tx_select_pkg;

  import cht_pkg::*;

  localparam int GATE_ENTRIES = 16;
  localparam int GATE_INDEX_W = 4;
  localparam int GATE_SLOTS = 32;  // table indexes per port
  localparam int GATE_SCHEDULE_SLOT = 16;
  localparam int GATE_TIMING_SLOT = 17;
  localparam int MASK_W = NUM_TC;
  localparam int INTERVAL_W = 32;
  localparam int SLOPE_W = 24;  // bytes per tick, Q8.16
  localparam int CREDIT_LIMIT_W = 16;
  localparam int QUANTUM_W = 16;
  localparam int LEAD_W = 16;
  localparam int NS_PER_BYTE_W = 24;  // Q8.16
  localparam int BYTES_PER_NS_W = 16;  // Q4.12
  localparam int BUDGET_W = 16;

  typedef enum logic [1:0] {
    ALG_STRICT = 2'd0,
    ALG_CBS    = 2'd1,
    ALG_DRR    = 2'd2
  } algorithm_e;

  typedef struct packed {
    logic [1:0]                algorithm;
    logic                      preemptable;
    logic [SLOPE_W-1:0]        idle_slope;
    logic [CREDIT_LIMIT_W-1:0] hi_credit;
    logic [CREDIT_LIMIT_W-1:0] lo_credit;
    logic [QUANTUM_W-1:0]      quantum;
  } shaper_entry_t;

  typedef struct packed {
    logic [SYNC_W-1:0]       base_time;
    logic [INTERVAL_W-1:0]   cycle_time;
    logic [GATE_INDEX_W-1:0] last_entry;
    logic                    list_enable;
  } gate_schedule_t;

  typedef struct packed {
    logic [MASK_W-1:0]         hold_mask;
    logic [LEAD_W-1:0]         lead;
    logic [NS_PER_BYTE_W-1:0]  ns_per_byte;
    logic [BYTES_PER_NS_W-1:0] bytes_per_ns;
  } gate_timing_t;

  typedef struct packed {
    logic [MASK_W-1:0]     mask;
    logic                  hold;
    logic [INTERVAL_W-1:0] interval;
  } gate_entry_t;

  // A time behind the reference, or 2^30 or more ahead of it
  function automatic logic time_stale(time_t projected, time_t current);
    time_t ahead;
    ahead = projected - current;
    return ahead[TIME_W-1] || ahead[TIME_W-2];
  endfunction

  // Line-rate defaults of the nanosecond projection
  function automatic logic [NS_PER_BYTE_W-1:0] default_ns_per_byte(int unsigned line_rate_mbps);
    return (line_rate_mbps >= 10000) ? 24'h00_CCCC : 24'h03_3333;
  endfunction

  function automatic logic [BYTES_PER_NS_W-1:0] default_bytes_per_ns(int unsigned line_rate_mbps);
    return (line_rate_mbps >= 10000) ? 16'h1400 : 16'h0500;
  endfunction

  // Edited length plus wire overhead, as the editor sends the frame
  function automatic logic [LEN_W:0] frame_wire_length(len_t length, logic tag_present,
                                                       logic [1:0] edit_mode);
    logic [LEN_W:0] overhead;
    logic           strip_short;
    strip_short = edit_mode == EDIT_STRIP && tag_present && length < len_t'(MIN_FRAME + TAG_BYTES);
    case (edit_mode)
      EDIT_INSERT:
      overhead = tag_present ? (LEN_W + 1)'(WIRE_OVERHEAD)
                                        : (LEN_W + 1)'(TAG_BYTES + WIRE_OVERHEAD);
      EDIT_STRIP:
      overhead = tag_present ? (LEN_W + 1)'(WIRE_OVERHEAD - TAG_BYTES)
                                       : (LEN_W + 1)'(WIRE_OVERHEAD);
      default: overhead = (LEN_W + 1)'(WIRE_OVERHEAD);
    endcase
    if (strip_short) return (LEN_W + 1)'(MIN_FRAME + WIRE_OVERHEAD);
    return (LEN_W + 1)'(length) + overhead;
  endfunction

endpackage
