// =============================================================================
// cht_meter_pkg.sv : meter engine types and constants
// =============================================================================

package cht_meter_pkg;

  import cht_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int RING_ENTRIES = 32;
  localparam int SLOT_W = 5;
  localparam int WINDOWS = 4;
  localparam int OFFSET_W = 6;
  localparam int K_W = 5;
  localparam int K_MAX = 25;
  localparam int PERIOD_W = 3;
  localparam int PERIOD_MAX = 5;
  localparam int HOLD_LIMIT_W = 30;
  localparam int ADMIT_ENTRIES = 16;
  localparam int ADMIT_W = 2 * ADMIT_ENTRIES;

  // Time loads counted modulo 4, kept with each state word
  localparam int EPOCH_W = 2;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // kS after reset, never equal to a clamped k
  localparam logic [K_W-1:0] K_EMPTY = 5'd31;

  // Sweeper reads time this far back, so checks up to this age see no change
  localparam time_t SWEEP_AGE = 32'h1000_0000;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [RING_ENTRIES-1:0][SUM_W-1:0] ring_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    logic [PERIOD_W-1:0] period;
    logic                jumping;
    logic                enable;
    logic [OFFSET_W-1:0] far_offset;
    logic [OFFSET_W-1:0] near_offset;
    sum_t                threshold;
  } cht_meter_window_t;

  typedef struct packed {
    logic [ADMIT_W-1:0]      admit;
    logic [HOLD_LIMIT_W-1:0] hold_limit;
    logic [K_W-1:0]          k;
    logic                    hold;
    logic                    frames;
  } cht_meter_general_t;

  localparam int GENERAL_W = $bits(cht_meter_general_t);

  typedef struct packed {cht_meter_window_t [1:0] window;} cht_meter_pair_t;

  localparam int PAIR_W = $bits(cht_meter_pair_t);

  typedef struct packed {
    cht_meter_general_t              general;
    cht_meter_window_t [WINDOWS-1:0] window;
  } cht_meter_cfg_t;

  // ===========================================================================
  // State word
  // ===========================================================================

  typedef struct packed {
    epoch_t         epoch;
    logic [K_W-1:0] k;
    time_t          granule;
    sum_t           sum;
  } cht_meter_state_t;

  localparam int STATE_W = $bits(cht_meter_state_t);

  // ===========================================================================
  // Operations and trace
  // ===========================================================================

  typedef enum logic [1:0] {
    KIND_ENQUEUE = 2'd0,
    KIND_HEAD    = 2'd1,
    KIND_SWEEP   = 2'd2,
    KIND_READ    = 2'd3
  } cht_meter_kind_e;

  typedef struct packed {
    cht_meter_kind_e               kind;
    meter_t                        meter;
    time_t                         check_time;
    time_t                         granule;
    sum_t                          sum;
    logic [WINDOWS-1:0][SUM_W-1:0] count;
    logic [WINDOWS-1:0]            index;
    verdict_e                      verdict;
  } cht_meter_trace_t;

  // Result queue
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    cht_meter_kind_e    kind;
    epoch_t             epoch;
    logic               lane;
    meter_t             meter;
    logic               bank;
    time_t              check_time;
    len_t               length;
    sq_t                sq;
    logic [QUEUE_W-1:0] slot;
    logic               load;
  } cht_meter_op_t;

  typedef struct packed {
    cht_meter_op_t                 op;
    logic                          hold;
    time_t                         deadline;
    time_t                         next_key;
    time_t                         eval_granule;
    time_t                         new_granule;
    sum_t                          sum;
    logic [WINDOWS-1:0][SUM_W-1:0] count;
    logic [WINDOWS-1:0]            index;
    verdict_e                      verdict;
    logic [TBL_DATA_W-1:0]         read_data;
  } cht_meter_result_t;

  // Ring table part that returns the state word
  localparam int RING_STATE_PART = 16;

endpackage
