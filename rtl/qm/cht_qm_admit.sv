// =============================================================================
// cht_qm_admit.sv : buffer admission, stream occupancy and pool counters
// =============================================================================

module cht_qm_admit
  import cht_pkg::*;
  import cht_qm_pkg::*;
#(
    parameter cht_cfg_t CFG   = CHT_LARGE,
    parameter type      enq_t = cht_enq_t
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  phase,
    input cht_buffer_csr_t [1:0] buffer,

    output logic init_done,

    // Enqueue accepted in phase 0
    input logic enq_fire,
    input enq_t enq,

    // Decision two cycles later, phase 0
    output logic         decision_valid,
    output enq_t         decision_enq,
    output logic         decision_admit,
    output drop_reason_e decision_reason,
    output pool_e        decision_pool,
    input  logic         free_available,

    // Free, phase 1
    input logic         free_valid,
    input cht_qm_free_t free_entry,

    // Table bus
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy is read-only, no bank
    input  cht_tbl_req_t tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output cht_tbl_rsp_t tbl_rsp,
    output logic         table_hold
);

  localparam int PORTS = CFG.ports;
  localparam int PORT_BITS = $clog2(CFG.ports);
  localparam int STREAMS = CFG.streams;
  localparam int STREAM_BITS = $clog2(CFG.streams);
  localparam int POOL_LIMIT_W = COUNT_W + PORT_BITS + TC_W + 2;
  localparam int SCALED_W = COUNT_W + 8;
  localparam int TERMS = PORTS + NUM_TC;
  localparam int TERM_BITS = $clog2(TERMS);
  localparam int WAIT_W = 7;
  localparam int WAIT_LIMIT = 64;

  typedef logic [STREAM_BITS-1:0] stream_index_t;
  typedef logic [PORT_BITS-1:0] port_index_t;

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_t [       PORTS-1:0][NUM_TC-1:0] class_reserved;
  count_t [       PORTS-1:0]             port_reserved;
  count_t [       PORTS-1:0][NUM_TC-1:0] class_shared;
  count_t                                shared_used;

  // ===========================================================================
  // Shared pool limit per bank
  // ===========================================================================
  // The sums of the minimums change only with configuration, so one term is
  // added per cycle and the limit is refreshed every TERMS cycles.

  logic   [   TERM_BITS-1:0]             term_index;
  logic                                  limit_ready;
  logic   [POOL_LIMIT_W-1:0]             term           [2];
  logic   [POOL_LIMIT_W-1:0]             limit_sum      [2];
  logic   [POOL_LIMIT_W-1:0]             limit_total    [2];
  logic                                  limit_written;
  logic   [POOL_LIMIT_W-1:0]             shared_limit   [2];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (int'(term_index) < PORTS) begin
        term[bank] = POOL_LIMIT_W'(buffer[bank].port_min[PORT_W'(term_index)]);
      end else begin
        term[bank] = POOL_LIMIT_W'(buffer[bank].class_min[TC_W'(term_index - TERM_BITS'(PORTS))])
                     << PORT_BITS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_index    <= '0;
      limit_written <= 1'b0;
      limit_ready   <= 1'b0;
      limit_sum    <= '{default: '0};
      limit_total  <= '{default: '0};
      shared_limit <= '{default: '0};
    end else begin
      if (term_index == TERM_BITS'(TERMS - 1)) begin
        term_index    <= '0;
        limit_written <= 1'b1;
        for (int bank = 0; bank < 2; bank++) begin
          limit_total[bank] <= limit_sum[bank] + term[bank];
          limit_sum[bank]   <= '0;
        end
      end else begin
        term_index <= term_index + 1'b1;
        for (int bank = 0; bank < 2; bank++) begin
          limit_sum[bank] <= limit_sum[bank] + term[bank];
        end
      end
      for (int bank = 0; bank < 2; bank++) begin
        shared_limit[bank] <= POOL_LIMIT_W'(CFG.descriptors) - limit_total[bank];
      end
      limit_ready <= limit_written;
    end
  end

  // ===========================================================================
  // Occupancy RAM
  // ===========================================================================
  // The write port is driven from flip-flops because its nets reach every
  // macro tile. Writes land one cycle after the update is applied, and every
  // read forwards the writes still in flight.

  logic          clearing;
  stream_index_t clear_index;

  logic          occ_read_enable;
  stream_index_t occ_read_address;
  count_t        occ_rdata;
  logic          occ_write_enable;
  stream_index_t occ_write_address;
  count_t        occ_wdata;

  logic          next_write_enable;
  stream_index_t next_write_address;
  count_t        next_wdata;

  logic          last_write_enable;
  stream_index_t last_write_address;
  count_t        last_write_data;

  logic          deferred_valid;
  stream_index_t deferred_address;
  count_t        deferred_data;

  logic          enq_read;
  logic          free_read;
  logic          table_read;

  assign enq_read  = enq_fire && enq.desc.stream_valid;
  assign free_read = free_valid && free_entry.stream_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing    <= 1'b1;
      clear_index <= '0;
      init_done   <= 1'b0;
    end else begin
      if (clearing) begin
        clear_index <= clear_index + 1'b1;
        if (clear_index == STREAM_BITS'(STREAMS - 1)) begin
          clearing <= 1'b0;
        end
      end
      if (!clearing && !occ_write_enable && limit_ready) begin
        init_done <= 1'b1;
      end
    end
  end

  stream_index_t table_index;

  always_comb begin
    occ_read_enable  = 1'b0;
    occ_read_address = table_index;
    if (enq_read) begin
      occ_read_enable  = 1'b1;
      occ_read_address = stream_index_t'(enq.desc.stream);
    end else if (free_read) begin
      occ_read_enable  = 1'b1;
      occ_read_address = stream_index_t'(free_entry.stream);
    end else if (table_read) begin
      occ_read_enable = 1'b1;
    end
  end

  cht_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH(COUNT_W)
  ) u_occupancy (
      .clk          (clk),
      .read_enable  (occ_read_enable),
      .read_address (occ_read_address),
      .rdata        (occ_rdata),
      .write_enable (occ_write_enable),
      .write_address(occ_write_address),
      .wdata        (occ_wdata)
  );

  // Write register and write history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_write_enable  <= 1'b0;
      last_write_enable <= 1'b0;
    end else begin
      occ_write_enable  <= next_write_enable;
      last_write_enable <= occ_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    occ_write_address  <= next_write_address;
    occ_wdata          <= next_wdata;
    last_write_address <= occ_write_address;
    last_write_data    <= occ_wdata;
  end

  // ===========================================================================
  // Stage 1: occupancy, counters and thresholds sampled (phase 1)
  // ===========================================================================

  logic stage1_valid;
  enq_t stage1_enq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= enq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_fire) begin
      stage1_enq <= enq;
    end
  end

  stream_index_t                      stage1_stream;
  port_index_t                        stage1_port;
  tc_t                                stage1_class;
  cht_buffer_csr_t                    stage1_buffer;
  count_t                             stage1_occupancy;
  logic                               stage1_over_share;
  logic                               stage1_share_fail;
  logic                               stage1_class_ok;
  logic                               stage1_port_ok;
  logic            [             3:0] stage1_alpha;
  logic            [             3:0] stage1_alpha_magnitude;
  count_t                             stage1_class_shared;
  logic            [    SCALED_W-1:0] stage1_scaled_shared;
  logic            [POOL_LIMIT_W-1:0] stage1_free_difference;
  count_t                             stage1_shared_free;

  assign stage1_stream = stream_index_t'(stage1_enq.desc.stream);
  assign stage1_port   = port_index_t'(stage1_enq.desc.egress_port);
  assign stage1_class  = stage1_enq.traffic_class;
  assign stage1_buffer = buffer[stage1_enq.bank];

  // Each candidate is compared with the share in parallel and the newest
  // hit selects both value and result, to keep one compare in this stage.
  // The deferred write never meets the current one on the same stream.
  always_comb begin
    stage1_occupancy  = occ_rdata;
    stage1_over_share = occ_rdata >= stage1_enq.share;
    if (last_write_enable && last_write_address == stage1_stream) begin
      stage1_occupancy  = last_write_data;
      stage1_over_share = last_write_data >= stage1_enq.share;
    end
    if (occ_write_enable && occ_write_address == stage1_stream) begin
      stage1_occupancy  = occ_wdata;
      stage1_over_share = occ_wdata >= stage1_enq.share;
    end
    if (deferred_valid && deferred_address == stage1_stream) begin
      stage1_occupancy  = deferred_data;
      stage1_over_share = deferred_data >= stage1_enq.share;
    end
  end

  // Threshold test rewritten so the shift is taken here, on the counter:
  // x < (F << a) equals (x >> a) < F, and x < (F >> b) equals
  // ((x << b) | (2^b - 1)) < F.
  always_comb begin
    stage1_share_fail = stage1_enq.desc.stream_valid && (stage1_enq.share != '0) &&
                        stage1_over_share;
    stage1_class_ok   = !stage1_enq.marked &&
                        (class_reserved[stage1_port][stage1_class] <
                         stage1_buffer.class_min[stage1_class]);
    stage1_port_ok    = !stage1_enq.marked &&
                        (port_reserved[stage1_port] < stage1_buffer.port_min[stage1_port]);
    stage1_alpha      = stage1_enq.marked ? stage1_buffer.marked_alpha[stage1_class]
                                          : stage1_buffer.alpha[stage1_class];
    stage1_alpha_magnitude = stage1_alpha[3] ? (~stage1_alpha + 1'b1) : stage1_alpha;
    stage1_class_shared = class_shared[stage1_port][stage1_class];
    if (stage1_alpha[3]) begin
      stage1_scaled_shared = (SCALED_W'(stage1_class_shared) << stage1_alpha_magnitude) |
                             ((SCALED_W'(1) << stage1_alpha_magnitude) - 1'b1);
    end else begin
      stage1_scaled_shared = SCALED_W'(stage1_class_shared) >> stage1_alpha_magnitude;
    end
    stage1_free_difference = shared_limit[stage1_enq.bank] - POOL_LIMIT_W'(shared_used);
    stage1_shared_free = stage1_free_difference[POOL_LIMIT_W-1] ? '0 : COUNT_W'(stage1_free_difference);
  end

  // ===========================================================================
  // Stage 2: decision and updates (phase 0)
  // ===========================================================================

  logic                  stage2_valid;
  enq_t                  stage2_enq;
  count_t                stage2_occupancy;
  logic                  stage2_share_fail;
  logic                  stage2_class_ok;
  logic                  stage2_port_ok;
  logic   [SCALED_W-1:0] stage2_scaled_shared;
  count_t                stage2_shared_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_enq           <= stage1_enq;
      stage2_occupancy     <= stage1_occupancy;
      stage2_share_fail    <= stage1_share_fail;
      stage2_class_ok      <= stage1_class_ok;
      stage2_port_ok       <= stage1_port_ok;
      stage2_scaled_shared <= stage1_scaled_shared;
      stage2_shared_free   <= stage1_shared_free;
    end
  end

  logic shared_ok;

  assign shared_ok = stage2_scaled_shared < SCALED_W'(stage2_shared_free);

  always_comb begin
    decision_valid  = stage2_valid;
    decision_enq    = stage2_enq;
    decision_pool   = POOL_SHARED;
    decision_reason = DROP_BUFFER;
    if (stage2_class_ok) begin
      decision_pool = POOL_CLASS;
    end else if (stage2_port_ok) begin
      decision_pool = POOL_PORT;
    end
    if (stage2_share_fail) begin
      decision_reason = DROP_SHARE;
    end
    decision_admit = stage2_valid && !stage2_share_fail && free_available &&
                     (stage2_class_ok || stage2_port_ok || shared_ok);
  end

  // ===========================================================================
  // Free read and slot update
  // ===========================================================================

  logic         free2_valid;
  cht_qm_free_t free2_entry;
  count_t       free2_occupancy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free2_valid <= 1'b0;
    end else begin
      free2_valid <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) begin
      free2_entry <= free_entry;
    end
  end

  // The read was issued in the previous cycle, so the writes of that cycle
  // and of this one are still to be merged. No deferred write is pending in
  // phase 0.
  always_comb begin
    free2_occupancy = occ_rdata;
    if (last_write_enable && last_write_address == stream_index_t'(free2_entry.stream)) begin
      free2_occupancy = last_write_data;
    end
    if (occ_write_enable && occ_write_address == stream_index_t'(free2_entry.stream)) begin
      free2_occupancy = occ_wdata;
    end
  end

  logic admit_count;
  logic free_count_stream;
  logic same_stream;

  assign admit_count = decision_admit && stage2_enq.desc.stream_valid;
  assign free_count_stream = free2_valid && free2_entry.stream_valid;
  assign same_stream       = stream_index_t'(stage2_enq.desc.stream) ==
                             stream_index_t'(free2_entry.stream);

  // Admission and free of one slot share one write when they meet on one
  // stream. A free of another stream is deferred by one cycle.
  always_comb begin
    next_write_enable  = 1'b0;
    next_write_address = stream_index_t'(stage2_enq.desc.stream);
    next_wdata         = stage2_occupancy + 1'b1;
    if (clearing) begin
      next_write_enable  = 1'b1;
      next_write_address = clear_index;
      next_wdata         = '0;
    end else if (admit_count) begin
      next_write_enable = 1'b1;
      if (free_count_stream && same_stream) begin
        next_wdata = stage2_occupancy;
      end
    end else if (free_count_stream) begin
      next_write_enable  = 1'b1;
      next_write_address = stream_index_t'(free2_entry.stream);
      next_wdata         = free2_occupancy - 1'b1;
    end else if (deferred_valid) begin
      next_write_enable  = 1'b1;
      next_write_address = deferred_address;
      next_wdata         = deferred_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_valid <= 1'b0;
    end else begin
      deferred_valid <= admit_count && free_count_stream && !same_stream;
    end
  end

  always_ff @(posedge clk) begin
    deferred_address <= stream_index_t'(free2_entry.stream);
    deferred_data    <= free2_occupancy - 1'b1;
  end

  // Pool counters
  logic [PORTS-1:0]             port_up;
  logic [PORTS-1:0]             port_down;
  logic [PORTS-1:0][NUM_TC-1:0] class_up;
  logic [PORTS-1:0][NUM_TC-1:0] class_down;
  logic [PORTS-1:0][NUM_TC-1:0] shared_up;
  logic [PORTS-1:0][NUM_TC-1:0] shared_down;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic admit_port;
      logic free_port;
      admit_port = decision_admit &&
                   port_index_t'(stage2_enq.desc.egress_port) == port_index_t'(port);
      free_port = free2_valid && port_index_t'(free2_entry.port) == port_index_t'(port);
      port_up[port] = admit_port && decision_pool == POOL_PORT;
      port_down[port] = free_port && free2_entry.pool == POOL_PORT;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        logic admit_class;
        logic free_class;
        admit_class = admit_port && stage2_enq.traffic_class == TC_W'(class_index);
        free_class = free_port && free2_entry.traffic_class == TC_W'(class_index);
        class_up[port][class_index] = admit_class && decision_pool == POOL_CLASS;
        class_down[port][class_index] = free_class && free2_entry.pool == POOL_CLASS;
        shared_up[port][class_index] = admit_class && decision_pool == POOL_SHARED;
        shared_down[port][class_index] = free_class && free2_entry.pool == POOL_SHARED;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_reserved <= '0;
      port_reserved  <= '0;
      class_shared   <= '0;
      shared_used    <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        port_reserved[port] <= port_reserved[port] + COUNT_W'(port_up[port])
                                                   - COUNT_W'(port_down[port]);
        for (int class_index = 0; class_index < NUM_TC; class_index++) begin
          class_reserved[port][class_index] <= class_reserved[port][class_index]
              + COUNT_W'(class_up[port][class_index]) - COUNT_W'(class_down[port][class_index]);
          class_shared[port][class_index] <= class_shared[port][class_index]
              + COUNT_W'(shared_up[port][class_index]) - COUNT_W'(shared_down[port][class_index]);
        end
      end
      shared_used <= shared_used + COUNT_W'(|shared_up) - COUNT_W'(|shared_down);
    end
  end

  // ===========================================================================
  // Table reads
  // ===========================================================================

  typedef enum logic [2:0] {
    TABLE_IDLE,
    TABLE_READ,
    TABLE_MERGE,
    TABLE_DONE,
    TABLE_GAP
  } table_state_e;

  table_state_e              table_state;
  logic         [WAIT_W-1:0] table_wait;
  logic                      table_request;
  logic                      table_direct;
  count_t                    table_value;

  assign table_index = stream_index_t'(tbl_req.index);
  assign table_request = tbl_req.valid && tbl_req.table_id == TBL_OCCUPANCY && init_done;
  assign table_direct = tbl_req.write || (32'(tbl_req.index) >= STREAMS);
  assign table_read    = table_state == TABLE_IDLE && table_request && !table_direct &&
                         !enq_read && !free_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= TABLE_IDLE;
      table_wait  <= '0;
      table_hold  <= 1'b0;
      tbl_rsp     <= '0;
      table_value <= '0;
    end else begin
      tbl_rsp <= '0;
      case (table_state)
        TABLE_IDLE: begin
          if (table_request && table_direct) begin
            tbl_rsp.done <= 1'b1;
            table_state  <= TABLE_GAP;
          end else if (table_read) begin
            table_state <= TABLE_READ;
            table_wait  <= '0;
            table_hold  <= 1'b0;
          end else if (table_request) begin
            if (table_wait != WAIT_W'(WAIT_LIMIT)) begin
              table_wait <= table_wait + 1'b1;
            end else begin
              table_hold <= 1'b1;
            end
          end
        end
        TABLE_READ: begin
          table_value <= occ_rdata;
          if (last_write_enable && last_write_address == table_index) begin
            table_value <= last_write_data;
          end
          if (occ_write_enable && occ_write_address == table_index) begin
            table_value <= occ_wdata;
          end
          table_state <= TABLE_MERGE;
        end
        TABLE_MERGE: begin
          tbl_rsp.done  <= 1'b1;
          tbl_rsp.rdata <= TBL_DATA_W'(table_value);
          if (occ_write_enable && occ_write_address == table_index) begin
            tbl_rsp.rdata <= TBL_DATA_W'(occ_wdata);
          end
          if (deferred_valid && deferred_address == table_index) begin
            tbl_rsp.rdata <= TBL_DATA_W'(deferred_data);
          end
          table_state <= TABLE_DONE;
        end
        TABLE_DONE: begin
          table_state <= TABLE_IDLE;
        end
        TABLE_GAP: begin
          table_state <= TABLE_IDLE;
        end
        default: begin
          table_state <= TABLE_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enq_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !enq_fire || (!phase && init_done));

  a_free_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || phase);

  // Both reads of a meeting see the same value after forwarding
  a_meeting_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(admit_count && free_count_stream && same_stream) || stage2_occupancy == free2_occupancy);

  a_share_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(admit_count && stage2_enq.share != '0) ||
    (stage2_occupancy < stage2_enq.share));

  a_no_free_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(free_count_stream && !(admit_count && same_stream)) || free2_occupancy != '0);

  a_deferred_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !deferred_valid || phase);

  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shared_used <= COUNT_W'(CFG.descriptors));

  a_ports_power_of_two :
  assert property (@(posedge clk) (PORTS & (PORTS - 1)) == 0);
`endif

endmodule
