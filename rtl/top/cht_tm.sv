// =============================================================================
// cht_tm.sv : Chamois-TM egress traffic manager top level
// =============================================================================

module cht_tm
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_BUILD,
    parameter type      desc_t    = cht_desc_t,
    parameter type      rdreq_t   = cht_rdreq_t,
    parameter type      discard_t = cht_discard_t,
    parameter type      enq_t     = cht_enq_t,
    parameter type      job_t     = cht_job_t
) (
    input logic clk,
    input logic rst_n,

    // Descriptors from the forwarding pipeline
    input  logic  desc_valid,
    output logic  desc_ready,
    input  desc_t desc,

    // Read requests to the packet buffer
    output logic   rdreq_valid,
    input  logic   rdreq_ready,
    output rdreq_t rdreq,

    // Discards to the packet buffer
    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard,

    // Frame data from the packet buffer
    input  logic [CFG.ports-1:0]                  s_axis_tvalid,
    output logic [CFG.ports-1:0]                  s_axis_tready,
    input  logic [CFG.ports-1:0][AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic [CFG.ports-1:0]                  s_axis_tlast,
    input  logic [CFG.ports-1:0]                  s_axis_tuser,

    // Frame data to the MACs
    output logic [CFG.ports-1:0]                  m_axis_tvalid,
    input  logic [CFG.ports-1:0]                  m_axis_tready,
    output logic [CFG.ports-1:0][AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic [CFG.ports-1:0]                  m_axis_tlast,
    output logic [CFG.ports-1:0]                  m_axis_tuser,

    // Preemptable frame data from the packet buffer
    input  logic [CFG.ports-1:0]                  s_axis_pre_tvalid,
    output logic [CFG.ports-1:0]                  s_axis_pre_tready,
    input  logic [CFG.ports-1:0][AXIS_DATA_W-1:0] s_axis_pre_tdata,
    input  logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] s_axis_pre_tkeep,
    input  logic [CFG.ports-1:0]                  s_axis_pre_tlast,
    input  logic [CFG.ports-1:0]                  s_axis_pre_tuser,

    // Preemptable frame data to the MACs
    output logic [CFG.ports-1:0]                  m_axis_pre_tvalid,
    input  logic [CFG.ports-1:0]                  m_axis_pre_tready,
    output logic [CFG.ports-1:0][AXIS_DATA_W-1:0] m_axis_pre_tdata,
    output logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] m_axis_pre_tkeep,
    output logic [CFG.ports-1:0]                  m_axis_pre_tlast,
    output logic [CFG.ports-1:0]                  m_axis_pre_tuser,

    // MAC merge hold requests
    output logic [CFG.ports-1:0]                  hold_request,

    // Time
    output logic [TIME_W-1:0] local_time,
    input  logic [SYNC_W-1:0] sync_time,
    input  logic              sync_time_valid,

    // APB4 configuration
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq
);

  localparam int NUM_TQ = tx_queues(CFG);

  // ===========================================================================
  // Registers and time
  // ===========================================================================

  cht_csr_t                                csr;
  cht_ctl_t                                ctl;
  cht_status_t                             status;
  cht_tbl_req_t                            tbl_req;
  cht_tbl_rsp_t                            tbl_rsp_filter;
  cht_tbl_rsp_t                            tbl_rsp_meter;
  cht_tbl_rsp_t                            tbl_rsp_regulator;
  cht_tbl_rsp_t                            tbl_rsp_qm;
  cht_tbl_rsp_t                            tbl_rsp_stats;
  cht_tbl_rsp_t                            tbl_rsp_tx_select;
  cht_tbl_rsp_t                            tbl_rsp;

  time_t                                   now;
  time_t        [calendar_groups(CFG)-1:0] lookahead;

  // The regulator sweeps every idle slot, so no unit counts ticks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    tick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    time_loaded;
  time_t                                   capture_local;
  logic         [              SYNC_W-1:0] capture_sync;
  logic                                    capture_sync_valid;

  logic                                    filter_init_done;
  logic                                    meter_init_done;
  logic                                    regulator_init_done;
  logic                                    qm_init_done;
  logic                                    stats_init_done;
  logic                                    init_done;
  count_t                                  free_count;
  logic                                    swap_pending;

  assign init_done = filter_init_done && meter_init_done && regulator_init_done && qm_init_done
                   && stats_init_done;

  // Gate lists (4) and shapers (7) join the tables of the other units
  cht_regs #(
      .CFG   (CFG),
      .TABLES(16'h0FFF)
  ) u_regs (
      .pclk   (pclk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr),
      .ctl    (ctl),
      .tbl_req(tbl_req),
      .tbl_rsp(tbl_rsp),
      .status (status),
      .irq    (irq)
  );

  cht_time_base #(
      .CFG(CFG)
  ) u_time_base (
      .clk               (clk),
      .rst_n             (rst_n),
      .prescale          (csr.prescale),
      .ctl               (ctl),
      .sync_time         (sync_time),
      .sync_time_valid   (sync_time_valid),
      .now               (now),
      .lookahead         (lookahead),
      .tick              (tick),
      .time_loaded       (time_loaded),
      .capture_local     (capture_local),
      .capture_sync      (capture_sync),
      .capture_sync_valid(capture_sync_valid)
  );

  assign local_time = now;

  // Table responses are exclusive, one owner per table number
  always_comb begin
    tbl_rsp.done  = tbl_rsp_filter.done | tbl_rsp_meter.done | tbl_rsp_regulator.done
                  | tbl_rsp_qm.done | tbl_rsp_stats.done | tbl_rsp_tx_select.done;
    tbl_rsp.rdata = tbl_rsp_filter.rdata | tbl_rsp_meter.rdata | tbl_rsp_regulator.rdata
                  | tbl_rsp_qm.rdata | tbl_rsp_stats.rdata | tbl_rsp_tx_select.rdata;
  end

  // ===========================================================================
  // Descriptor intake and filter
  // ===========================================================================

  logic     filter_enq_valid;
  logic     filter_enq_ready;
  enq_t     filter_enq;
  logic     filter_discard_valid;
  logic     filter_discard_ready;
  discard_t filter_discard;
  logic     intake_open;

  assign intake_open = init_done && csr.intake_enable;

  cht_stream_filter #(
      .CFG      (CFG),
      .desc_t   (desc_t),
      .enq_t    (enq_t),
      .discard_t(discard_t)
  ) u_stream_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (intake_open),
      .csr          (csr),
      .init_done    (filter_init_done),
      .desc_valid   (desc_valid),
      .desc_ready   (desc_ready),
      .desc         (desc),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp_filter),
      .enq_valid    (filter_enq_valid),
      .enq_ready    (filter_enq_ready),
      .enq          (filter_enq),
      .discard_valid(filter_discard_valid),
      .discard_ready(filter_discard_ready),
      .discard      (filter_discard)
  );

  // Frames between dequeue and the last beat at the MAC, counted per channel
  logic [CFG.ports-1:0][CHANNELS-1:0] frame_sent;
  logic [CFG.ports-1:0][CHANNELS-1:0] port_allow;

  // ===========================================================================
  // Profile meter engine
  // ===========================================================================

  logic                            meter_enq_valid;
  logic                            meter_enq_ready;
  enq_t                            meter_enq;
  logic                            meter_discard_valid;
  logic                            meter_discard_ready;
  discard_t                        meter_discard;

  logic                            check_req_valid;
  cht_head_check_req_t             check_req;
  logic                            check_req_ready;
  logic                            check_rsp_valid;
  cht_head_check_rsp_t             check_rsp;

  // The trace port serves the unit testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            meter_trace_valid;
  cht_meter_pkg::cht_meter_trace_t meter_trace;
  /* verilator lint_on UNUSEDSIGNAL */

  cht_meter #(
      .CFG      (CFG),
      .enq_t    (enq_t),
      .discard_t(discard_t)
  ) u_meter (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .now            (now),
      .time_loaded    (time_loaded),
      .init_done      (meter_init_done),
      .in_valid       (filter_enq_valid),
      .in_ready       (filter_enq_ready),
      .in             (filter_enq),
      .out_valid      (meter_enq_valid),
      .out_ready      (meter_enq_ready),
      .out            (meter_enq),
      .discard_valid  (meter_discard_valid),
      .discard_ready  (meter_discard_ready),
      .discard        (meter_discard),
      .check_req_valid(check_req_valid),
      .check_req_ready(check_req_ready),
      .check_req      (check_req),
      .check_rsp_valid(check_rsp_valid),
      .check_rsp      (check_rsp),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp_meter),
      .trace_valid    (meter_trace_valid),
      .trace          (meter_trace)
  );

  // ===========================================================================
  // Regulators and dampers
  // ===========================================================================

  logic     regulator_enq_valid;
  logic     regulator_enq_ready;
  enq_t     regulator_enq;
  logic     regulator_discard_valid;
  logic     regulator_discard_ready;
  discard_t regulator_discard;

  logic     late_valid;
  sq_t      late_sq;

  cht_regulator #(
      .CFG      (CFG),
      .enq_t    (enq_t),
      .discard_t(discard_t)
  ) u_regulator (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .time_loaded  (time_loaded),
      .init_done    (regulator_init_done),
      .in_valid     (meter_enq_valid),
      .in_ready     (meter_enq_ready),
      .in           (meter_enq),
      .out_valid    (regulator_enq_valid),
      .out_ready    (regulator_enq_ready),
      .out          (regulator_enq),
      .discard_valid(regulator_discard_valid),
      .discard_ready(regulator_discard_ready),
      .discard      (regulator_discard),
      .late_valid   (late_valid),
      .late_sq      (late_sq),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp_regulator)
  );

  // ===========================================================================
  // Queue manager and calendar
  // ===========================================================================

  logic                          qm_discard_valid;
  logic                          qm_discard_ready;
  discard_t                      qm_discard;

  logic                          cal_update_valid;
  cht_cal_update_t               cal_update;
  logic                          cal_pop_valid;
  logic                          cal_pop_ready;
  cht_cal_pop_t                  cal_pop;
  logic                          release_valid;
  logic                          release_ready;
  cht_release_t                  release_entry;


  logic             [NUM_TQ-1:0] tq_nonempty;
  cht_tx_rec_t      [NUM_TQ-1:0] tq_head;
  logic                          dequeue_valid;
  logic                          dequeue_ready;
  cht_dequeue_t                  dequeue;

  logic                          job_valid;
  logic                          job_ready;
  job_t                          job;

  // Buffer admission decisions, for statistics and the bank swap
  logic                          admit_valid;
  cht_admit_event_t              admit;

  cht_qm #(
      .CFG      (CFG),
      .enq_t    (enq_t),
      .discard_t(discard_t),
      .job_t    (job_t),
      .rdreq_t  (rdreq_t),
      .dequeue_t(cht_dequeue_t)
  ) u_qm (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .now             (now),
      .init_done       (qm_init_done),
      .free_count      (free_count),
      .enq_valid       (regulator_enq_valid),
      .enq_ready       (regulator_enq_ready),
      .enq             (regulator_enq),
      .discard_valid   (qm_discard_valid),
      .discard_ready   (qm_discard_ready),
      .discard         (qm_discard),
      .cal_update_valid(cal_update_valid),
      .cal_update      (cal_update),
      .cal_pop_valid   (cal_pop_valid),
      .cal_pop_ready   (cal_pop_ready),
      .cal_pop         (cal_pop),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_entry   (release_entry),
      .tq_nonempty     (tq_nonempty),
      .tq_head         (tq_head),
      .dequeue_valid   (dequeue_valid),
      .dequeue_ready   (dequeue_ready),
      .dequeue         (dequeue),
      .frame_sent      (frame_sent),
      .port_allow      (port_allow),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .rdreq_valid     (rdreq_valid),
      .rdreq_ready     (rdreq_ready),
      .rdreq           (rdreq),
      .admit_valid     (admit_valid),
      .admit           (admit),
      .tbl_req         (tbl_req),
      .tbl_rsp         (tbl_rsp_qm)
  );

  cht_calendar #(
      .CFG(CFG)
  ) u_calendar (
      .clk            (clk),
      .rst_n          (rst_n),
      .now            (now),
      .lookahead      (lookahead),
      .update_valid   (cal_update_valid),
      .update         (cal_update),
      .pop_valid      (cal_pop_valid),
      .pop_ready      (cal_pop_ready),
      .pop            (cal_pop),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_entry  (release_entry),
      .check_req_valid(check_req_valid),
      .check_req_ready(check_req_ready),
      .check_req      (check_req),
      .check_rsp_valid(check_rsp_valid),
      .check_rsp      (check_rsp)
  );

  // ===========================================================================
  // Transmission selection
  // ===========================================================================

  logic [CFG.ports-1:0][CHANNELS-1:0][3:0] mac_bytes;

  logic [CFG.ports-1:0]                    gate_bank;

  cht_tx_select #(
      .CFG      (CFG),
      .dequeue_t(cht_dequeue_t)
  ) u_tx_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (init_done),
      .csr            (csr),
      .now            (now),
      .sync_time      (sync_time),
      .sync_time_valid(sync_time_valid),
      .tq_nonempty    (tq_nonempty),
      .tq_head        (tq_head),
      .dequeue_valid  (dequeue_valid),
      .dequeue_ready  (dequeue_ready),
      .dequeue        (dequeue),
      .mac_bytes      (mac_bytes),
      .port_allow     (port_allow),
      .frame_sent     (frame_sent),
      .hold_request   (hold_request),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp_tx_select),
      .gate_bank      (gate_bank)
  );

  // ===========================================================================
  // Egress editors
  // ===========================================================================

  // Both channels of a port side by side, express at index 0
  logic [CFG.ports-1:0][CHANNELS-1:0]                  in_tvalid;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  in_tready;
  logic [CFG.ports-1:0][CHANNELS-1:0][AXIS_DATA_W-1:0] in_tdata;
  logic [CFG.ports-1:0][CHANNELS-1:0][AXIS_KEEP_W-1:0] in_tkeep;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  in_tlast;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  in_tuser;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  out_tvalid;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  out_tready;
  logic [CFG.ports-1:0][CHANNELS-1:0][AXIS_DATA_W-1:0] out_tdata;
  logic [CFG.ports-1:0][CHANNELS-1:0][AXIS_KEEP_W-1:0] out_tkeep;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  out_tlast;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  out_tuser;

  logic [CFG.ports-1:0][CHANNELS-1:0]                  editor_job_ready;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  fcs_error;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  read_error;
  logic [CFG.ports-1:0][CHANNELS-1:0]                  length_error;

  assign job_ready = editor_job_ready[job.port[$clog2(CFG.ports)-1:0]][job.channel];

  for (genvar port = 0; port < CFG.ports; port++) begin : g_port_streams
    assign in_tvalid[port]  = {s_axis_pre_tvalid[port], s_axis_tvalid[port]};
    assign in_tdata[port]   = {s_axis_pre_tdata[port], s_axis_tdata[port]};
    assign in_tkeep[port]   = {s_axis_pre_tkeep[port], s_axis_tkeep[port]};
    assign in_tlast[port]   = {s_axis_pre_tlast[port], s_axis_tlast[port]};
    assign in_tuser[port]   = {s_axis_pre_tuser[port], s_axis_tuser[port]};
    assign out_tready[port] = {m_axis_pre_tready[port], m_axis_tready[port]};

    // Frame inputs stay closed until initialization ends, like every other port
    assign s_axis_tready[port]     = in_tready[port][0] && init_done;
    assign s_axis_pre_tready[port] = in_tready[port][1] && init_done;

    assign m_axis_tvalid[port]     = out_tvalid[port][0];
    assign m_axis_tdata[port]      = out_tdata[port][0];
    assign m_axis_tkeep[port]      = out_tkeep[port][0];
    assign m_axis_tlast[port]      = out_tlast[port][0];
    assign m_axis_tuser[port]      = out_tuser[port][0];
    assign m_axis_pre_tvalid[port] = out_tvalid[port][1];
    assign m_axis_pre_tdata[port]  = out_tdata[port][1];
    assign m_axis_pre_tkeep[port]  = out_tkeep[port][1];
    assign m_axis_pre_tlast[port]  = out_tlast[port][1];
    assign m_axis_pre_tuser[port]  = out_tuser[port][1];
  end

  assign frame_sent = out_tvalid & out_tready & out_tlast;

  for (genvar port = 0; port < CFG.ports; port++) begin : g_editor
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      cht_editor #(
          .CFG  (CFG),
          .job_t(job_t)
      ) u_editor (
          .clk          (clk),
          .rst_n        (rst_n),
          .tag_ethertype(csr.tag_ethertype),
          .now          (now),
          .job_valid    (job_valid && job.port == port_t'(port) && job.channel == 1'(channel)),
          .job_ready    (editor_job_ready[port][channel]),
          .job          (job),
          .s_axis_tvalid(in_tvalid[port][channel] && init_done),
          .s_axis_tready(in_tready[port][channel]),
          .s_axis_tdata (in_tdata[port][channel]),
          .s_axis_tkeep (in_tkeep[port][channel]),
          .s_axis_tlast (in_tlast[port][channel]),
          .s_axis_tuser (in_tuser[port][channel]),
          .m_axis_tvalid(out_tvalid[port][channel]),
          .m_axis_tready(out_tready[port][channel]),
          .m_axis_tdata (out_tdata[port][channel]),
          .m_axis_tkeep (out_tkeep[port][channel]),
          .m_axis_tlast (out_tlast[port][channel]),
          .m_axis_tuser (out_tuser[port][channel]),
          .mac_bytes    (mac_bytes[port][channel]),
          .fcs_error    (fcs_error[port][channel]),
          .read_error   (read_error[port][channel]),
          .length_error (length_error[port][channel])
      );
    end
  end

  // ===========================================================================
  // Discards
  // ===========================================================================

  localparam int DISCARD_SOURCES = 4;

  logic     [DISCARD_SOURCES-1:0] discard_source_valid;
  logic     [DISCARD_SOURCES-1:0] discard_source_ready;
  discard_t [DISCARD_SOURCES-1:0] discard_source;

  assign discard_source_valid = {
    qm_discard_valid, regulator_discard_valid, meter_discard_valid, filter_discard_valid
  };
  assign discard_source = {qm_discard, regulator_discard, meter_discard, filter_discard};
  assign filter_discard_ready = discard_source_ready[0];
  assign meter_discard_ready = discard_source_ready[1];
  assign regulator_discard_ready = discard_source_ready[2];
  assign qm_discard_ready = discard_source_ready[3];

  cht_stream_mux #(
      .SOURCES(DISCARD_SOURCES),
      .data_t (discard_t)
  ) u_discard_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (discard_source_valid),
      .in_ready (discard_source_ready),
      .in_data  (discard_source),
      .out_valid(discard_valid),
      .out_ready(discard_ready),
      .out_data (discard)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  cht_stats #(
      .CFG      (CFG),
      .admit_t  (cht_admit_event_t),
      .discard_t(discard_t),
      .job_t    (job_t)
  ) u_stats (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (stats_init_done),
      .admit_valid  (admit_valid),
      .admit        (admit),
      .drop_valid   (discard_valid && discard_ready),
      .drop         (discard),
      .release_valid(release_valid && release_ready),
      .release_sq   (release_entry.sq),
      .late_valid   (late_valid),
      .late_sq      (late_sq),
      .recheck_valid(check_rsp_valid && !check_rsp.pass),
      .recheck_sq   (check_rsp.sq),
      .job_valid    (job_valid && job_ready),
      .job          (job),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp_stats)
  );

  // ===========================================================================
  // Bank swap tracking
  // ===========================================================================
  // Stages in pipeline order: filter, meter, regulator, buffer admission

  localparam int SWAP_STAGES = 4;

  logic [SWAP_STAGES-1:0] stage_pass_valid;
  logic [SWAP_STAGES-1:0] stage_pass_bank;
  logic [SWAP_STAGES-1:0] stage_drop_valid;

  // Refusals are decisions of the last stage, so its discards are not counted
  always_comb begin
    stage_pass_valid[0] = filter_enq_valid && filter_enq_ready;
    stage_pass_bank[0] = filter_enq.bank;
    stage_drop_valid[0] = filter_discard_valid && filter_discard_ready;
    stage_pass_valid[1] = meter_enq_valid && meter_enq_ready;
    stage_pass_bank[1] = meter_enq.bank;
    stage_drop_valid[1] = meter_discard_valid && meter_discard_ready;
    stage_pass_valid[2] = regulator_enq_valid && regulator_enq_ready;
    stage_pass_bank[2] = regulator_enq.bank;
    stage_drop_valid[2] = regulator_discard_valid && regulator_discard_ready;
    stage_pass_valid[SWAP_STAGES-1] = admit_valid;
    stage_pass_bank[SWAP_STAGES-1] = admit.bank;
    stage_drop_valid[SWAP_STAGES-1] = 1'b0;
  end


  cht_regs_swap #(
      .STAGES(SWAP_STAGES),
      .PORTS (CFG.ports)
  ) u_swap (
      .clk         (clk),
      .rst_n       (rst_n),
      .active_bank (csr.active_bank),
      .swap        (ctl.swap),
      .accept      (desc_valid && desc_ready),
      .pass_valid  (stage_pass_valid),
      .pass_bank   (stage_pass_bank),
      .drop_valid  (stage_drop_valid),
      .gate_bank   (gate_bank),
      .swap_pending(swap_pending)
  );

  // ===========================================================================
  // Descriptors inside the block
  // ===========================================================================
  // A descriptor is counted until its read request or discard leaves on a
  // port. The free count alone misses the stages ahead of admission and the
  // discards held by discard_ready.

  count_t in_flight;
  logic   desc_accepted;
  logic   rdreq_sent;
  logic   discard_sent;
  logic   descriptor_inside;

  assign desc_accepted = desc_valid && desc_ready;
  assign rdreq_sent    = rdreq_valid && rdreq_ready;
  assign discard_sent  = discard_valid && discard_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + COUNT_W'(desc_accepted) - COUNT_W'(rdreq_sent)
                 - COUNT_W'(discard_sent);
    end
  end

  // desc_ready trails CONTROL by one cycle, and a descriptor taken in that
  // cycle is not yet in the count
  assign descriptor_inside = in_flight != '0 || desc_ready;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_comb begin
    status                             = '0;
    status.init_done                   = init_done;
    status.swap_pending                = swap_pending;
    status.now                         = now;
    status.capture_local               = capture_local;
    status.capture_sync                = capture_sync;
    status.capture_sync_valid          = capture_sync_valid;
    status.free_count                  = free_count;
    status.descriptor_inside           = descriptor_inside;
    status.drop_event                  = discard_valid && discard_ready;
    status.drop_reason                 = discard.reason;
    status.hold_request[CFG.ports-1:0] = hold_request;
    for (int port = 0; port < CFG.ports; port++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        status.fcs_error[channel][port]    = fcs_error[port][channel];
        status.read_error[channel][port]   = read_error[port][channel];
        status.length_error[channel][port] = length_error[port][channel];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdreq_valid && !rdreq_ready |=> rdreq_valid && $stable(
      rdreq
  ));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_valid && !discard_ready |=> discard_valid && $stable(
      discard
  ));

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !desc_ready);

  a_no_ready_while_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(csr.intake_enable) |-> !desc_ready);

  // Descriptor count
  a_in_flight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_accepted && in_flight == '1));

  a_in_flight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rdreq_sent) + 32'(discard_sent) <= 32'(in_flight) + 32'(desc_accepted));

  // Every taken free-list entry belongs to a counted descriptor
  a_in_flight_holds_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done || 32'(in_flight) + 32'(free_count) >= CFG.descriptors);

  // Idle as the register file sees it
  logic block_idle;

  assign block_idle = !csr.intake_enable && !descriptor_inside
                    && free_count == count_t'(CFG.descriptors);

  a_idle_stages_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_idle |-> !desc_accepted && !filter_enq_valid && !filter_discard_valid
                && !meter_enq_valid && !meter_discard_valid
                && !regulator_enq_valid && !regulator_discard_valid
                && !admit_valid && !qm_discard_valid && !discard_valid && !rdreq_valid);

  a_job_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.port) < CFG.ports);
`endif

endmodule
