// =============================================================================
// cht_pkg.sv : build configuration, widths, shared types and time helpers
// =============================================================================

package cht_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned ports;             // egress and ingress ports
    int unsigned line_rate_mbps;    // per port
    int unsigned streams;           // streams and token-bucket regulators
    int unsigned meters;            // profile meters
    int unsigned descriptors;       // descriptor pool
    int unsigned latency_classes;   // shaped classes per port
    int unsigned traffic_classes;   // transmission queues per port
    int unsigned ring_entries;      // meter history ring length
    int unsigned staging_entries;   // calendar staging set
    int unsigned lookahead_cycles;  // calendar look-ahead
    int unsigned scan_lanes;        // calendar keys compared per cycle
  } cht_cfg_t;

  localparam cht_cfg_t CHT_LARGE = '{
      ports: 16,
      line_rate_mbps: 10000,
      streams: 4096,
      meters: 1024,
      descriptors: 16384,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 32,
      lookahead_cycles: 64,
      scan_lanes: 128
  };

  localparam cht_cfg_t CHT_SMALL = '{
      ports: 8,
      line_rate_mbps: 2500,
      streams: 1024,
      meters: 256,
      descriptors: 4096,
      latency_classes: 4,
      traffic_classes: 8,
      ring_entries: 32,
      staging_entries: 32,
      lookahead_cycles: 64,
      scan_lanes: 32
  };

  // Shipped build, chosen at compile time
`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CHT_BUILD = CHT_SMALL;
`else
  localparam cht_cfg_t CHT_BUILD = CHT_LARGE;
`endif

  // Derived sizes
  function automatic int unsigned shaper_queues(cht_cfg_t cfg);
    return cfg.ports * cfg.ports * cfg.latency_classes;
  endfunction

  function automatic int unsigned tx_queues(cht_cfg_t cfg);
    return cfg.ports * cfg.traffic_classes;
  endfunction

  // Calendar slot groups, each with its own copy of the look-ahead time
  localparam int CALENDAR_MEMBERS = 32;

  function automatic int unsigned calendar_groups(cht_cfg_t cfg);
    return shaper_queues(cfg) / CALENDAR_MEMBERS;
  endfunction

  // ===========================================================================
  // Field widths
  // ===========================================================================
  // Fields are sized for the large build. The small build leaves the top
  // bits of identifiers at zero and sizes its RAMs from the configuration.

  localparam int MAX_PORTS = 16;
  localparam int NUM_LC = 4;
  localparam int NUM_TC = 8;

  localparam int TIME_W = 32;
  localparam int SYNC_W = 64;
  localparam int PORT_W = 4;
  localparam int STREAM_W = 12;
  localparam int METER_W = 10;
  localparam int DESC_W = 14;
  localparam int COUNT_W = DESC_W + 1;
  localparam int SQ_W = 10;
  localparam int TQ_W = 7;
  localparam int LC_W = 2;
  localparam int TC_W = 3;
  localparam int PCP_W = 3;
  localparam int LEN_W = 14;
  localparam int HANDLE_W = 16;
  localparam int SUM_W = 44;  // meter sums and thresholds
  localparam int RATE_W = 24;  // ticks per byte, unsigned Q8.16
  localparam int BURST_W = 20;  // committed burst in bytes
  localparam int DURATION_W = 30;  // programmed durations, below 2^30 ticks
  localparam int LIMIT_W = 16;
  localparam int HOLDOVER_W = 16;
  localparam int CHANNELS = 2;  // express and preemptable
  localparam int BANK_W = 1;

  localparam int AXIS_DATA_W = 64;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam int TBL_INDEX_W = 16;
  localparam int TBL_DATA_W = 128;

  localparam int TAG_BYTES = 8;
  localparam int TAG_OFFSET = 12;
  localparam int MIN_FRAME = 64;
  localparam int FCS_BYTES = 4;
  localparam int WIRE_OVERHEAD = 20;  // preamble, start delimiter and gap

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [METER_W-1:0] meter_t;
  typedef logic [DESC_W-1:0] desc_id_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic [TQ_W-1:0] tq_t;
  typedef logic [LC_W-1:0] lc_t;
  typedef logic [TC_W-1:0] tc_t;
  typedef logic [PCP_W-1:0] pcp_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [HANDLE_W-1:0] handle_t;

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  // Discard reasons, numbered as the drop counters
  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_MALFORMED   = 4'd1,
    DROP_STREAM      = 4'd2,
    DROP_PRIORITY    = 4'd3,
    DROP_OVERSIZE    = 4'd4,
    DROP_CLASS_MAP   = 4'd5,
    DROP_METER       = 4'd6,
    DROP_NONCONFORM  = 4'd7,
    DROP_RESIDENCE   = 4'd8,
    DROP_SHARE       = 4'd9,
    DROP_BUFFER      = 4'd10,
    DROP_HEAD_EXPIRY = 4'd11
  } drop_reason_e;

  localparam int NUM_DROP_REASONS = 12;

  typedef enum logic [1:0] {
    VERDICT_PASS = 2'd0,
    VERDICT_MARK = 2'd1,
    VERDICT_DROP = 2'd2
  } verdict_e;

  // Edit mode as a port register and a frame carry it, value 3 is transparent
  typedef logic [1:0] edit_mode_t;

  typedef enum logic [1:0] {
    EDIT_TRANSPARENT = 2'd0,
    EDIT_INSERT      = 2'd1,
    EDIT_STRIP       = 2'd2
  } edit_mode_e;

  // Table numbers on the core-side table bus
  typedef enum logic [3:0] {
    TBL_STREAM     = 4'd0,
    TBL_REGULATOR  = 4'd1,
    TBL_METER_CFG  = 4'd2,
    TBL_METER_RING = 4'd3,
    TBL_GATE       = 4'd4,
    TBL_OCCUPANCY  = 4'd5,
    TBL_DAMPER     = 4'd6,
    TBL_SHAPER     = 4'd7,
    TBL_STAT_ADMIT = 4'd8,
    TBL_STAT_SQ    = 4'd9,
    TBL_STAT_TQ    = 4'd10,
    TBL_REG_STATE  = 4'd11
  } table_e;

  // ===========================================================================
  // Requests and responses at the top
  // ===========================================================================

  typedef struct packed {
    logic    stream_valid;
    stream_t stream;
    port_t   ingress_port;
    port_t   egress_port;
    pcp_t    pcp;
    len_t    length;        // bytes including FCS
    time_t   rx_time;       // t3
    time_t   proc_time;     // t5
    handle_t handle;
    logic    tag_present;
    time_t   tag_delay;     // ticks
  } cht_desc_t;

  typedef struct packed {
    logic    channel;       // 0 express, 1 preemptable
    port_t   port;
    handle_t handle;
    len_t    length;
  } cht_rdreq_t;

  typedef struct packed {
    handle_t      handle;
    logic         stream_valid;
    stream_t      stream;
    drop_reason_e reason;
  } cht_discard_t;

  // ===========================================================================
  // Tables
  // ===========================================================================

  typedef struct packed {
    logic    enable;
    logic    pcp_check;
    pcp_t    pcp;
    len_t    max_sdu;
    logic    meter_valid;
    meter_t  meter;
    logic    regulator_valid;
    stream_t regulator;
    logic    shaped;
    lc_t     latency_class;
    logic    damp;
    count_t  share;
  } cht_stream_entry_t;

  // ===========================================================================
  // Descriptor pipeline
  // ===========================================================================

  // Filter to queue manager. Later stages refine the verdict and times.
  typedef struct packed {
    cht_desc_t desc;
    logic      bank;
    logic      shaped;
    lc_t       latency_class;
    tc_t       traffic_class;
    logic      meter_valid;
    meter_t    meter;
    logic      hold;             // meter in hold mode, check at the head
    logic      regulator_valid;
    stream_t   regulator;
    logic      damp;
    count_t    share;            // zero when the stream handle is not valid
    logic      marked;
    time_t     eligibility;
    time_t     deadline;         // residence deadline of a held head
  } cht_enq_t;

  // Shaper-queue head record: calendar payload and shaper link successor
  typedef struct packed {
    desc_id_t id;
    time_t    key;
    len_t     length;
    tc_t      traffic_class;
    logic     marked;
    logic     tag_present;
    logic     check;
    meter_t   meter;
    time_t    deadline;
  } cht_head_t;

  // Transmission-queue record: TQ head flops and link successor record
  typedef struct packed {
    desc_id_t id;
    time_t    t1;
    len_t     length;
    logic     marked;
    logic     tag_present;
  } cht_tx_rec_t;

  // ===========================================================================
  // Queue manager, calendar and transmission selection
  // ===========================================================================

  // Calendar to queue manager: pop the head of a shaper queue
  typedef struct packed {
    sq_t       sq;
    logic      drop;  // head expired while held, discard it
    cht_head_t head;
  } cht_cal_pop_t;

  // Queue manager to calendar: a shaper queue's new head, or empty
  typedef struct packed {
    sq_t       sq;
    logic      set;
    cht_head_t head;
  } cht_cal_update_t;

  // Calendar staging to queue manager: enter the transmission queue
  typedef struct packed {
    sq_t       sq;
    cht_head_t head;  // t1 is head.key
  } cht_release_t;

  // Calendar to meter: head check of a held head, and its answer
  typedef struct packed {
    sq_t    sq;
    meter_t meter;
    len_t   length;
    time_t  key;
  } cht_head_check_req_t;

  typedef struct packed {
    sq_t   sq;
    logic  pass;
    logic  mark;      // pass with the mark verdict
    time_t next_key;  // next granule boundary on hold
  } cht_head_check_rsp_t;

  // Transmission selection to queue manager, with the edit mode read at
  // the selection
  typedef struct packed {
    port_t      port;
    tc_t        traffic_class;
    edit_mode_t edit_mode;
    logic       channel;
  } cht_dequeue_t;

  // Queue manager to the port's editor
  typedef struct packed {
    port_t      port;
    handle_t    handle;
    len_t       length;
    time_t      t1;
    logic       tag_present;
    edit_mode_t edit_mode;
    logic       marked;
    logic       shaped;
    lc_t        latency_class;
    tc_t        traffic_class;
    logic       stream_valid;
    stream_t    stream;
    logic       channel;
  } cht_job_t;

  // ===========================================================================
  // Events toward statistics and the bank swap
  // ===========================================================================

  // Buffer admission decision, one per enqueue record reaching the queue manager
  typedef struct packed {
    logic    admitted;
    logic    bank;
    logic    stream_valid;
    stream_t stream;
    logic    shaped;
    sq_t     sq;
    tq_t     tq;
    len_t    length;
    logic    marked;
  } cht_admit_event_t;

  // ===========================================================================
  // Registers seen by the core
  // ===========================================================================

  typedef struct packed {
    logic [1:0]             edit_mode;
    logic [NUM_TC*TC_W-1:0] pcp_tc_map;      // pcp p at bits p*3 +: 3
    logic [NUM_LC*TC_W-1:0] lc_tc_map;       // latency class l at l*3 +: 3
    logic [NUM_TC-1:0]      tc_shaped;       // class takes released frames
    logic [LIMIT_W-1:0]     byte_limit;      // dequeued, not yet at the MAC
    logic [RATE_W-1:0]      ticks_per_byte;
    logic [HOLDOVER_W-1:0]  holdover;        // nanoseconds
  } cht_port_csr_t;

  typedef struct packed {
    logic [NUM_TC-1:0][COUNT_W-1:0]    class_min;     // per port and class
    logic [MAX_PORTS-1:0][COUNT_W-1:0] port_min;
    logic [NUM_TC-1:0][3:0]            alpha;         // signed log2
    logic [NUM_TC-1:0][3:0]            marked_alpha;  // signed log2
  } cht_buffer_csr_t;

  typedef struct packed {
    logic                          intake_enable;
    logic [15:0]                   prescale;
    logic [15:0]                   tag_ethertype;
    len_t                          max_frame;
    logic                          active_bank;
    cht_port_csr_t [MAX_PORTS-1:0] port;
    cht_buffer_csr_t [1:0]         buffer;         // by bank
  } cht_csr_t;

  // Single-cycle commands from the register file
  typedef struct packed {
    logic  time_load;
    time_t time_value;
    logic  capture;
    logic  swap;
  } cht_ctl_t;

  // Table access, held until done
  typedef struct packed {
    logic                   valid;
    logic                   write;
    table_e                 table_id;
    logic                   bank;
    logic [TBL_INDEX_W-1:0] index;
    logic [TBL_DATA_W-1:0]  wdata;
  } cht_tbl_req_t;

  typedef struct packed {
    logic                  done;
    logic [TBL_DATA_W-1:0] rdata;
  } cht_tbl_rsp_t;

  // Status and events toward the register file
  typedef struct packed {
    logic                 init_done;
    logic                 swap_pending;
    time_t                now;
    time_t                capture_local;
    logic [SYNC_W-1:0]    capture_sync;
    logic                 capture_sync_valid;
    count_t               free_count;
    logic                 descriptor_inside;   // accepted and not yet read or discarded
    logic                 drop_event;
    drop_reason_e         drop_reason;
    logic [MAX_PORTS-1:0] hold_request;
    logic [CHANNELS-1:0][MAX_PORTS-1:0] fcs_error;
    logic [CHANNELS-1:0][MAX_PORTS-1:0] read_error;
    logic [CHANNELS-1:0][MAX_PORTS-1:0] length_error;
  } cht_status_t;

  // ===========================================================================
  // Time helpers
  // ===========================================================================
  // Times are compared modulo 2^32. Any two times in flight are within
  // 2^31 of each other, so the sign of the difference orders them.

  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic logic time_reached(time_t now, time_t key);
    return !time_before(now, key);
  endfunction

  function automatic time_t time_max(time_t a, time_t b);
    return time_before(a, b) ? b : a;
  endfunction

endpackage
