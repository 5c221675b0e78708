// =============================================================================
// cht_tb_if.sv : testbench view of the top-level ports and probes
// =============================================================================
// Sized for the largest build. The harness connects the low bits.

interface cht_tb_if;
  import cht_pkg::*;

  localparam int MAX_TQ = MAX_PORTS * NUM_TC;

  logic                                                    clk;
  logic                                                    pclk;
  logic                                                    rst_n;
  logic                                                    presetn;

  // Descriptor, read request and discard
  logic                                                    desc_valid;
  logic                                                    desc_ready;
  cht_desc_t                                               desc;
  logic                                                    rdreq_valid;
  logic                                                    rdreq_ready;
  cht_rdreq_t                                              rdreq;
  logic                                                    discard_valid;
  logic                                                    discard_ready;
  cht_discard_t                                            discard;

  // Frame streams
  logic                [   MAX_PORTS-1:0]                  s_axis_tvalid;
  logic                [   MAX_PORTS-1:0]                  s_axis_tready;
  logic                [   MAX_PORTS-1:0][AXIS_DATA_W-1:0] s_axis_tdata;
  logic                [   MAX_PORTS-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep;
  logic                [   MAX_PORTS-1:0]                  s_axis_tlast;
  logic                [   MAX_PORTS-1:0]                  s_axis_tuser;
  logic                [   MAX_PORTS-1:0]                  m_axis_tvalid;
  logic                [   MAX_PORTS-1:0]                  m_axis_tready;
  logic                [   MAX_PORTS-1:0][AXIS_DATA_W-1:0] m_axis_tdata;
  logic                [   MAX_PORTS-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep;
  logic                [   MAX_PORTS-1:0]                  m_axis_tlast;
  logic                [   MAX_PORTS-1:0]                  m_axis_tuser;

  // Preemptable channel streams and the merge hold
  logic                [   MAX_PORTS-1:0]                  s_axis_pre_tvalid;
  logic                [   MAX_PORTS-1:0]                  s_axis_pre_tready;
  logic                [   MAX_PORTS-1:0][AXIS_DATA_W-1:0] s_axis_pre_tdata;
  logic                [   MAX_PORTS-1:0][AXIS_KEEP_W-1:0] s_axis_pre_tkeep;
  logic                [   MAX_PORTS-1:0]                  s_axis_pre_tlast;
  logic                [   MAX_PORTS-1:0]                  s_axis_pre_tuser;
  logic                [   MAX_PORTS-1:0]                  m_axis_pre_tvalid;
  logic                [   MAX_PORTS-1:0]                  m_axis_pre_tready;
  logic                [   MAX_PORTS-1:0][AXIS_DATA_W-1:0] m_axis_pre_tdata;
  logic                [   MAX_PORTS-1:0][AXIS_KEEP_W-1:0] m_axis_pre_tkeep;
  logic                [   MAX_PORTS-1:0]                  m_axis_pre_tlast;
  logic                [   MAX_PORTS-1:0]                  m_axis_pre_tuser;
  logic                [   MAX_PORTS-1:0]                  hold_request;

  // Time
  logic                [      TIME_W-1:0]                  local_time;
  logic                [      SYNC_W-1:0]                  sync_time;
  logic                                                    sync_time_valid;

  // Steps of synchronized time, asked for by a test and made by the harness
  // with the valid bit low. sync_shift is the sum of the steps made so far.
  int unsigned                                             sync_step_requests = 0;
  longint                                                  sync_step_ns = 0;
  int unsigned                                             sync_step_invalid = 1;
  longint                                                  sync_shift = 0;

  // APB
  logic                                                    psel;
  logic                                                    penable;
  logic                                                    pwrite;
  logic                [  APB_ADDR_W-1:0]                  paddr;
  logic                [  APB_DATA_W-1:0]                  pwdata;
  logic                [APB_DATA_W/8-1:0]                  pstrb;
  logic                [             2:0]                  pprot;
  logic                [  APB_DATA_W-1:0]                  prdata;
  logic                                                    pready;
  logic                                                    pslverr;
  logic                                                    irq;

  // Probes of top-level nets
  logic                                                    init_done;
  logic                                                    release_valid;
  logic                                                    release_ready;
  cht_release_t                                            release_entry;
  logic                                                    dequeue_valid;
  logic                                                    dequeue_ready;
  cht_dequeue_t                                            dequeue;
  logic                [      MAX_TQ-1:0]                  tq_nonempty;
  logic                                                    enq_valid;
  logic                                                    enq_ready;
  logic                                                    check_req_valid;
  logic                                                    check_req_ready;
  cht_head_check_req_t                                     check_req;
  logic                                                    check_rsp_valid;
  cht_head_check_rsp_t                                     check_rsp;

endinterface
