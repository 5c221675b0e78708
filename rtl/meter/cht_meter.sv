// =============================================================================
// cht_meter.sv : profile meter engine
// =============================================================================

module cht_meter
  import cht_pkg::*;
  import cht_meter_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_LARGE,
    parameter type      enq_t     = cht_enq_t,
    parameter type      discard_t = cht_discard_t
) (
    input logic clk,
    input logic rst_n,

    // Only active_bank is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cht_csr_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  time_t    now,
    input  logic     time_loaded,
    output logic     init_done,

    input  logic in_valid,
    output logic in_ready,
    input  enq_t in,

    output logic out_valid,
    input  logic out_ready,
    output enq_t out,

    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard,

    input  logic                check_req_valid,
    output logic                check_req_ready,
    input  cht_head_check_req_t check_req,
    output logic                check_rsp_valid,
    output cht_head_check_rsp_t check_rsp,

    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp,

    output logic             trace_valid,
    output cht_meter_trace_t trace
);

  localparam int ROWS = CFG.meters / 2;
  localparam int ROW_W = $clog2(ROWS);
  localparam int METER_BITS = $clog2(CFG.meters);
  localparam int CFG_ADDR_W = ROW_W + 1;
  localparam int HEAD_DEPTH = 2;
  localparam int LOSS_LIMIT = 4;
  localparam int SWEEP_WINDOW = 32;
  localparam int SWEEP_W = $clog2(SWEEP_WINDOW);

  // The small build uses only the low bits of a meter number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic meter_t meter_used(meter_t meter);
    return meter_t'(meter[METER_BITS-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Initialization and lane phase
  // ===========================================================================

  logic [CFG_ADDR_W:0] init_row;
  logic                phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row  <= '0;
      init_done <= 1'b0;
      phase     <= 1'b0;
    end else begin
      phase <= !phase;
      if (!init_done) begin
        init_row  <= init_row + 1'b1;
        init_done <= (init_row == (CFG_ADDR_W + 1)'(CFG.meters - 1));
      end
    end
  end

  // Every meter restarts after a time load, because its G is in the old time
  epoch_t epoch;
  epoch_t issue_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (time_loaded) begin
      epoch <= epoch + 1'b1;
    end
  end

  assign issue_epoch = time_loaded ? epoch + 1'b1 : epoch;

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic   intake_valid;
  enq_t   intake;
  logic   intake_metered;
  meter_t intake_meter;
  logic   intake_issue;

  // Handshake outputs take no rst_n term, because each is gated by a flip-flop
  // that the asynchronous reset clears. This keeps rst_n off the output paths.
  assign in_ready = init_done && (!intake_valid || intake_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else if (in_ready) begin
      intake_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      intake         <= in;
      intake_metered <= in.meter_valid;
      intake_meter   <= meter_used(in.meter);
    end
  end

  // ===========================================================================
  // Head-check queues, one per lane
  // ===========================================================================

  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  logic                [             1:0] head_push_ready;
  logic                [             1:0] head_valid;
  logic                [             1:0] head_pop;
  cht_head_check_req_t [             1:0] head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [HEAD_COUNT_W-1:0] head_count      [2];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   request_lane;

  // Ready waits for room in both queues, so it does not depend on the request
  assign request_lane    = check_req.meter[0];
  assign check_req_ready = init_done && (&head_push_ready);

  for (genvar lane = 0; lane < 2; lane++) begin : g_head_queue
    cht_fifo #(
        .DEPTH (HEAD_DEPTH),
        .data_t(cht_head_check_req_t)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (check_req_valid && check_req_ready && request_lane == 1'(lane)),
        .in_ready (head_push_ready[lane]),
        .in_data  (check_req),
        .out_valid(head_valid[lane]),
        .out_ready(head_pop[lane]),
        .out_data (head[lane]),
        .count    (head_count[lane])
    );
  end

  // ===========================================================================
  // Table window
  // ===========================================================================

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_ACCESS,
    TABLE_RING
  } table_state_e;

  table_state_e                        table_state;
  logic                                table_take;
  logic                                table_write;
  logic                                table_bank;
  logic                                table_lane;
  logic               [     ROW_W-1:0] table_row;
  logic               [    SLOT_W-1:0] table_part;
  logic                                table_valid_index;
  // Reserved bits of written entries are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [TBL_DATA_W-1:0] table_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [TBL_DATA_W-1:0] table_rdata;
  logic                                table_done;
  logic                                table_performed;
  logic                                table_access;
  logic                                table_capture;
  logic                                table_is_cfg;
  logic                                read_pending;
  logic                                read_issue;
  logic                                read_result;
  logic               [TBL_DATA_W-1:0] read_data;

  cht_meter_general_t                  table_general_wdata;
  cht_meter_pair_t                     table_pair_wdata;
  cht_meter_general_t [           1:0] table_general_rdata;
  cht_meter_pair_t    [           1:0] table_pair01_rdata;
  cht_meter_pair_t    [           1:0] table_pair23_rdata;

  assign table_take = init_done && tbl_req.valid && (table_state == TABLE_IDLE) && !table_done
                   && (tbl_req.table_id == TBL_METER_CFG || tbl_req.table_id == TBL_METER_RING);

  // Index decode, meter m at 4m + part or 32m + part
  logic   [TBL_INDEX_W-1:0] cfg_meter_index;
  logic   [TBL_INDEX_W-1:0] ring_meter_index;
  /* verilator lint_off UNUSEDSIGNAL */
  meter_t                   request_meter;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     request_in_range;

  always_comb begin
    cfg_meter_index  = tbl_req.index >> 2;
    ring_meter_index = tbl_req.index >> 5;
    if (tbl_req.table_id == TBL_METER_CFG) begin
      request_meter    = meter_t'(cfg_meter_index);
      request_in_range = (32'(cfg_meter_index) < CFG.meters) && (tbl_req.index[1:0] != 2'd3);
    end else begin
      request_meter = meter_t'(ring_meter_index);
      request_in_range = (32'(ring_meter_index) < CFG.meters)
                      && (tbl_req.index[4:0] <= SLOT_W'(RING_STATE_PART));
    end
  end

  // A write of the state part loads S, every other ring write is a no-op
  logic ring_operation;

  assign ring_operation = (tbl_req.table_id == TBL_METER_RING) && request_in_range
                       && (!tbl_req.write || tbl_req.index[4:0] == SLOT_W'(RING_STATE_PART));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state     <= TABLE_IDLE;
      table_done      <= 1'b0;
      table_performed <= 1'b0;
    end else begin
      table_done      <= 1'b0;
      table_performed <= table_access;
      case (table_state)
        TABLE_IDLE: begin
          if (table_take) begin
            if (ring_operation) begin
              table_state <= TABLE_RING;
            end else begin
              table_state <= TABLE_ACCESS;
            end
          end
        end
        TABLE_ACCESS: begin
          if (table_capture) begin
            table_done  <= 1'b1;
            table_state <= TABLE_IDLE;
          end
        end
        TABLE_RING: begin
          if (read_result) begin
            table_done  <= 1'b1;
            table_state <= TABLE_IDLE;
          end
        end
        default: table_state <= TABLE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_write <= tbl_req.write;
      table_bank <= tbl_req.bank;
      table_lane <= request_meter[0];
      table_row <= request_meter[ROW_W:1];
      table_part        <= (tbl_req.table_id == TBL_METER_CFG) ? SLOT_W'(tbl_req.index[1:0])
                                                               : tbl_req.index[4:0];
      table_valid_index <= request_in_range;
      table_is_cfg <= (tbl_req.table_id == TBL_METER_CFG);
      table_wdata <= tbl_req.wdata;
    end
    if (table_capture) begin
      table_rdata <= '0;
      if (table_is_cfg && table_valid_index && !table_write) begin
        case (table_part[1:0])
          2'd0: begin
            table_rdata[36:0]  <= table_general_rdata[table_lane][36:0];
            table_rdata[95:64] <= table_general_rdata[table_lane].admit;
          end
          2'd1: begin
            table_rdata[60:0]   <= table_pair01_rdata[table_lane].window[0];
            table_rdata[124:64] <= table_pair01_rdata[table_lane].window[1];
          end
          default: begin
            table_rdata[60:0]   <= table_pair23_rdata[table_lane].window[0];
            table_rdata[124:64] <= table_pair23_rdata[table_lane].window[1];
          end
        endcase
      end
    end else if (read_result) begin
      table_rdata <= read_data;
    end
  end

  // Configuration RAMs take the table in the cycles their lane does not issue
  assign table_access  = (table_state == TABLE_ACCESS) && !table_performed
                      && (phase != table_lane) && !table_capture;
  assign table_capture = (table_state == TABLE_ACCESS) && table_performed;

  assign table_general_wdata = {table_wdata[95:64], table_wdata[36:0]};
  assign table_pair_wdata = {table_wdata[124:64], table_wdata[60:0]};

  logic read_issue_done;

  assign read_pending = (table_state == TABLE_RING) && !read_issue_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_done <= 1'b0;
    end else if (table_take) begin
      read_issue_done <= 1'b0;
    end else if (read_issue) begin
      read_issue_done <= 1'b1;
    end
  end

  always_comb begin
    tbl_rsp       = '0;
    tbl_rsp.done  = table_done;
    tbl_rsp.rdata = tbl_rsp.done ? table_rdata : '0;
  end

  // ===========================================================================
  // Sweeper, one visit per lane in every window of 32 issue cycles
  // ===========================================================================

  logic [1:0][SWEEP_W-1:0] sweep_count;
  logic [1:0]              sweep_visited;
  logic [1:0][  ROW_W-1:0] sweep_row;
  logic                    sweep_urgent;
  logic                    sweep_wanted;

  assign sweep_urgent = !sweep_visited[phase] && (sweep_count[phase] == SWEEP_W'(SWEEP_WINDOW - 1));
  assign sweep_wanted = !sweep_visited[phase];

  // ===========================================================================
  // Issue
  // ===========================================================================

  typedef enum logic [2:0] {
    GRANT_NONE,
    GRANT_SWEEP,
    GRANT_ENQUEUE,
    GRANT_HEAD,
    GRANT_READ
  } grant_e;

  logic   [  QUEUE_W:0]      queue_count;
  logic   [QUEUE_W-1:0]      queue_alloc;
  logic                      queue_room;

  logic   [        1:0][2:0] loss_count;
  logic   [        1:0]      last_side_head;
  logic                      enqueue_here;
  logic                      head_here;
  logic                      read_here;
  logic                      side_here;
  logic                      side_head;
  grant_e                    grant;
  logic                      bypass_issue;

  assign queue_room   = (queue_count < (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign enqueue_here = intake_valid && intake_metered && (intake_meter[0] == phase) && queue_room;
  assign head_here    = head_valid[phase];
  assign read_here    = read_pending && (table_lane == phase);
  assign side_here    = head_here || read_here;
  assign side_head    = head_here && (!read_here || !last_side_head[phase]);

  always_comb begin
    grant = GRANT_NONE;
    if (!init_done) begin
      grant = GRANT_NONE;
    end else if (sweep_urgent) begin
      grant = GRANT_SWEEP;
    end else if (loss_count[phase] == 3'(LOSS_LIMIT) && side_here) begin
      grant = side_head ? GRANT_HEAD : GRANT_READ;
    end else if (enqueue_here) begin
      grant = GRANT_ENQUEUE;
    end else if (side_here) begin
      grant = side_head ? GRANT_HEAD : GRANT_READ;
    end else if (sweep_wanted) begin
      grant = GRANT_SWEEP;
    end
  end

  // Records without a meter take no lane
  assign bypass_issue = intake_valid && !intake_metered && queue_room;
  assign intake_issue = bypass_issue || (grant == GRANT_ENQUEUE);
  assign read_issue   = (grant == GRANT_READ);

  always_comb begin
    head_pop        = '0;
    head_pop[phase] = (grant == GRANT_HEAD);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_count     <= '0;
      last_side_head <= '0;
      sweep_count    <= '0;
      sweep_visited  <= '0;
      sweep_row      <= '0;
    end else if (init_done) begin
      if (grant == GRANT_HEAD || grant == GRANT_READ || !side_here) begin
        loss_count[phase] <= '0;
      end else if (grant == GRANT_ENQUEUE && loss_count[phase] != 3'(LOSS_LIMIT)) begin
        loss_count[phase] <= loss_count[phase] + 1'b1;
      end
      if (grant == GRANT_HEAD) begin
        last_side_head[phase] <= 1'b1;
      end else if (grant == GRANT_READ) begin
        last_side_head[phase] <= 1'b0;
      end

      sweep_count[phase] <= sweep_count[phase] + 1'b1;
      if (sweep_count[phase] == SWEEP_W'(SWEEP_WINDOW - 1)) begin
        sweep_visited[phase] <= 1'b0;
      end else if (grant == GRANT_SWEEP) begin
        sweep_visited[phase] <= 1'b1;
      end
      if (grant == GRANT_SWEEP) begin
        sweep_row[phase] <= (32'(sweep_row[phase]) == ROWS - 1) ? '0 : sweep_row[phase] + 1'b1;
      end
    end
  end

  // Operation for the datapath
  logic          issue_valid;
  cht_meter_op_t issue_op;

  always_comb begin
    issue_valid = (grant != GRANT_NONE);
    issue_op    = '0;
    issue_op.lane  = phase;
    issue_op.epoch = issue_epoch;
    issue_op.bank = csr.active_bank;
    issue_op.slot = queue_alloc;
    case (grant)
      GRANT_ENQUEUE: begin
        issue_op.kind       = KIND_ENQUEUE;
        issue_op.meter      = intake_meter;
        issue_op.bank       = intake.bank;
        issue_op.check_time = intake.desc.proc_time;
        issue_op.length     = intake.desc.length;
      end
      GRANT_HEAD: begin
        issue_op.kind       = KIND_HEAD;
        issue_op.meter      = meter_used(head[phase].meter);
        issue_op.check_time = head[phase].key;
        issue_op.length     = head[phase].length;
        issue_op.sq         = head[phase].sq;
      end
      GRANT_READ: begin
        issue_op.kind       = KIND_READ;
        issue_op.meter      = meter_t'({table_row, table_lane});
        issue_op.check_time = now;
        issue_op.load       = table_write;
      end
      default: begin
        issue_op.kind       = KIND_SWEEP;
        issue_op.meter      = meter_t'({sweep_row[phase], phase});
        issue_op.check_time = now;
      end
    endcase
  end

  // ===========================================================================
  // Lanes and datapath
  // ===========================================================================

  cht_meter_general_t [             1:0]              general_rdata;
  cht_meter_window_t  [             1:0][WINDOWS-1:0] window_rdata;
  logic               [             1:0]              window_read;
  logic               [         ROW_W:0]              window_address;
  cht_meter_state_t   [             1:0]              state_rdata;
  ring_t              [             1:0]              ring_rdata;
  logic               [             1:0]              ring_read;
  logic               [       ROW_W-1:0]              ring_read_row;
  logic               [             1:0]              state_write;
  logic               [       ROW_W-1:0]              state_write_row;
  cht_meter_state_t                                   state_wdata;
  logic               [             1:0]              ring_write;
  logic               [       ROW_W-1:0]              ring_write_row;
  logic               [RING_ENTRIES-1:0]              ring_write_entries;
  sum_t                                               ring_wdata;

  logic                                               result_valid;
  cht_meter_result_t                                  result;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    cht_meter_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .init_active(!init_done),
        .init_row(init_row[CFG_ADDR_W-1:0]),
        .general_read(issue_valid && phase == 1'(lane)),
        .general_address({issue_op.bank, issue_op.meter[ROW_W:1]}),
        .general_rdata(general_rdata[lane]),
        .window_read(window_read[lane]),
        .window_address(window_address),
        .window_rdata(window_rdata[lane]),
        .table_enable(table_access && table_is_cfg && table_lane == 1'(lane) && table_valid_index),
        .table_write(table_write),
        .table_part(table_part[1:0]),
        .table_address({table_bank, table_row}),
        .table_general(table_general_wdata),
        .table_pair(table_pair_wdata),
        .table_general_rdata(table_general_rdata[lane]),
        .table_pair01_rdata(table_pair01_rdata[lane]),
        .table_pair23_rdata(table_pair23_rdata[lane]),
        .state_read(issue_valid && phase == 1'(lane)),
        .state_read_row(issue_op.meter[ROW_W:1]),
        .state_write(state_write[lane]),
        .state_write_row(state_write_row),
        .state_wdata(state_wdata),
        .state_rdata(state_rdata[lane]),
        .ring_read(ring_read[lane]),
        .ring_read_row(ring_read_row),
        .ring_write(ring_write[lane]),
        .ring_write_row(ring_write_row),
        .ring_write_entries(ring_write_entries),
        .ring_wdata(ring_wdata),
        .ring_rdata(ring_rdata[lane])
    );
  end

  cht_meter_datapath #(
      .CFG(CFG)
  ) u_datapath (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_valid       (issue_valid),
      .issue_op          (issue_op),
      .table_part        (table_part),
      .load_sum          (table_wdata[SUM_W-1:0]),
      .general_rdata     (general_rdata),
      .window_rdata      (window_rdata),
      .window_read       (window_read),
      .window_address    (window_address),
      .state_rdata       (state_rdata),
      .ring_rdata        (ring_rdata),
      .ring_read         (ring_read),
      .ring_read_row     (ring_read_row),
      .state_write       (state_write),
      .state_write_row   (state_write_row),
      .state_wdata       (state_wdata),
      .ring_write        (ring_write),
      .ring_write_row    (ring_write_row),
      .ring_write_entries(ring_write_entries),
      .ring_wdata        (ring_wdata),
      .result_valid      (result_valid),
      .result            (result)
  );

  assign read_result = result_valid && (result.op.kind == KIND_READ);
  assign read_data   = result.read_data;

  // ===========================================================================
  // Result queue
  // ===========================================================================
  // Records leave in acceptance order. A record without a meter is decided
  // at issue, every other one when its check result arrives.

  enq_t [QUEUE_DEPTH-1:0] queue_record;
  enq_t [QUEUE_DEPTH-1:0] queue_record_next;
  logic [QUEUE_DEPTH-1:0] queue_fill;
  logic [QUEUE_DEPTH-1:0] queue_keep;
  logic [      QUEUE_W:0] queue_count_next;
  logic [    QUEUE_W-1:0] queue_alloc_next;
  logic [QUEUE_DEPTH-1:0] queue_decided;
  logic [QUEUE_DEPTH-1:0] queue_drop;
  logic [    QUEUE_W-1:0] queue_head;
  logic [QUEUE_DEPTH-1:0] queue_head_select;
  logic                   queue_pop;
  logic                   enqueue_result;
  logic                   result_drop;

  assign enqueue_result   = result_valid && (result.op.kind == KIND_ENQUEUE);
  assign result_drop      = !result.hold && (result.verdict == VERDICT_DROP);
  assign queue_pop        = (out_valid && out_ready) || (discard_valid && discard_ready);

  assign queue_count_next = queue_count + (QUEUE_W + 1)'(intake_issue) - (QUEUE_W + 1)'(queue_pop);
  assign queue_alloc_next = queue_alloc + QUEUE_W'(intake_issue);

  // The free slot at the allocation pointer takes the intake record in every
  // cycle, so a record bit needs no decode of the issue. Fill and keep are
  // flip-flops of their own, which leaves one AND-OR in front of each bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_fill <= QUEUE_DEPTH'(1);
      queue_keep <= ~QUEUE_DEPTH'(1);
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_fill[i] <= (queue_alloc_next == QUEUE_W'(i))
                      && (queue_count_next < (QUEUE_W + 1)'(QUEUE_DEPTH));
        queue_keep[i] <= !((queue_alloc_next == QUEUE_W'(i))
                      && (queue_count_next < (QUEUE_W + 1)'(QUEUE_DEPTH)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count       <= '0;
      queue_alloc       <= '0;
      queue_head        <= '0;
      queue_head_select <= QUEUE_DEPTH'(1);
      queue_decided     <= '0;
    end else begin
      queue_count <= queue_count_next;
      queue_alloc <= queue_alloc_next;
      if (intake_issue) begin
        queue_decided[queue_alloc] <= bypass_issue;
      end
      if (enqueue_result) begin
        queue_decided[result.op.slot] <= 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
        queue_head_select <= {queue_head_select[QUEUE_DEPTH-2:0], queue_head_select[QUEUE_DEPTH-1]};
        queue_decided[queue_head] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      enq_t kept;
      kept = queue_record[i];
      if (enqueue_result && result.op.slot == QUEUE_W'(i)) begin
        if (result.hold) begin
          kept.hold     = 1'b1;
          kept.deadline = result.deadline;
        end else if (result.verdict == VERDICT_MARK) begin
          kept.marked = 1'b1;
        end
      end
      queue_record_next[i] = (intake & {$bits(enq_t) {queue_fill[i]}}) |
          (kept & {$bits(enq_t) {queue_keep[i]}});
    end
  end

  always_ff @(posedge clk) begin
    queue_record <= queue_record_next;
    if (intake_issue) begin
      queue_drop[queue_alloc] <= 1'b0;
    end
    if (enqueue_result) begin
      queue_drop[result.op.slot] <= result_drop;
    end
  end

  // Head record by an AND-OR of the one-hot head
  logic [$bits(enq_t)-1:0] head_bits;
  enq_t                    head_record;
  logic                    head_decided;
  logic                    head_drop;

  always_comb begin
    head_bits    = '0;
    head_decided = 1'b0;
    head_drop    = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      head_bits |= queue_record[i] & {$bits(enq_t) {queue_head_select[i]}};
      head_decided |= queue_decided[i] && queue_head_select[i];
      head_drop |= queue_drop[i] && queue_head_select[i];
    end
    head_record = enq_t'(head_bits);
  end

  always_comb begin
    out_valid            = head_decided && !head_drop;
    out                  = head_record;
    discard_valid        = head_decided && head_drop;
    discard              = '0;
    discard.handle       = head_record.desc.handle;
    discard.stream_valid = head_record.desc.stream_valid;
    discard.stream       = head_record.desc.stream;
    discard.reason       = DROP_METER;
  end

  // ===========================================================================
  // Head-check answers and trace
  // ===========================================================================

  always_comb begin
    check_rsp_valid    = result_valid && (result.op.kind == KIND_HEAD);
    check_rsp.sq       = result.op.sq;
    check_rsp.pass     = (result.verdict != VERDICT_DROP);
    check_rsp.mark     = (result.verdict == VERDICT_MARK);
    check_rsp.next_key = result.next_key;
  end

  always_comb begin
    trace_valid = result_valid && ((result.op.kind == KIND_HEAD)
                               || (result.op.kind == KIND_SWEEP)
                               || (result.op.kind == KIND_ENQUEUE && !result.hold));
    trace = '0;
    trace.kind = result.op.kind;
    trace.meter = result.op.meter;
    trace.check_time = result.op.check_time;
    trace.sum = result.sum;
    if (result.op.kind == KIND_SWEEP) begin
      trace.granule = result.new_granule;
      trace.verdict = VERDICT_PASS;
    end else begin
      trace.granule = result.eval_granule;
      trace.count   = result.count;
      trace.index   = result.index;
      trace.verdict = result.verdict;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Head checks accepted and not yet answered
  logic [7:0] checks_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_open <= '0;
    end else begin
      checks_open <= checks_open + 8'(check_req_valid && check_req_ready) - 8'(check_rsp_valid);
    end
  end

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

  a_check_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_req_valid && !check_req_ready |=> check_req_valid && $stable(
      check_req
  ));

  a_answer_only_open_checks :
  assert property (@(posedge clk) disable iff (!rst_n) check_rsp_valid |-> checks_open != '0);

  // Both lane queues full, and one check issued in each of the ten cycles
  // from an issue to its answer
  a_open_checks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) checks_open <= 8'(2 * HEAD_DEPTH + 10));

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= (QUEUE_W + 1)'(QUEUE_DEPTH));

  a_head_select_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_head_select == QUEUE_DEPTH'(1) << queue_head);

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && discard_valid));

  a_fill_keep_apart :
  assert property (@(posedge clk) disable iff (!rst_n) queue_keep == ~queue_fill);

  // The filled slot is free, so no result lands on it
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    enqueue_result |-> !queue_fill[result.op.slot]);

  a_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    enqueue_result |-> !queue_decided[result.op.slot]);

  a_table_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |-> tbl_req.valid);

  a_closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !in_ready && !check_req_ready && !out_valid && !discard_valid);

  a_loss_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    loss_count[0] <= 3'(LOSS_LIMIT) && loss_count[1] <= 3'(LOSS_LIMIT));
`endif

endmodule
