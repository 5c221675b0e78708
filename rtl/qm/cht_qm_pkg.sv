// =============================================================================
// cht_qm_pkg.sv : queue manager descriptor entry and pool codes
// =============================================================================

package cht_qm_pkg;

  import cht_pkg::*;

  // Pool a descriptor is charged to at admission
  typedef enum logic [1:0] {
    POOL_CLASS  = 2'd0,
    POOL_PORT   = 2'd1,
    POOL_SHARED = 2'd2
  } pool_e;

  // Descriptor RAM entry
  typedef struct packed {
    handle_t handle;
    logic    stream_valid;
    stream_t stream;
    port_t   egress_port;
    logic    shaped;
    lc_t     latency_class;
    tc_t     traffic_class;
    pool_e   pool;
  } cht_qm_desc_t;

  // Free as seen by the admission counters
  typedef struct packed {
    logic    stream_valid;
    stream_t stream;
    port_t   port;
    tc_t     traffic_class;
    pool_e   pool;
  } cht_qm_free_t;

  // Append toward a transmission queue
  typedef struct packed {
    tq_t         tq;
    cht_tx_rec_t rec;
  } cht_qm_append_t;

endpackage
