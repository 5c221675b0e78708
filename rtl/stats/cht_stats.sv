// =============================================================================
// cht_stats.sv : per-stream and per-queue statistics tables
// =============================================================================

module cht_stats
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_LARGE,
    parameter type      admit_t   = cht_admit_event_t,
    parameter type      discard_t = cht_discard_t,
    parameter type      job_t     = cht_job_t
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // Events seen at the top, one-cycle pulses. Only the counted fields of
    // the records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     admit_valid,
    input admit_t   admit,
    input logic     drop_valid,
    input discard_t drop,
    input logic     release_valid,
    input sq_t      release_sq,
    input logic     late_valid,
    input sq_t      late_sq,
    input logic     recheck_valid,
    input sq_t      recheck_sq,
    input logic     job_valid,
    input job_t     job,

    // Table bus, the bank field has no meaning here
    input  cht_tbl_req_t tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output cht_tbl_rsp_t tbl_rsp
);

  // ===========================================================================
  // Sizes and layout
  // ===========================================================================

  localparam int STREAMS = CFG.streams;
  localparam int SHAPER_QUEUES = shaper_queues(CFG);
  localparam int TX_QUEUES = tx_queues(CFG);
  localparam int CLEAR_CYCLES = (STREAMS > SHAPER_QUEUES) ? STREAMS : SHAPER_QUEUES;
  localparam int CLEAR_W = $clog2(CLEAR_CYCLES);
  localparam int STREAM_INDEX_W = $clog2(STREAMS);
  localparam int SQ_INDEX_W = $clog2(SHAPER_QUEUES);
  localparam int TQ_INDEX_W = $clog2(TX_QUEUES);
  localparam int PORT_INDEX_W = $clog2(CFG.ports);

  // Entry fields
  localparam int FRAMES_W = 32;
  localparam int ADMIT_BYTES_W = 40;
  localparam int MARKED_W = 28;
  localparam int DROPPED_W = 28;
  localparam int SQ_COUNT_W = 32;
  localparam int TQ_BYTES_W = 48;

  localparam int ADMIT_W = FRAMES_W + ADMIT_BYTES_W + MARKED_W;
  localparam int TQ_W_ENTRY = FRAMES_W + TQ_BYTES_W;

  localparam logic [23:0] ADMIT_FIELDS = {8'(MARKED_W), 8'(ADMIT_BYTES_W), 8'(FRAMES_W)};
  localparam logic [15:0] TQ_FIELDS = {8'(TQ_BYTES_W), 8'(FRAMES_W)};

  // Paths, one per event source
  localparam int P_ADMIT = 0;
  localparam int P_DROP = 1;
  localparam int P_ENQUEUE = 2;
  localparam int P_RELEASE = 3;
  localparam int P_LATE = 4;
  localparam int P_RECHECK = 5;
  localparam int P_DEQUEUE = 6;
  localparam int PATHS = 7;

  // ===========================================================================
  // Clearing after reset
  // ===========================================================================

  logic               clearing;
  logic [CLEAR_W-1:0] clear_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing    <= 1'b1;
      clear_index <= '0;
      init_done   <= 1'b0;
    end else begin
      if (clearing) begin
        clear_index <= clear_index + 1'b1;
        if (32'(clear_index) == CLEAR_CYCLES - 1) begin
          clearing <= 1'b0;
        end
      end
      init_done <= !clearing;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  logic                  admit_count;
  logic                  drop_count;
  logic                  enqueue_count;
  logic                  dequeue_count;
  logic [   ADMIT_W-1:0] admit_increment;
  logic [TQ_W_ENTRY-1:0] dequeue_increment;
  logic [TQ_INDEX_W-1:0] dequeue_index;

  assign admit_count   = admit_valid && admit.admitted && admit.stream_valid &&
                         32'(admit.stream) < STREAMS;
  assign enqueue_count = admit_valid && admit.admitted && admit.shaped;
  assign drop_count = drop_valid && drop.stream_valid && 32'(drop.stream) < STREAMS;
  assign dequeue_count = job_valid;

  assign admit_increment = {MARKED_W'(admit.marked), ADMIT_BYTES_W'(admit.length), FRAMES_W'(1)};
  assign dequeue_increment = {TQ_BYTES_W'(job.length), FRAMES_W'(1)};
  assign dequeue_index = {job.port[PORT_INDEX_W-1:0], job.traffic_class};

  // ===========================================================================
  // Table requests
  // ===========================================================================

  logic                  busy;
  logic                  take;
  logic [     PATHS-1:0] path_used;
  logic [     PATHS-1:0] path_waiting;
  logic [     PATHS-1:0] path_done;
  logic [     PATHS-1:0] path_idle;

  logic [   ADMIT_W-1:0] admit_rdata;
  logic [ DROPPED_W-1:0] drop_rdata;
  logic [SQ_COUNT_W-1:0] enqueue_rdata;
  logic [SQ_COUNT_W-1:0] release_rdata;
  logic [SQ_COUNT_W-1:0] late_rdata;
  logic [SQ_COUNT_W-1:0] recheck_rdata;
  logic [TQ_W_ENTRY-1:0] dequeue_rdata;

  logic [TBL_DATA_W-1:0] gathered;

  always_comb begin
    path_used = '0;
    unique case (tbl_req.table_id)
      TBL_STAT_ADMIT: begin
        path_used[P_ADMIT] = 1'b1;
        path_used[P_DROP]  = 1'b1;
      end
      TBL_STAT_SQ: begin
        path_used[P_ENQUEUE] = 1'b1;
        path_used[P_RELEASE] = 1'b1;
        path_used[P_LATE]    = 1'b1;
        path_used[P_RECHECK] = 1'b1;
      end
      TBL_STAT_TQ: path_used[P_DEQUEUE] = 1'b1;
      default:     path_used = '0;
    endcase
  end

  assign take = tbl_req.valid && |path_used && !busy && init_done && &path_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      path_waiting <= '0;
      tbl_rsp      <= '0;
    end else begin
      tbl_rsp <= '0;
      if (take) begin
        busy         <= 1'b1;
        path_waiting <= path_used;
      end else if (busy && !tbl_rsp.done) begin
        path_waiting <= path_waiting & ~path_done;
        if ((path_waiting & ~path_done) == '0) begin
          tbl_rsp.done  <= 1'b1;
          tbl_rsp.rdata <= tbl_req.write ? '0 : gathered;
        end
      end
      // Held through the done cycle, where the request is still valid
      if (tbl_rsp.done) begin
        busy <= 1'b0;
      end
    end
  end

  // Results are held by the paths until their next operation
  always_comb begin
    gathered = '0;
    unique case (tbl_req.table_id)
      TBL_STAT_ADMIT: gathered = {drop_rdata, admit_rdata};
      TBL_STAT_SQ:    gathered = {recheck_rdata, late_rdata, release_rdata, enqueue_rdata};
      TBL_STAT_TQ:    gathered = TBL_DATA_W'(dequeue_rdata);
      default:        gathered = '0;
    endcase
  end

  // ===========================================================================
  // Per-stream paths
  // ===========================================================================

  cht_stats_path #(
      .ENTRIES(STREAMS),
      .WIDTH  (ADMIT_W),
      .FIELDS (3),
      .FIELD_W(ADMIT_FIELDS),
      .LANES  (2)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing),
      .clear_index    (STREAM_INDEX_W'(clear_index)),
      .event_valid    (admit_count),
      .event_index    (STREAM_INDEX_W'(admit.stream)),
      .event_increment(admit_increment),
      .op_start       (take && path_used[P_ADMIT]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[ADMIT_W-1:0]),
      .op_idle        (path_idle[P_ADMIT]),
      .op_done        (path_done[P_ADMIT]),
      .op_rdata       (admit_rdata)
  );

  cht_stats_path #(
      .ENTRIES(STREAMS),
      .WIDTH  (DROPPED_W),
      .FIELDS (1),
      .FIELD_W(8'(DROPPED_W)),
      .LANES  (3)
  ) u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing),
      .clear_index    (STREAM_INDEX_W'(clear_index)),
      .event_valid    (drop_count),
      .event_index    (STREAM_INDEX_W'(drop.stream)),
      .event_increment(DROPPED_W'(1)),
      .op_start       (take && path_used[P_DROP]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[ADMIT_W+:DROPPED_W]),
      .op_idle        (path_idle[P_DROP]),
      .op_done        (path_done[P_DROP]),
      .op_rdata       (drop_rdata)
  );

  // ===========================================================================
  // Per-shaper-queue paths
  // ===========================================================================

  cht_stats_path #(
      .ENTRIES(SHAPER_QUEUES),
      .WIDTH  (SQ_COUNT_W),
      .FIELDS (1),
      .FIELD_W(8'(SQ_COUNT_W)),
      .LANES  (2)
  ) u_enqueue (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing && 32'(clear_index) < SHAPER_QUEUES),
      .clear_index    (SQ_INDEX_W'(clear_index)),
      .event_valid    (enqueue_count),
      .event_index    (SQ_INDEX_W'(admit.sq)),
      .event_increment(SQ_COUNT_W'(1)),
      .op_start       (take && path_used[P_ENQUEUE]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[0+:SQ_COUNT_W]),
      .op_idle        (path_idle[P_ENQUEUE]),
      .op_done        (path_done[P_ENQUEUE]),
      .op_rdata       (enqueue_rdata)
  );

  cht_stats_path #(
      .ENTRIES(SHAPER_QUEUES),
      .WIDTH  (SQ_COUNT_W),
      .FIELDS (1),
      .FIELD_W(8'(SQ_COUNT_W)),
      .LANES  (3)
  ) u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing && 32'(clear_index) < SHAPER_QUEUES),
      .clear_index    (SQ_INDEX_W'(clear_index)),
      .event_valid    (release_valid),
      .event_index    (SQ_INDEX_W'(release_sq)),
      .event_increment(SQ_COUNT_W'(1)),
      .op_start       (take && path_used[P_RELEASE]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[SQ_COUNT_W+:SQ_COUNT_W]),
      .op_idle        (path_idle[P_RELEASE]),
      .op_done        (path_done[P_RELEASE]),
      .op_rdata       (release_rdata)
  );

  cht_stats_path #(
      .ENTRIES(SHAPER_QUEUES),
      .WIDTH  (SQ_COUNT_W),
      .FIELDS (1),
      .FIELD_W(8'(SQ_COUNT_W)),
      .LANES  (3)
  ) u_late (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing && 32'(clear_index) < SHAPER_QUEUES),
      .clear_index    (SQ_INDEX_W'(clear_index)),
      .event_valid    (late_valid),
      .event_index    (SQ_INDEX_W'(late_sq)),
      .event_increment(SQ_COUNT_W'(1)),
      .op_start       (take && path_used[P_LATE]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[2*SQ_COUNT_W+:SQ_COUNT_W]),
      .op_idle        (path_idle[P_LATE]),
      .op_done        (path_done[P_LATE]),
      .op_rdata       (late_rdata)
  );

  cht_stats_path #(
      .ENTRIES(SHAPER_QUEUES),
      .WIDTH  (SQ_COUNT_W),
      .FIELDS (1),
      .FIELD_W(8'(SQ_COUNT_W)),
      .LANES  (3)
  ) u_recheck (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing && 32'(clear_index) < SHAPER_QUEUES),
      .clear_index    (SQ_INDEX_W'(clear_index)),
      .event_valid    (recheck_valid),
      .event_index    (SQ_INDEX_W'(recheck_sq)),
      .event_increment(SQ_COUNT_W'(1)),
      .op_start       (take && path_used[P_RECHECK]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[3*SQ_COUNT_W+:SQ_COUNT_W]),
      .op_idle        (path_idle[P_RECHECK]),
      .op_done        (path_done[P_RECHECK]),
      .op_rdata       (recheck_rdata)
  );

  // ===========================================================================
  // Per-transmission-queue path
  // ===========================================================================

  cht_stats_path #(
      .ENTRIES(TX_QUEUES),
      .WIDTH  (TQ_W_ENTRY),
      .FIELDS (2),
      .FIELD_W(TQ_FIELDS),
      .LANES  (3)
  ) u_dequeue (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing && 32'(clear_index) < TX_QUEUES),
      .clear_index    (TQ_INDEX_W'(clear_index)),
      .event_valid    (dequeue_count),
      .event_index    (dequeue_index),
      .event_increment(dequeue_increment),
      .op_start       (take && path_used[P_DEQUEUE]),
      .op_write       (tbl_req.write),
      .op_index       (tbl_req.index),
      .op_wdata       (tbl_req.wdata[TQ_W_ENTRY-1:0]),
      .op_idle        (path_idle[P_DEQUEUE]),
      .op_done        (path_done[P_DEQUEUE]),
      .op_rdata       (dequeue_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_event_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !(admit_valid || drop_valid || release_valid || late_valid ||
                     recheck_valid || job_valid));

  a_done_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |-> tbl_req.valid);

  a_done_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ##[1:8] tbl_rsp.done);

  a_job_port_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(job.port) < CFG.ports);
`endif

endmodule
