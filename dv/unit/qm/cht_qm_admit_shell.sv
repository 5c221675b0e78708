// =============================================================================
// cht_qm_admit_shell.sv : buffer admission with plain ports for netlists
// =============================================================================

module cht_qm_admit_shell
  import cht_pkg::*;
  import cht_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic phase,

    // Thresholds, the same in both banks
    input logic [   NUM_TC-1:0][COUNT_W-1:0] class_min,
    input logic [MAX_PORTS-1:0][COUNT_W-1:0] port_min,
    input logic [   NUM_TC-1:0][        3:0] alpha,
    input logic [   NUM_TC-1:0][        3:0] marked_alpha,

    // Enqueue without a stream handle
    input logic              enq_fire,
    input logic [PORT_W-1:0] enq_port,
    input logic [  TC_W-1:0] enq_class,
    input logic              enq_marked,

    output logic              init_done,
    output logic              decision_valid,
    output logic              decision_admit,
    output logic [       1:0] decision_pool,
    output logic [PORT_W-1:0] decision_port,
    output logic [  TC_W-1:0] decision_class
);

  cht_buffer_csr_t [1:0] buffer;
  cht_enq_t              enq;
  cht_enq_t              decision_enq;
  drop_reason_e          decision_reason;
  pool_e                 pool;
  cht_qm_free_t          free_entry;
  cht_tbl_req_t          tbl_req;
  cht_tbl_rsp_t          tbl_rsp;
  logic                  table_hold;

  // Field packing
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      buffer[bank].class_min    = class_min;
      buffer[bank].port_min     = port_min;
      buffer[bank].alpha        = alpha;
      buffer[bank].marked_alpha = marked_alpha;
    end
    enq                  = '0;
    enq.desc.egress_port = port_t'(enq_port);
    enq.traffic_class    = enq_class;
    enq.marked           = enq_marked;
    free_entry           = '0;
    tbl_req              = '0;
  end

  cht_qm_admit #(
      .CFG(CHT_BUILD)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .buffer         (buffer),
      .init_done      (init_done),
      .enq_fire       (enq_fire),
      .enq            (enq),
      .decision_valid (decision_valid),
      .decision_enq   (decision_enq),
      .decision_admit (decision_admit),
      .decision_reason(decision_reason),
      .decision_pool  (pool),
      .free_available (1'b1),
      .free_valid     (1'b0),
      .free_entry     (free_entry),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .table_hold     (table_hold)
  );

  assign decision_pool  = pool;
  assign decision_port  = PORT_W'(decision_enq.desc.egress_port);
  assign decision_class = decision_enq.traffic_class;

endmodule
