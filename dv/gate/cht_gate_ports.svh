// =============================================================================
// cht_gate_ports.svh : port and probe order of the gate-level traces
// =============================================================================

`ifndef CHT_GATE_PORTS_SVH
`define CHT_GATE_PORTS_SVH

// Clocks lead every stimulus line, ahead of these inputs
`define CHT_GATE_INPUTS \
  {rst_n, presetn, desc_valid, desc, rdreq_ready, discard_ready, s_axis_tvalid, s_axis_tdata, \
   s_axis_tkeep, s_axis_tlast, s_axis_tuser, m_axis_tready, s_axis_pre_tvalid, \
   s_axis_pre_tdata, s_axis_pre_tkeep, s_axis_pre_tlast, s_axis_pre_tuser, m_axis_pre_tready, \
   sync_time, sync_time_valid, psel, penable, pwrite, paddr, pwdata, pstrb, pprot}

`define CHT_GATE_OUTPUTS \
  {desc_ready, rdreq_valid, rdreq, discard_valid, discard, s_axis_tready, m_axis_tvalid, \
   m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, s_axis_pre_tready, \
   m_axis_pre_tvalid, m_axis_pre_tdata, m_axis_pre_tkeep, m_axis_pre_tlast, m_axis_pre_tuser, \
   hold_request, local_time, prdata, pready, pslverr, irq}

// Top-level nets that the testbench probes
`define CHT_GATE_PROBES \
  {init_done, release_valid, release_ready, release_entry, dequeue_valid, dequeue_ready, dequeue, \
   tq_nonempty, filter_enq_valid, filter_enq_ready, check_req_valid, check_req_ready, check_req, \
   check_rsp_valid, check_rsp}

// Outputs that must be known at every event after reset
`define CHT_GATE_CONTROLS \
  {desc_ready, rdreq_valid, discard_valid, s_axis_tready, m_axis_tvalid, s_axis_pre_tready, \
   m_axis_pre_tvalid, hold_request, pready, pslverr, irq}

`endif
