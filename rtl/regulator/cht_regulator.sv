// =============================================================================
// cht_regulator.sv : token-bucket regulators, dampers and group eligibility
// =============================================================================

module cht_regulator
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_LARGE,
    parameter type      enq_t     = cht_enq_t,
    parameter type      discard_t = cht_discard_t
) (
    input logic clk,
    input logic rst_n,

    input  time_t now,
    input  logic  time_loaded,
    output logic  init_done,

    input  logic in_valid,
    output logic in_ready,
    input  enq_t in,

    output logic out_valid,
    input  logic out_ready,
    output enq_t out,

    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard,

    output logic late_valid,
    output sq_t  late_sq,

    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp
);

  localparam int REGULATORS = CFG.streams;
  localparam int REG_ADDR_W = $clog2(REGULATORS);
  localparam int PORT_BITS = $clog2(CFG.ports);
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOTS = 5;  // record slots from acceptance to the result
  localparam int RATE_SPLIT = RATE_W / 2;
  localparam int FRACTION_W = 16;  // fraction bits of the rate
  localparam int PRODUCT_W = BURST_W + RATE_W;
  localparam int EFD_W = PRODUCT_W - FRACTION_W;
  localparam int STEP_W = $clog2(BURST_W + 1);
  localparam logic [FRACTION_W-1:0] ROUND_UP = '1;

  typedef logic [REG_ADDR_W-1:0] reg_index_t;

  typedef struct packed {
    logic [EFD_W-1:0]      efd;
    logic [DURATION_W-1:0] residence;
    logic [BURST_W-1:0]    burst;
    logic [RATE_W-1:0]     rate;
  } config_t;

  // Frame classification of a record, each reading a few of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_shaped(enq_t record);
    return record.shaped;
  endfunction

  function automatic logic is_regulated(enq_t record);
    return record.shaped && record.regulator_valid && (32'(record.regulator) < REGULATORS);
  endfunction

  function automatic logic is_damped(enq_t record);
    return record.shaped && record.damp;
  endfunction

  function automatic sq_t queue_of(enq_t record);
    return sq_t'({
      record.desc.egress_port[PORT_BITS-1:0],
      record.desc.ingress_port[PORT_BITS-1:0],
      record.latency_class
    });
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Slot phase and intake
  // ===========================================================================

  logic                        phase;
  logic                        accept;
  logic                        room;
  logic                        hold_intake;
  logic                        idle_request;
  logic                        state_init_done;
  logic                        damper_init_done;
  logic                        config_init_done;

  logic        [      SLOTS:1] slot_valid;
  enq_t        [      SLOTS:1] slot_record;
  logic        [SLOTS:SLOTS-1] slot_late;
  int unsigned                 in_flight;
  logic        [  QUEUE_W-1:0] out_count;
  logic        [  QUEUE_W-1:0] discard_count;

  assign init_done = state_init_done && damper_init_done && config_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  always_comb begin
    in_flight = 0;
    for (int slot = 1; slot <= SLOTS; slot++) begin
      in_flight += 32'(slot_valid[slot]);
    end
  end

  assign room = (32'(out_count) + in_flight < QUEUE_DEPTH)
             && (32'(discard_count) + in_flight < QUEUE_DEPTH);
  assign in_ready = !phase && init_done && !hold_intake && !idle_request && room;
  assign accept = in_valid && in_ready;

  // Records advance one slot at the end of every phase 0 cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else if (!phase) begin
      slot_valid <= {slot_valid[SLOTS-1:1], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (!phase) begin
      slot_record[1] <= in;
      for (int slot = 2; slot <= SLOTS; slot++) begin
        slot_record[slot] <= slot_record[slot-1];
      end
    end
  end

  // ===========================================================================
  // Regulator configuration, two banks
  // ===========================================================================
  // Lookups read in phase 1, table requests take phase 0.

  enq_t lookup;
  logic lookup_regulated;
  logic lookup_read;

  assign lookup = slot_record[1];
  assign lookup_regulated = is_regulated(lookup);
  assign lookup_read = slot_valid[1] && phase && lookup_regulated;

  logic       config_clearing;
  reg_index_t config_clear_index;

  assign config_clearing = !config_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_clear_index <= '0;
      config_init_done   <= 1'b0;
    end else if (config_clearing) begin
      config_clear_index <= config_clear_index + 1'b1;
      config_init_done   <= (32'(config_clear_index) == REGULATORS - 1);
    end
  end

  cht_tbl_rsp_t config_rsp;

  logic         table_take;
  logic         table_busy;
  logic         table_read_step;
  logic         table_bank;
  logic         table_in_range;
  logic         table_hit;

  assign table_take = tbl_req.valid && tbl_req.table_id == TBL_REGULATOR && config_init_done
                   && !phase && !table_busy;
  assign table_in_range = 32'(tbl_req.index) < REGULATORS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy      <= 1'b0;
      table_read_step <= 1'b0;
    end else begin
      table_read_step <= table_take && !tbl_req.write;
      if (table_take) begin
        table_busy <= 1'b1;
      end else if (config_rsp.done) begin
        table_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_bank <= tbl_req.bank;
      table_hit  <= table_in_range;
    end
  end

  // ===========================================================================
  // EFD of a written entry
  // ===========================================================================
  // A write is stored with its EFD, formed one burst bit per cycle while the
  // request is held. The upper half of the product starts at 2^16 - 1, which
  // rounds the final product up to whole ticks.

  logic                 burst_start;
  logic                 burst_pending;
  logic                 table_store;
  logic [   STEP_W-1:0] burst_steps;
  logic [   RATE_W-1:0] burst_rate;
  logic [PRODUCT_W-1:0] burst_product;
  logic [     RATE_W:0] burst_sum;

  assign burst_start = table_take && tbl_req.write;
  assign table_store = burst_pending && burst_steps == '0 && !phase;
  assign burst_sum   = (RATE_W + 1)'(burst_product[PRODUCT_W-1:BURST_W])
                     + (RATE_W + 1)'(burst_product[0] ? burst_rate : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_pending <= 1'b0;
      burst_steps   <= '0;
    end else if (burst_start) begin
      burst_pending <= 1'b1;
      burst_steps   <= STEP_W'(BURST_W);
    end else if (table_store) begin
      burst_pending <= 1'b0;
    end else if (burst_steps != '0) begin
      burst_steps <= burst_steps - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_start) begin
      burst_rate    <= tbl_req.wdata[RATE_W-1:0];
      burst_product <= {RATE_W'(ROUND_UP), tbl_req.wdata[32+:BURST_W]};
    end else if (burst_steps != '0) begin
      burst_product <= {burst_sum, burst_product[BURST_W-1:1]};
    end
  end

  logic       [1:0] config_enable;
  logic             config_write;
  reg_index_t       config_address;
  config_t          config_wdata;
  config_t    [1:0] config_rdata;

  always_comb begin
    config_enable  = '0;
    config_write   = 1'b0;
    config_address = reg_index_t'(lookup.regulator);
    config_wdata   = '0;
    if (config_clearing) begin
      config_enable  = 2'b11;
      config_write   = 1'b1;
      config_address = config_clear_index;
    end else if (phase) begin
      config_enable[lookup.bank] = lookup_read;
    end else if (table_store) begin
      config_enable[table_bank] = table_hit;
      config_write              = 1'b1;
      config_address            = reg_index_t'(tbl_req.index);
      config_wdata.rate         = tbl_req.wdata[RATE_W-1:0];
      config_wdata.burst        = tbl_req.wdata[32+:BURST_W];
      config_wdata.residence    = tbl_req.wdata[64+:DURATION_W];
      config_wdata.efd          = burst_product[PRODUCT_W-1:FRACTION_W];
    end else if (table_take) begin
      config_enable[tbl_req.bank] = table_in_range && !tbl_req.write;
      config_address              = reg_index_t'(tbl_req.index);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    cht_ram_1rw #(
        .DEPTH(REGULATORS),
        .WIDTH($bits(config_t))
    ) u_config (
        .clk    (clk),
        .enable (config_enable[bank]),
        .write  (config_write),
        .address(config_address),
        .wdata  (config_wdata),
        .rdata  (config_rdata[bank])
    );
  end

  // The EFD is not part of the window entry
  /* verilator lint_off UNUSEDSIGNAL */
  config_t config_answer;
  /* verilator lint_on UNUSEDSIGNAL */

  assign config_answer = config_rdata[table_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_rsp <= '0;
    end else begin
      config_rsp <= '0;
      if (table_read_step) begin
        config_rsp.done <= 1'b1;
        if (table_hit) begin
          config_rsp.rdata[RATE_W-1:0]     <= config_answer.rate;
          config_rsp.rdata[32+:BURST_W]    <= config_answer.burst;
          config_rsp.rdata[64+:DURATION_W] <= config_answer.residence;
        end
      end else if (table_store) begin
        config_rsp.done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Damper
  // ===========================================================================

  logic         [DURATION_W-1:0] damper_offset;
  logic                          damper_late;
  cht_tbl_rsp_t                  damper_rsp;

  cht_damper #(
      .CFG(CFG)
  ) u_damper (
      .clk                 (clk),
      .rst_n               (rst_n),
      .phase               (phase),
      .init_done           (damper_init_done),
      .lookup_valid        (slot_valid[1] && phase && is_damped(lookup)),
      .lookup_bank         (lookup.bank),
      .lookup_egress_port  (lookup.desc.egress_port),
      .lookup_ingress_port (lookup.desc.ingress_port),
      .lookup_latency_class(lookup.latency_class),
      .lookup_tag_present  (lookup.desc.tag_present),
      .lookup_tag_delay    (lookup.desc.tag_delay),
      .lookup_rx_time      (lookup.desc.rx_time),
      .lookup_proc_time    (lookup.desc.proc_time),
      .offset              (damper_offset),
      .late                (damper_late),
      .tbl_req             (tbl_req),
      .tbl_rsp             (damper_rsp)
  );

  // ===========================================================================
  // Durations
  // ===========================================================================

  // RAM output registered before the multiplies, the burst is only read back
  /* verilator lint_off UNUSEDSIGNAL */
  config_t config_held;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    config_held <= config_rdata[lookup.bank];
  end

  // Partial products on the two halves of the rate
  logic [LEN_W+RATE_SPLIT-1:0] lrd_high_part;
  logic [LEN_W+RATE_SPLIT-1:0] lrd_low_part;
  logic [           EFD_W-1:0] product_efd;
  logic [      DURATION_W-1:0] product_residence;
  len_t                        frame_length;

  assign frame_length = slot_record[2].desc.length;

  always_ff @(posedge clk) begin
    lrd_high_part     <= frame_length * config_held.rate[RATE_W-1:RATE_SPLIT];
    lrd_low_part      <= frame_length * config_held.rate[RATE_SPLIT-1:0];
    product_efd       <= config_held.efd;
    product_residence <= config_held.residence;
  end

  // Sum of the parts, rounded up to whole ticks
  localparam int LRD_SUM_W = LEN_W + RATE_W + 1;

  // The fraction bits only carry into the whole ticks
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ LRD_SUM_W-1:0] lrd_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t                  lrd;
  time_t                  efd;
  logic  [DURATION_W-1:0] duration_residence;

  assign lrd_sum = {lrd_high_part, RATE_SPLIT'(0)} + LRD_SUM_W'(lrd_low_part)
                 + LRD_SUM_W'(ROUND_UP);

  always_ff @(posedge clk) begin
    lrd                <= time_t'(lrd_sum[LRD_SUM_W-1:FRACTION_W]);
    efd                <= time_t'(product_efd);
    duration_residence <= product_residence;
  end

  // Burst gap EFD - LRD and its sign
  time_t                  issue_lrd;
  time_t                  issue_efd;
  time_t                  issue_burst_gap;
  logic                   issue_lrd_below_efd;
  logic  [DURATION_W-1:0] issue_residence;

  always_ff @(posedge clk) begin
    issue_lrd           <= lrd;
    issue_efd           <= efd;
    issue_burst_gap     <= efd - lrd;
    issue_lrd_below_efd <= lrd < efd;
    issue_residence     <= duration_residence;
  end

  // ===========================================================================
  // Bucket and group state
  // ===========================================================================

  enq_t                          issue;
  logic                          issue_valid;
  logic                          issue_damped;
  logic         [DURATION_W-1:0] issue_offset;

  logic                          result_valid;
  logic                          result_nonconforming;
  logic                          result_residence;
  time_t                         result_eligibility;
  cht_tbl_rsp_t                  state_rsp;

  assign issue        = slot_record[3];
  assign issue_valid  = slot_valid[3] && !phase && is_shaped(issue);
  assign issue_damped = is_damped(issue);
  assign issue_offset = (issue_damped && !damper_late) ? damper_offset : '0;

  cht_regulator_state #(
      .CFG(CFG)
  ) u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .phase               (phase),
      .now                 (now),
      .time_loaded         (time_loaded),
      .init_done           (state_init_done),
      .hold_intake         (hold_intake),
      .idle_request        (idle_request),
      .upstream_busy       (|slot_valid[3:1]),
      .issue_valid         (issue_valid),
      .issue_regulated     (is_regulated(issue)),
      .issue_damped        (issue_damped),
      .issue_regulator     (issue.regulator),
      .issue_sq            (queue_of(issue)),
      .issue_time          (issue.desc.proc_time),
      .issue_lrd           (issue_lrd),
      .issue_efd           (issue_efd),
      .issue_burst_gap     (issue_burst_gap),
      .issue_lrd_below_efd (issue_lrd_below_efd),
      .issue_offset        (issue_offset),
      .issue_residence     (issue_residence),
      .result_valid        (result_valid),
      .result_nonconforming(result_nonconforming),
      .result_residence    (result_residence),
      .result_eligibility  (result_eligibility),
      .tbl_req             (tbl_req),
      .tbl_rsp             (state_rsp)
  );

  // Late flag follows its record to the result
  always_ff @(posedge clk) begin
    if (!phase) begin
      slot_late[SLOTS-1] <= issue_damped && damper_late;
      slot_late[SLOTS]   <= slot_late[SLOTS-1];
    end
  end

  always_comb begin
    tbl_rsp.done  = config_rsp.done | damper_rsp.done | state_rsp.done;
    tbl_rsp.rdata = config_rsp.rdata | damper_rsp.rdata | state_rsp.rdata;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  enq_t         result;
  logic         result_slot;
  logic         result_discard;
  enq_t         out_record;
  discard_t     discard_record;
  drop_reason_e reason;
  logic         out_push;
  logic         out_push_ready;
  logic         discard_push;
  logic         discard_push_ready;

  assign result = slot_record[SLOTS];
  assign result_slot = slot_valid[SLOTS] && !phase;
  assign result_discard = result_valid && (result_nonconforming || result_residence);
  assign reason = result_nonconforming ? DROP_NONCONFORM : DROP_RESIDENCE;

  always_comb begin
    out_record = result;
    if (result_valid) begin
      out_record.eligibility = result_eligibility;
    end
  end

  always_comb begin
    discard_record              = '0;
    discard_record.handle       = result.desc.handle;
    discard_record.stream_valid = result.desc.stream_valid;
    discard_record.stream       = result.desc.stream;
    discard_record.reason       = reason;
  end

  assign out_push     = result_slot && !result_discard;
  assign discard_push = result_slot && result_discard;
  assign late_valid   = result_slot && slot_late[SLOTS];
  assign late_sq      = queue_of(result);

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(enq_t)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_push_ready),
      .in_data  (out_record),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out),
      .count    (out_count)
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
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard_valid && !discard_ready |=> discard_valid && $stable(
      discard
  ));

  a_no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!out_push || out_push_ready) && (!discard_push || discard_push_ready));

  a_result_matches_record :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == (result_slot && is_shaped(
      result
  )));

  a_closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !in_ready);

  a_one_table_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {config_rsp.done, damper_rsp.done, state_rsp.done}
  ));

  a_request_held_for_store :
  assert property (@(posedge clk) disable iff (!rst_n) burst_pending |-> tbl_req.valid && $stable(
      tbl_req
  ));

  a_unshaped_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) out_push && !is_shaped(
      result
  ) |-> out_record == result);
`endif

endmodule
