// =============================================================================
// cht_stream_filter.sv : descriptor intake, stream lookup and checks
// =============================================================================

module cht_stream_filter
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_LARGE,
    parameter type      desc_t    = cht_desc_t,
    parameter type      enq_t     = cht_enq_t,
    parameter type      discard_t = cht_discard_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     enable,
    // Only max_frame, active_bank and the port maps are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cht_csr_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     init_done,

    input  logic  desc_valid,
    output logic  desc_ready,
    input  desc_t desc,

    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp,

    output logic enq_valid,
    input  logic enq_ready,
    output enq_t enq,

    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    desc_t desc;
    logic  bank;
  } intake_t;

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic              lookup_slot;
  logic              lookup_read;
  cht_stream_entry_t lookup_entry;

  logic              enable_q;
  logic              accepting;
  logic              intake_in_ready;
  logic              intake_valid;
  logic              issue;
  intake_t           intake_in;
  intake_t           intake;

  // enable passes a flip-flop, so no path runs from a port to desc_ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable;
    end
  end

  assign accepting = enable_q && init_done;
  assign desc_ready = accepting && intake_in_ready;

  // The bank is latched here, once per descriptor
  assign intake_in.desc = desc;
  assign intake_in.bank = csr.active_bank;

  cht_skid #(
      .data_t(intake_t)
  ) u_intake (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid && accepting),
      .in_ready (intake_in_ready),
      .in_data  (intake_in),
      .out_valid(intake_valid),
      .out_ready(issue),
      .out_data (intake)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================
  // A descriptor enters only when both result queues can take it and every
  // descriptor ahead of it, so the pipeline never stalls once entered.

  logic                      lookup_valid;
  logic                      check_valid;
  logic        [QUEUE_W-1:0] enq_count;
  logic        [QUEUE_W-1:0] discard_count;
  int unsigned               in_pipeline;
  logic                      room;

  assign in_pipeline = 32'(lookup_valid) + 32'(check_valid);
  assign room        = (32'(enq_count) + in_pipeline < QUEUE_DEPTH)
                    && (32'(discard_count) + in_pipeline < QUEUE_DEPTH);
  assign issue = intake_valid && lookup_slot && room;

  // Descriptor checks that need no stream entry
  port_t         egress_port;
  // byte_limit and holdover are read by transmission selection, and no unit
  // reads ticks_per_byte
  /* verilator lint_off UNUSEDSIGNAL */
  cht_port_csr_t port_csr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          insert_mode;
  logic          port_bad;
  logic          insert_tag;
  logic          length_bad;
  logic          stream_in_range;

  assign egress_port = intake.desc.egress_port;
  assign port_csr = csr.port[egress_port];
  assign insert_mode = (port_csr.edit_mode == EDIT_INSERT);
  assign port_bad = (32'(intake.desc.ingress_port) >= CFG.ports) || (32'(egress_port) >= CFG.ports);
  assign insert_tag = insert_mode && !intake.desc.tag_present;
  assign length_bad  = (intake.desc.length < len_t'(MIN_FRAME))
                    || (intake.desc.length > csr.max_frame)
                    || (insert_tag
                        && ({1'b0, intake.desc.length} + (LEN_W + 1)'(TAG_BYTES)
                            > {1'b0, csr.max_frame}));
  assign stream_in_range = 32'(intake.desc.stream) < CFG.streams;
  assign lookup_read = issue && intake.desc.stream_valid && stream_in_range;

  // ===========================================================================
  // Stream table
  // ===========================================================================

  cht_stream_filter_table #(
      .CFG(CFG)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .lookup_slot (lookup_slot),
      .lookup_read (lookup_read),
      .lookup_bank (intake.bank),
      .lookup_index(intake.desc.stream),
      .lookup_entry(lookup_entry),
      .tbl_req     (tbl_req),
      .tbl_rsp     (tbl_rsp)
  );

  // ===========================================================================
  // Lookup stage
  // ===========================================================================

  desc_t                   lookup_desc;
  logic                    lookup_bank;
  logic                    lookup_hit;
  logic                    lookup_malformed;
  tc_t                     lookup_pcp_class;
  logic  [NUM_LC*TC_W-1:0] lookup_lc_map;
  logic  [     NUM_TC-1:0] lookup_tc_shaped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      lookup_desc      <= intake.desc;
      lookup_bank      <= intake.bank;
      lookup_hit       <= lookup_read;
      lookup_malformed <= port_bad || length_bad;
      lookup_pcp_class <= port_csr.pcp_tc_map[intake.desc.pcp*TC_W+:TC_W];
      lookup_lc_map    <= port_csr.lc_tc_map;
      lookup_tc_shaped <= port_csr.tc_shaped;
    end
  end

  // Class candidates for both routes, picked once the entry is known
  tc_t  [NUM_LC-1:0] lc_class;
  logic [NUM_LC-1:0] lc_class_shaped;

  always_comb begin
    for (int lc = 0; lc < NUM_LC; lc++) begin
      lc_class[lc]        = lookup_lc_map[lc*TC_W+:TC_W];
      lc_class_shaped[lc] = lookup_tc_shaped[lc_class[lc]];
    end
  end

  // ===========================================================================
  // Check stage
  // ===========================================================================

  desc_t              check_desc;
  logic               check_bank;
  logic               check_hit;
  logic               check_malformed;
  tc_t                check_pcp_class;
  logic               check_pcp_class_shaped;
  tc_t   [NUM_LC-1:0] check_lc_class;
  logic  [NUM_LC-1:0] check_lc_class_shaped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      check_desc             <= lookup_desc;
      check_bank             <= lookup_bank;
      check_hit              <= lookup_hit;
      check_malformed        <= lookup_malformed;
      check_pcp_class        <= lookup_pcp_class;
      check_pcp_class_shaped <= lookup_tc_shaped[lookup_pcp_class];
      check_lc_class         <= lc_class;
      check_lc_class_shaped  <= lc_class_shaped;
    end
  end

  // The entry reads as zero for descriptors without a valid, in-range stream
  cht_stream_entry_t entry;
  logic              stream_bad;
  logic              priority_bad;
  logic              oversize;
  logic              class_bad;
  tc_t               traffic_class;
  drop_reason_e      reason;

  assign entry = check_hit ? lookup_entry : '0;

  assign stream_bad = check_desc.stream_valid && !entry.enable;
  assign priority_bad = entry.pcp_check && (check_desc.pcp != entry.pcp);
  assign oversize = check_desc.stream_valid && (check_desc.length > entry.max_sdu);
  assign traffic_class = entry.shaped ? check_lc_class[entry.latency_class] : check_pcp_class;
  assign class_bad     = entry.shaped ? !check_lc_class_shaped[entry.latency_class]
                                      : check_pcp_class_shaped;

  always_comb begin
    if (check_malformed) begin
      reason = DROP_MALFORMED;
    end else if (stream_bad) begin
      reason = DROP_STREAM;
    end else if (priority_bad) begin
      reason = DROP_PRIORITY;
    end else if (oversize) begin
      reason = DROP_OVERSIZE;
    end else if (class_bad) begin
      reason = DROP_CLASS_MAP;
    end else begin
      reason = DROP_NONE;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  enq_t     enq_record;
  discard_t discard_record;
  logic     enq_push;
  logic     enq_push_ready;
  logic     discard_push;
  logic     discard_push_ready;

  always_comb begin
    enq_record                 = '0;
    enq_record.desc            = check_desc;
    enq_record.bank            = check_bank;
    enq_record.shaped          = entry.shaped;
    enq_record.latency_class   = entry.shaped ? entry.latency_class : '0;
    enq_record.traffic_class   = traffic_class;
    enq_record.meter_valid     = entry.meter_valid;
    enq_record.meter           = entry.meter_valid ? entry.meter : '0;
    enq_record.hold            = 1'b0;
    enq_record.regulator_valid = entry.regulator_valid;
    enq_record.regulator       = entry.regulator_valid ? entry.regulator : '0;
    enq_record.damp            = entry.damp;
    enq_record.share           = entry.share;
    enq_record.marked          = 1'b0;
    enq_record.eligibility     = check_desc.proc_time;
    enq_record.deadline        = check_desc.proc_time;
  end

  always_comb begin
    discard_record              = '0;
    discard_record.handle       = check_desc.handle;
    discard_record.stream_valid = check_desc.stream_valid;
    discard_record.stream       = check_desc.stream;
    discard_record.reason       = reason;
  end

  assign enq_push     = check_valid && (reason == DROP_NONE);
  assign discard_push = check_valid && (reason != DROP_NONE);

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(enq_t)
  ) u_enq_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enq_push),
      .in_ready (enq_push_ready),
      .in_data  (enq_record),
      .out_valid(enq_valid),
      .out_ready(enq_ready),
      .out_data (enq),
      .count    (enq_count)
  );

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(discard_t)
  ) u_discard_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (discard_push),
      .in_ready (discard_push_ready),
      .in_data  (discard_record),
      .out_valid(discard_valid),
      .out_ready(discard_ready),
      .out_data (discard),
      .count    (discard_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Descriptors inside the filter, counted at both ends
  logic [7:0] held_in_filter;
  logic [7:0] held_in_intake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_filter <= '0;
      held_in_intake <= '0;
    end else begin
      held_in_filter <= held_in_filter + 8'(desc_valid && desc_ready)
                      - 8'(enq_valid && enq_ready) - 8'(discard_valid && discard_ready);
      held_in_intake <= held_in_intake + 8'(desc_valid && desc_ready) - 8'(issue);
    end
  end

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  a_enq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_valid && !enq_ready |=> enq_valid && $stable(
      enq
  ));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_valid && !discard_ready |=> discard_valid && $stable(
      discard
  ));

  a_closed_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      enable
  ) || !init_done |-> !desc_ready);

  a_no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (enq_push |-> enq_push_ready) and (discard_push |-> discard_push_ready));

  a_intake_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_in_intake <= 8'd2 && ((held_in_intake != '0) == intake_valid));

  a_every_descriptor_leaves_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(held_in_filter) == 32'(held_in_intake) + in_pipeline
                         + 32'(enq_count) + 32'(discard_count));

  a_known_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_valid |-> discard.reason inside {DROP_MALFORMED, DROP_STREAM, DROP_PRIORITY,
                                             DROP_OVERSIZE, DROP_CLASS_MAP});
`endif

endmodule
