// =============================================================================
// cht_gate_recorder.sv : stimulus recorder for the gate-level replay
// =============================================================================

`include "cht_gate_ports.svh"

module cht_gate_recorder
  import cht_pkg::*;
#(
    parameter int PORTS  = 8,
    parameter int NUM_TQ = 64
) (
    input logic                                          clk,
    input logic                                          pclk,
    input logic                                          rst_n,
    input logic                                          presetn,
    input logic                                          desc_valid,
    input cht_desc_t                                     desc,
    input logic                                          rdreq_ready,
    input logic                                          discard_ready,
    input logic      [       PORTS-1:0]                  s_axis_tvalid,
    input logic      [       PORTS-1:0][AXIS_DATA_W-1:0] s_axis_tdata,
    input logic      [       PORTS-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep,
    input logic      [       PORTS-1:0]                  s_axis_tlast,
    input logic      [       PORTS-1:0]                  s_axis_tuser,
    input logic      [       PORTS-1:0]                  m_axis_tready,
    input logic      [       PORTS-1:0]                  s_axis_pre_tvalid,
    input logic      [       PORTS-1:0][AXIS_DATA_W-1:0] s_axis_pre_tdata,
    input logic      [       PORTS-1:0][AXIS_KEEP_W-1:0] s_axis_pre_tkeep,
    input logic      [       PORTS-1:0]                  s_axis_pre_tlast,
    input logic      [       PORTS-1:0]                  s_axis_pre_tuser,
    input logic      [       PORTS-1:0]                  m_axis_pre_tready,
    input logic      [      SYNC_W-1:0]                  sync_time,
    input logic                                          sync_time_valid,
    input logic                                          psel,
    input logic                                          penable,
    input logic                                          pwrite,
    input logic      [  APB_ADDR_W-1:0]                  paddr,
    input logic      [  APB_DATA_W-1:0]                  pwdata,
    input logic      [APB_DATA_W/8-1:0]                  pstrb,
    input logic      [             2:0]                  pprot,

    input logic                                           desc_ready,
    input logic                                           rdreq_valid,
    input cht_rdreq_t                                     rdreq,
    input logic                                           discard_valid,
    input cht_discard_t                                   discard,
    input logic         [     PORTS-1:0]                  s_axis_tready,
    input logic         [     PORTS-1:0]                  m_axis_tvalid,
    input logic         [     PORTS-1:0][AXIS_DATA_W-1:0] m_axis_tdata,
    input logic         [     PORTS-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep,
    input logic         [     PORTS-1:0]                  m_axis_tlast,
    input logic         [     PORTS-1:0]                  m_axis_tuser,
    input logic         [     PORTS-1:0]                  s_axis_pre_tready,
    input logic         [     PORTS-1:0]                  m_axis_pre_tvalid,
    input logic         [     PORTS-1:0][AXIS_DATA_W-1:0] m_axis_pre_tdata,
    input logic         [     PORTS-1:0][AXIS_KEEP_W-1:0] m_axis_pre_tkeep,
    input logic         [     PORTS-1:0]                  m_axis_pre_tlast,
    input logic         [     PORTS-1:0]                  m_axis_pre_tuser,
    input logic         [     PORTS-1:0]                  hold_request,
    input logic         [    TIME_W-1:0]                  local_time,
    input logic         [APB_DATA_W-1:0]                  prdata,
    input logic                                           pready,
    input logic                                           pslverr,
    input logic                                           irq,

    input logic                             init_done,
    input logic                             release_valid,
    input logic                             release_ready,
    input cht_release_t                     release_entry,
    input logic                             dequeue_valid,
    input logic                             dequeue_ready,
    input cht_dequeue_t                     dequeue,
    input logic                [NUM_TQ-1:0] tq_nonempty,
    input logic                             filter_enq_valid,
    input logic                             filter_enq_ready,
    input logic                             check_req_valid,
    input logic                             check_req_ready,
    input cht_head_check_req_t              check_req,
    input logic                             check_rsp_valid,
    input cht_head_check_rsp_t              check_rsp
);

  localparam int INPUT_W = $bits(`CHT_GATE_INPUTS);

  logic   [INPUT_W+1:0] stimulus;
  int                   file;
  longint               last_time;

  assign stimulus = {clk, pclk, `CHT_GATE_INPUTS};

  // ===========================================================================
  // Widths for the replay bench
  // ===========================================================================

  task automatic write_width(int handle, string name, int width);
    $fdisplay(handle, "`define CHT_GATE_W_%s %0d", name, width);
  endtask

  task automatic write_widths(string path);
    int handle = $fopen(path, "w");
    if (handle == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(handle, "// Generated by cht_gate_recorder from the ports of the recorded build");
    write_width(handle, "INPUTS", INPUT_W);
    write_width(handle, "OUTPUTS", $bits(`CHT_GATE_OUTPUTS));
    write_width(handle, "PROBES", $bits(`CHT_GATE_PROBES));
    write_width(handle, "PORTS", PORTS);
    write_width(handle, "TQ", NUM_TQ);
    write_width(handle, "desc", $bits(desc));
    write_width(handle, "rdreq", $bits(rdreq));
    write_width(handle, "discard", $bits(discard));
    write_width(handle, "release_entry", $bits(release_entry));
    write_width(handle, "dequeue", $bits(dequeue));
    write_width(handle, "check_req", $bits(check_req));
    write_width(handle, "check_rsp", $bits(check_rsp));
    write_width(handle, "data", AXIS_DATA_W);
    write_width(handle, "keep", AXIS_KEEP_W);
    write_width(handle, "time", TIME_W);
    write_width(handle, "sync", SYNC_W);
    write_width(handle, "paddr", APB_ADDR_W);
    write_width(handle, "pdata", APB_DATA_W);
    $fclose(handle);
  endtask

  // ===========================================================================
  // Stimulus lines
  // ===========================================================================
  // One line per time step with any input change, written by $fstrobe so that
  // it holds the values at the end of the step whatever the process order.

  initial begin
    string path;
    file      = 0;
    last_time = -1;
    if ($value$plusargs("gate_widths=%s", path)) write_widths(path);
    if ($value$plusargs("gate_record=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot write %s", path);
      $fdisplay(file, "# stimulus %0d", INPUT_W + 2);
      $fstrobe(file, "%0d %h", $time, stimulus);
      last_time = 0;
    end
  end

  always @(stimulus) begin
    if (file != 0 && longint'($time) != last_time) begin
      $fstrobe(file, "%0d %h", $time, stimulus);
      last_time = longint'($time);
    end
  end

  final begin
    if (file != 0) begin
      $fdisplay(file, "end %0d", $time);
      $fclose(file);
    end
  end

endmodule

bind cht_tm cht_gate_recorder #(
    .PORTS (CFG.ports),
    .NUM_TQ(NUM_TQ)
) u_gate_recorder (
    .clk              (clk),
    .pclk             (pclk),
    .rst_n            (rst_n),
    .presetn          (presetn),
    .desc_valid       (desc_valid),
    .desc             (desc),
    .rdreq_ready      (rdreq_ready),
    .discard_ready    (discard_ready),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tkeep     (s_axis_tkeep),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tuser     (s_axis_tuser),
    .m_axis_tready    (m_axis_tready),
    .s_axis_pre_tvalid(s_axis_pre_tvalid),
    .s_axis_pre_tdata (s_axis_pre_tdata),
    .s_axis_pre_tkeep (s_axis_pre_tkeep),
    .s_axis_pre_tlast (s_axis_pre_tlast),
    .s_axis_pre_tuser (s_axis_pre_tuser),
    .m_axis_pre_tready(m_axis_pre_tready),
    .sync_time        (sync_time),
    .sync_time_valid  (sync_time_valid),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .desc_ready       (desc_ready),
    .rdreq_valid      (rdreq_valid),
    .rdreq            (rdreq),
    .discard_valid    (discard_valid),
    .discard          (discard),
    .s_axis_tready    (s_axis_tready),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tkeep     (m_axis_tkeep),
    .m_axis_tlast     (m_axis_tlast),
    .m_axis_tuser     (m_axis_tuser),
    .s_axis_pre_tready(s_axis_pre_tready),
    .m_axis_pre_tvalid(m_axis_pre_tvalid),
    .m_axis_pre_tdata (m_axis_pre_tdata),
    .m_axis_pre_tkeep (m_axis_pre_tkeep),
    .m_axis_pre_tlast (m_axis_pre_tlast),
    .m_axis_pre_tuser (m_axis_pre_tuser),
    .hold_request     (hold_request),
    .local_time       (local_time),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .init_done        (init_done),
    .release_valid    (release_valid),
    .release_ready    (release_ready),
    .release_entry    (release_entry),
    .dequeue_valid    (dequeue_valid),
    .dequeue_ready    (dequeue_ready),
    .dequeue          (dequeue),
    .tq_nonempty      (tq_nonempty),
    .filter_enq_valid (filter_enq_valid),
    .filter_enq_ready (filter_enq_ready),
    .check_req_valid  (check_req_valid),
    .check_req_ready  (check_req_ready),
    .check_req        (check_req),
    .check_rsp_valid  (check_rsp_valid),
    .check_rsp        (check_rsp)
);
