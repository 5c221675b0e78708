// =============================================================================
// cht_tb_qm_probe.sv : queue manager port events for the testbench
// =============================================================================

package cht_tb_probe_pkg;

  typedef struct {
    longint unsigned cycle;
    int unsigned     handle;
    bit              stream_valid;
    int unsigned     stream;
  } enq_note_t;

  typedef struct {
    longint unsigned cycle;
    bit              admitted;
    bit              stream_valid;
    int unsigned     stream;
  } admit_note_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     handle;
    bit              stalled;
  } rdreq_note_t;

  typedef struct {
    longint unsigned request;
    longint unsigned done;
    int unsigned     table_id;
    int unsigned     index;
    bit              write;
    int unsigned     value;
  } table_note_t;

  bit recording;
  enq_note_t enq_notes[$];
  admit_note_t admit_notes[$];
  rdreq_note_t rdreq_notes[$];
  table_note_t table_notes[$];

  function automatic void clear();
    enq_notes.delete();
    admit_notes.delete();
    rdreq_notes.delete();
    table_notes.delete();
  endfunction

endpackage

module cht_tb_qm_probe
  import cht_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             enq_valid,
    input logic             enq_ready,
    input cht_enq_t         enq,
    input logic             admit_valid,
    input cht_admit_event_t admit,
    input logic             rdreq_valid,
    input logic             rdreq_ready,
    input cht_rdreq_t       rdreq,
    input cht_tbl_req_t     tbl_req,
    input cht_tbl_rsp_t     tbl_rsp
);
  import cht_tb_probe_pkg::*;

  // Cycles count from the first rising edge with rst_n high
  longint unsigned cycle;
  bit              rdreq_shown;
  bit              rdreq_held;
  bit              request_open;
  longint unsigned request_cycle;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cycle        = 0;
      rdreq_shown  = 0;
      rdreq_held   = 0;
      request_open = 0;
    end else begin
      if (recording) begin
        if (enq_valid && enq_ready)
          enq_notes.push_back('{cycle, 32'(enq.desc.handle), enq.desc.stream_valid,
                              32'(enq.desc.stream)});
        if (admit_valid)
          admit_notes.push_back('{cycle, admit.admitted, admit.stream_valid, 32'(admit.stream)});

        // First offer of each read request. An offer right after another
        // one may have waited in the output queue.
        if (rdreq_valid && !rdreq_shown)
          rdreq_notes.push_back('{cycle, 32'(rdreq.handle), rdreq_held});
        if (tbl_req.valid && !request_open) request_cycle = cycle;
        if (tbl_req.valid && tbl_rsp.done && tbl_req.table_id == TBL_OCCUPANCY)
          table_notes.push_back('{request_cycle, cycle, 32'(tbl_req.table_id), 32'(tbl_req.index),
                                tbl_req.write, 32'(tbl_rsp.rdata[31:0])});
      end
      rdreq_shown  = rdreq_valid && !rdreq_ready;
      rdreq_held   = rdreq_valid;
      request_open = tbl_req.valid && !tbl_rsp.done;
      cycle++;
    end
  end

endmodule

bind cht_qm cht_tb_qm_probe u_tb_qm_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .enq_valid  (enq_valid),
    .enq_ready  (enq_ready),
    .enq        (enq),
    .admit_valid(admit_valid),
    .admit      (admit),
    .rdreq_valid(rdreq_valid),
    .rdreq_ready(rdreq_ready),
    .rdreq      (rdreq),
    .tbl_req    (tbl_req),
    .tbl_rsp    (tbl_rsp)
);
