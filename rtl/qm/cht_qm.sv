// =============================================================================
// cht_qm.sv : queue manager, descriptor pool and queue paths
// =============================================================================

module cht_qm
  import cht_pkg::*;
  import cht_qm_pkg::*;
#(
    parameter  cht_cfg_t CFG       = CHT_LARGE,
    parameter  type      enq_t     = cht_enq_t,
    parameter  type      discard_t = cht_discard_t,
    parameter  type      job_t     = cht_job_t,
    parameter  type      rdreq_t   = cht_rdreq_t,
    parameter  type      dequeue_t = cht_dequeue_t,
    localparam int       NUM_TQ    = tx_queues(CFG)
) (
    input  logic     clk,
    input  logic     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer thresholds
    input  cht_csr_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  time_t    now,
    output logic     init_done,
    output count_t   free_count,

    // Enqueue records from the filter
    input  logic enq_valid,
    output logic enq_ready,
    input  enq_t enq,

    // Refused and expired frames
    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard,

    // Calendar
    output logic            cal_update_valid,
    output cht_cal_update_t cal_update,
    input  logic            cal_pop_valid,
    output logic            cal_pop_ready,
    input  cht_cal_pop_t    cal_pop,
    input  logic            release_valid,
    output logic            release_ready,
    input  cht_release_t    release_entry,

    // Transmission selection
    output logic        [NUM_TQ-1:0] tq_nonempty,
    output cht_tx_rec_t [NUM_TQ-1:0] tq_head,
    input  logic                     dequeue_valid,
    output logic                     dequeue_ready,
    input  dequeue_t                 dequeue,

    // Frames in flight per port and channel
    input  logic [CFG.ports-1:0][CHANNELS-1:0] frame_sent,
    output logic [CFG.ports-1:0][CHANNELS-1:0] port_allow,

    // Editors and packet buffer
    output logic   job_valid,
    input  logic   job_ready,
    output job_t   job,
    output logic   rdreq_valid,
    input  logic   rdreq_ready,
    output rdreq_t rdreq,

    // Admission decisions for statistics and the bank swap
    output logic             admit_valid,
    output cht_admit_event_t admit,

    // Table bus
    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp
);

  localparam int DEPTH = CFG.descriptors;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PORT_BITS = $clog2(CFG.ports);
  localparam int TQ_BITS = $clog2(NUM_TQ);
  localparam int QUEUE_DEPTH = 2;
  localparam int OUTPUT_DEPTH = 4;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int OUTPUT_CNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int PORT_FRAMES = 8;  // jobs that one editor holds
  localparam int PORT_FRAMES_W = $clog2(PORT_FRAMES + 1);

  typedef logic [ADDR_W-1:0] desc_address_t;

  // ===========================================================================
  // Slot phase and initialization
  // ===========================================================================

  logic phase;
  logic free_list_ready;
  logic admit_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  assign init_done = free_list_ready && admit_ready;

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic         enq_fire;
  logic         decision_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // meter, regulator and damper fields
  enq_t         decision_enq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         decision_admit;
  drop_reason_e decision_reason;
  pool_e        decision_pool;
  logic         table_hold;

  logic         free_valid;
  desc_id_t     free_id;
  cht_qm_free_t free_entry;

  desc_id_t     alloc_id;

  assign enq_fire = enq_valid && enq_ready;

  cht_qm_admit #(
      .CFG  (CFG),
      .enq_t(enq_t)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .buffer         (csr.buffer),
      .init_done      (admit_ready),
      .enq_fire       (enq_fire),
      .enq            (enq),
      .decision_valid (decision_valid),
      .decision_enq   (decision_enq),
      .decision_admit (decision_admit),
      .decision_reason(decision_reason),
      .decision_pool  (decision_pool),
      .free_available (free_count != '0),
      .free_valid     (free_valid),
      .free_entry     (free_entry),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .table_hold     (table_hold)
  );

  cht_qm_free_list #(
      .CFG(CFG)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .init_done (free_list_ready),
      .free_count(free_count),
      .alloc     (decision_admit),
      .alloc_id  (alloc_id),
      .free_valid(free_valid),
      .free_id   (free_id)
  );

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================

  cht_qm_desc_t  new_desc;
  logic          desc_enable;
  logic          desc_write;
  desc_address_t desc_address;
  cht_qm_desc_t  desc_rdata;

  logic          read_expiry;
  logic          read_dequeue;
  desc_id_t      expiry_id;
  logic          expiry_waiting;
  cht_tx_rec_t   popped_head;
  edit_mode_t    popped_head_mode;
  logic          popped_head_channel;
  logic          popped_waiting;

  always_comb begin
    new_desc.handle        = decision_enq.desc.handle;
    new_desc.stream_valid  = decision_enq.desc.stream_valid;
    new_desc.stream        = decision_enq.desc.stream;
    new_desc.egress_port   = decision_enq.desc.egress_port;
    new_desc.shaped        = decision_enq.shaped;
    new_desc.latency_class = decision_enq.shaped ? decision_enq.latency_class : '0;
    new_desc.traffic_class = decision_enq.traffic_class;
    new_desc.pool          = decision_pool;
  end

  // Expired heads go first, they are rare and hold a calendar credit
  assign read_expiry  = phase && expiry_waiting;
  assign read_dequeue = phase && !expiry_waiting && popped_waiting;

  always_comb begin
    desc_enable  = decision_admit || read_expiry || read_dequeue;
    desc_write   = decision_admit;
    desc_address = desc_address_t'(alloc_id);
    if (read_expiry) begin
      desc_address = desc_address_t'(expiry_id);
    end else if (read_dequeue) begin
      desc_address = desc_address_t'(popped_head.id);
    end
  end

  cht_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH($bits(cht_qm_desc_t))
  ) u_descriptors (
      .clk    (clk),
      .enable (desc_enable),
      .write  (desc_write),
      .address(desc_address),
      .wdata  (new_desc),
      .rdata  (desc_rdata)
  );

  // ===========================================================================
  // Decision outputs
  // ===========================================================================

  logic                             refusal_push;
  logic                             refusal_ready;
  discard_t                         refusal;
  logic                             refusal_valid;
  logic                             refusal_out_ready;
  discard_t                         refusal_out;
  logic           [QUEUE_CNT_W-1:0] refusal_count;

  cht_qm_append_t                   unshaped_append;
  logic                             unshaped_push;
  logic                             unshaped_push_ready;
  logic                             unshaped_valid;
  logic                             unshaped_ready;
  cht_qm_append_t                   unshaped_out;
  logic           [QUEUE_CNT_W-1:0] unshaped_count;

  always_comb begin
    refusal              = '0;
    refusal.handle       = decision_enq.desc.handle;
    refusal.stream_valid = decision_enq.desc.stream_valid;
    refusal.stream       = decision_enq.desc.stream;
    refusal.reason       = decision_reason;
  end

  assign refusal_push = decision_valid && !decision_admit;

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(discard_t)
  ) u_refusals (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (refusal_push),
      .in_ready (refusal_ready),
      .in_data  (refusal),
      .out_valid(refusal_valid),
      .out_ready(refusal_out_ready),
      .out_data (refusal_out),
      .count    (refusal_count)
  );

  always_comb begin
    unshaped_append.tq = tq_t'({decision_enq.desc.egress_port, decision_enq.traffic_class});
    unshaped_append.rec.id = alloc_id;
    unshaped_append.rec.t1 = now;
    unshaped_append.rec.length = decision_enq.desc.length;
    unshaped_append.rec.marked = decision_enq.marked;
    unshaped_append.rec.tag_present = decision_enq.desc.tag_present;
  end

  assign unshaped_push = decision_admit && !decision_enq.shaped;

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(cht_qm_append_t)
  ) u_unshaped (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (unshaped_push),
      .in_ready (unshaped_push_ready),
      .in_data  (unshaped_append),
      .out_valid(unshaped_valid),
      .out_ready(unshaped_ready),
      .out_data (unshaped_out),
      .count    (unshaped_count)
  );

  // Room for this enqueue and the one being decided in this cycle
  assign enq_ready = init_done && !phase && !table_hold &&
                     (32'(unshaped_count) + 32'(decision_valid) < QUEUE_DEPTH) &&
                     (32'(refusal_count) + 32'(decision_valid) < QUEUE_DEPTH);

  // ===========================================================================
  // Shaper queues
  // ===========================================================================

  cht_head_t       new_head;
  sq_t             enqueue_sq;
  logic            expire_valid;
  desc_id_t        expire_id;
  logic            pop_fire;
  logic      [1:0] expiry_outstanding;

  always_comb begin
    new_head.id = alloc_id;
    new_head.key = decision_enq.eligibility;
    new_head.length = decision_enq.desc.length;
    new_head.traffic_class = decision_enq.traffic_class;
    new_head.marked = decision_enq.marked;
    new_head.tag_present = decision_enq.desc.tag_present;
    new_head.check = decision_enq.hold;
    new_head.meter = decision_enq.meter;
    new_head.deadline = decision_enq.deadline;
    enqueue_sq = sq_t'({
      decision_enq.desc.egress_port[PORT_BITS-1:0],
      decision_enq.desc.ingress_port[PORT_BITS-1:0],
      decision_enq.latency_class
    });
  end

  assign cal_pop_ready = init_done && phase && (expiry_outstanding < 2'd2);
  assign pop_fire      = cal_pop_valid && cal_pop_ready;

  cht_qm_shaper #(
      .CFG(CFG)
  ) u_shaper (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .enqueue_lookup(decision_valid && decision_enq.shaped),
      .enqueue_sq    (enqueue_sq),
      .enqueue_valid (decision_admit && decision_enq.shaped),
      .enqueue_head  (new_head),
      .pop_valid     (pop_fire),
      .pop           (cal_pop),
      .update_valid  (cal_update_valid),
      .update        (cal_update),
      .expire_valid  (expire_valid),
      .expire_id     (expire_id)
  );

  // ===========================================================================
  // Admission events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid <= 1'b0;
    end else begin
      admit_valid <= decision_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decision_valid) begin
      admit.admitted     <= decision_admit;
      admit.bank         <= decision_enq.bank;
      admit.stream_valid <= decision_enq.desc.stream_valid;
      admit.stream       <= decision_enq.desc.stream;
      admit.shaped       <= decision_enq.shaped;
      admit.sq           <= decision_enq.shaped ? enqueue_sq : '0;
      admit.tq           <= tq_t'({decision_enq.desc.egress_port, decision_enq.traffic_class});
      admit.length       <= decision_enq.desc.length;
      admit.marked       <= decision_enq.marked;
    end
  end

  // ===========================================================================
  // Transmission queues
  // ===========================================================================

  logic                           txq_dequeue_valid;
  logic                           txq_dequeue_ready;
  logic                           dequeue_room;
  logic                           shaped_ready;
  logic                           popped_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the record names the descriptor
  tq_t                            popped_tq;
  /* verilator lint_on UNUSEDSIGNAL */
  cht_tx_rec_t                    popped_rec;
  tq_t                            release_tq;
  cht_tx_rec_t                    release_rec;
  port_t                          release_port;

  logic        [OUTPUT_CNT_W-1:0] job_outstanding;
  logic        [OUTPUT_CNT_W-1:0] rdreq_outstanding;

  assign release_port = port_t'(release_entry.sq >> (PORT_BITS + LC_W));
  assign release_tq = tq_t'({release_port, release_entry.head.traffic_class});
  assign release_rec.id = release_entry.head.id;
  assign release_rec.t1 = release_entry.head.key;
  assign release_rec.length = release_entry.head.length;
  assign release_rec.marked = release_entry.head.marked;
  assign release_rec.tag_present = release_entry.head.tag_present;
  assign release_ready = init_done && shaped_ready;

  assign dequeue_room      = init_done &&
                             (job_outstanding < OUTPUT_CNT_W'(OUTPUT_DEPTH)) &&
                             (rdreq_outstanding < OUTPUT_CNT_W'(OUTPUT_DEPTH));
  assign txq_dequeue_valid = dequeue_valid && dequeue_room;
  assign dequeue_ready = txq_dequeue_ready && dequeue_room;

  cht_qm_txq #(
      .CFG(CFG)
  ) u_txq (
      .clk           (clk),
      .rst_n         (rst_n),
      .shaped_valid  (release_valid && init_done),
      .shaped_ready  (shaped_ready),
      .shaped_tq     (release_tq),
      .shaped_rec    (release_rec),
      .unshaped_valid(unshaped_valid),
      .unshaped_ready(unshaped_ready),
      .unshaped_tq   (unshaped_out.tq),
      .unshaped_rec  (unshaped_out.rec),
      .tq_nonempty   (tq_nonempty),
      .tq_head       (tq_head),
      .dequeue_valid (txq_dequeue_valid),
      .dequeue_ready (txq_dequeue_ready),
      .dequeue_tq    (tq_t'({dequeue.port, dequeue.traffic_class})),
      .popped_valid  (popped_valid),
      .popped_tq     (popped_tq),
      .popped_rec    (popped_rec)
  );

  // ===========================================================================
  // Frames in flight per port and channel
  // ===========================================================================
  // The jobs of all ports share one output queue, whose head waits for the
  // editor of its own port and channel. Each channel is therefore held to as
  // many frames between dequeue and the end of transmission as its editor can
  // queue, so the editor of the head always has room and a stalled MAC
  // channel stops only itself.

  logic [CFG.ports-1:0][CHANNELS-1:0][PORT_FRAMES_W-1:0] port_frames;
  logic                                                  dequeue_fire;

  assign dequeue_fire = dequeue_valid && dequeue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_frames <= '0;
    end else begin
      for (int port = 0; port < CFG.ports; port++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          port_frames[port][channel] <= port_frames[port][channel]
              + PORT_FRAMES_W'(dequeue_fire && 32'(dequeue.port) == port
                               && 32'(dequeue.channel) == channel)
              - PORT_FRAMES_W'(frame_sent[port][channel]);
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < CFG.ports; port++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        port_allow[port][channel] = init_done
            && (port_frames[port][channel] < PORT_FRAMES_W'(PORT_FRAMES));
      end
    end
  end

  // ===========================================================================
  // Popped frames and expired heads
  // ===========================================================================

  typedef struct packed {
    logic        channel;
    edit_mode_t  edit_mode;
    cht_tx_rec_t rec;
  } popped_entry_t;

  logic          popped_push_ready;
  logic          expiry_push_ready;
  edit_mode_t    dequeue_mode;
  logic          dequeue_channel;
  popped_entry_t popped_entry;
  popped_entry_t popped_out;

  // The queues pop a record in the cycle after the dequeue, so the mode
  // and channel of the request are held for that cycle
  always_ff @(posedge clk) begin
    if (dequeue_fire) begin
      dequeue_mode    <= dequeue.edit_mode;
      dequeue_channel <= dequeue.channel;
    end
  end

  assign popped_entry.channel   = dequeue_channel;
  assign popped_entry.edit_mode = dequeue_mode;
  assign popped_entry.rec       = popped_rec;
  assign popped_head            = popped_out.rec;
  assign popped_head_mode       = popped_out.edit_mode;
  assign popped_head_channel    = popped_out.channel;

  // Queues below are sized by credits, so their fill levels are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  cht_fifo #(
      .DEPTH (OUTPUT_DEPTH),
      .data_t(popped_entry_t)
  ) u_popped (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (popped_valid),
      .in_ready (popped_push_ready),
      .in_data  (popped_entry),
      .out_valid(popped_waiting),
      .out_ready(read_dequeue),
      .out_data (popped_out),
      .count    ()
  );

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(desc_id_t)
  ) u_expired (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (expire_valid),
      .in_ready (expiry_push_ready),
      .in_data  (expire_id),
      .out_valid(expiry_waiting),
      .out_ready(read_expiry),
      .out_data (expiry_id),
      .count    ()
  );

  // ===========================================================================
  // Descriptor read results
  // ===========================================================================

  logic        result_valid;
  logic        result_expiry;
  cht_tx_rec_t result_rec;
  edit_mode_t  result_mode;
  logic        result_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= read_expiry || read_dequeue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_expiry || read_dequeue) begin
      result_expiry  <= read_expiry;
      result_rec     <= popped_head;
      result_mode    <= popped_head_mode;
      result_channel <= popped_head_channel;
      if (read_expiry) begin
        result_rec.id <= expiry_id;
      end
    end
  end

  job_t     new_job;
  rdreq_t   new_rdreq;
  discard_t expiry_discard;
  logic     job_push;
  logic     job_push_ready;
  logic     rdreq_push_ready;
  logic     expiry_discard_push;
  logic     expiry_discard_ready;
  logic     expiry_out_valid;
  logic     expiry_out_ready;
  discard_t expiry_out;

  always_comb begin
    new_job                     = '0;
    new_job.port                = desc_rdata.egress_port;
    new_job.handle              = desc_rdata.handle;
    new_job.length              = result_rec.length;
    new_job.t1                  = result_rec.t1;
    new_job.tag_present         = result_rec.tag_present;
    new_job.edit_mode           = result_mode;
    new_job.marked              = result_rec.marked;
    new_job.shaped              = desc_rdata.shaped;
    new_job.latency_class       = desc_rdata.latency_class;
    new_job.traffic_class       = desc_rdata.traffic_class;
    new_job.stream_valid        = desc_rdata.stream_valid;
    new_job.stream              = desc_rdata.stream;
    new_job.channel             = result_channel;

    new_rdreq                   = '0;
    new_rdreq.port              = desc_rdata.egress_port;
    new_rdreq.handle            = desc_rdata.handle;
    new_rdreq.length            = result_rec.length;
    new_rdreq.channel           = result_channel;

    expiry_discard              = '0;
    expiry_discard.handle       = desc_rdata.handle;
    expiry_discard.stream_valid = desc_rdata.stream_valid;
    expiry_discard.stream       = desc_rdata.stream;
    expiry_discard.reason       = DROP_HEAD_EXPIRY;
  end

  assign job_push            = result_valid && !result_expiry;
  assign expiry_discard_push = result_valid && result_expiry;

  cht_fifo #(
      .DEPTH (OUTPUT_DEPTH),
      .data_t(job_t)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_push_ready),
      .in_data  (new_job),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (job),
      .count    ()
  );

  cht_fifo #(
      .DEPTH (OUTPUT_DEPTH),
      .data_t(rdreq_t)
  ) u_rdreqs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (rdreq_push_ready),
      .in_data  (new_rdreq),
      .out_valid(rdreq_valid),
      .out_ready(rdreq_ready),
      .out_data (rdreq),
      .count    ()
  );

  cht_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(discard_t)
  ) u_expiry_discards (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (expiry_discard_push),
      .in_ready (expiry_discard_ready),
      .in_data  (expiry_discard),
      .out_valid(expiry_out_valid),
      .out_ready(expiry_out_ready),
      .out_data (expiry_out),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Credits over the whole path from dequeue to the output queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_outstanding    <= '0;
      rdreq_outstanding  <= '0;
      expiry_outstanding <= '0;
    end else begin
      job_outstanding <= job_outstanding
          + OUTPUT_CNT_W'(dequeue_valid && dequeue_ready)
          - OUTPUT_CNT_W'(job_valid && job_ready);
      rdreq_outstanding <= rdreq_outstanding
          + OUTPUT_CNT_W'(dequeue_valid && dequeue_ready)
          - OUTPUT_CNT_W'(rdreq_valid && rdreq_ready);
      expiry_outstanding <= expiry_outstanding
          + 2'(pop_fire && cal_pop.drop)
          - 2'(expiry_out_valid && expiry_out_ready);
    end
  end

  // ===========================================================================
  // Free
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      free_id                  <= result_rec.id;
      free_entry.stream_valid  <= desc_rdata.stream_valid;
      free_entry.stream        <= desc_rdata.stream;
      free_entry.port          <= desc_rdata.egress_port;
      free_entry.traffic_class <= desc_rdata.traffic_class;
      free_entry.pool          <= desc_rdata.pool;
    end
  end

  // ===========================================================================
  // Discard merge
  // ===========================================================================

  localparam int DISCARD_SOURCES = 2;

  logic     [DISCARD_SOURCES-1:0] merge_valid;
  logic     [DISCARD_SOURCES-1:0] merge_ready;
  discard_t [DISCARD_SOURCES-1:0] merge_data;

  assign merge_valid       = {expiry_out_valid, refusal_valid};
  assign merge_data        = {expiry_out, refusal_out};
  assign refusal_out_ready = merge_ready[0];
  assign expiry_out_ready  = merge_ready[1];

  cht_stream_mux #(
      .SOURCES(DISCARD_SOURCES),
      .data_t (discard_t)
  ) u_discard_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_valid),
      .in_ready (merge_ready),
      .in_data  (merge_data),
      .out_valid(discard_valid),
      .out_ready(discard_ready),
      .out_data (discard)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Queues sized by credits never refuse a push
  a_refusal_room :
  assert property (@(posedge clk) disable iff (!rst_n) !refusal_push || refusal_ready);

  a_unshaped_room :
  assert property (@(posedge clk) disable iff (!rst_n) !unshaped_push || unshaped_push_ready);

  a_popped_room :
  assert property (@(posedge clk) disable iff (!rst_n) !popped_valid || popped_push_ready);

  a_expiry_room :
  assert property (@(posedge clk) disable iff (!rst_n) !expire_valid || expiry_push_ready);

  a_output_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !job_push || (job_push_ready && rdreq_push_ready));

  a_expiry_discard_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !expiry_discard_push || expiry_discard_ready);

  a_popped_after_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) popped_valid |-> $past(dequeue_fire));

  a_dequeue_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dequeue_fire || port_allow[PORT_BITS'(dequeue.port)][dequeue.channel]);

  // A channel never sends more frames than it dequeued
  logic [CFG.ports-1:0][CHANNELS-1:0] channel_holds_frame;

  always_comb begin
    for (int port = 0; port < CFG.ports; port++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        channel_holds_frame[port][channel] = (port_frames[port][channel] != '0);
      end
    end
  end

  a_frame_sent_dequeued :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_sent & ~channel_holds_frame) == '0);

  a_port_frames_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dequeue_fire
    || port_frames[PORT_BITS'(dequeue.port)][dequeue.channel] < PORT_FRAMES_W'(PORT_FRAMES));

  a_dequeue_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dequeue_valid && dequeue_ready) ||
    tq_nonempty[TQ_BITS'({dequeue.port, dequeue.traffic_class})]);

  // Valid/ready holds, against a copy of last cycle's stall and data
  logic     enq_stalled;
  logic     discard_stalled;
  logic     job_stalled;
  logic     rdreq_stalled;
  enq_t     enq_last;
  discard_t discard_last;
  job_t     job_last;
  rdreq_t   rdreq_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_stalled     <= 1'b0;
      discard_stalled <= 1'b0;
      job_stalled     <= 1'b0;
      rdreq_stalled   <= 1'b0;
    end else begin
      enq_stalled     <= enq_valid && !enq_ready;
      discard_stalled <= discard_valid && !discard_ready;
      job_stalled     <= job_valid && !job_ready;
      rdreq_stalled   <= rdreq_valid && !rdreq_ready;
    end
  end

  always_ff @(posedge clk) begin
    enq_last     <= enq;
    discard_last <= discard;
    job_last     <= job;
    rdreq_last   <= rdreq;
  end

  a_enq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enq_stalled || (enq_valid && enq == enq_last));

  a_discard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !discard_stalled || (discard_valid && discard == discard_last));

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !job_stalled || (job_valid && job == job_last));

  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rdreq_stalled || (rdreq_valid && rdreq == rdreq_last));

  a_no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done || !(enq_ready || cal_pop_ready || release_ready || dequeue_ready));

  // Ownership of every descriptor, tracked from allocations and frees only
  logic   shadow_held       [DEPTH];
  count_t shadow_held_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < DEPTH; index++) begin
        shadow_held[index] <= 1'b0;
      end
      shadow_held_count <= '0;
    end else begin
      if (decision_admit) begin
        shadow_held[desc_address_t'(alloc_id)] <= 1'b1;
      end
      if (free_valid) begin
        shadow_held[desc_address_t'(free_id)] <= 1'b0;
      end
      shadow_held_count <= shadow_held_count + COUNT_W'(decision_admit) - COUNT_W'(free_valid);
    end
  end

  // Each check reads one bit formed here. Verilator otherwise folds the map
  // read into the assertion and copies the whole map each time step to
  // sample it, and the public attribute keeps it from doing so.
  logic allocated_held /* verilator public_flat_rd */;
  logic freed_held     /* verilator public_flat_rd */;

  always_comb begin
    allocated_held = shadow_held[desc_address_t'(alloc_id)];
    freed_held     = shadow_held[desc_address_t'(free_id)];
  end

  a_alloc_free_only :
  assert property (@(posedge clk) disable iff (!rst_n) !decision_admit || !allocated_held);

  a_free_held_only :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || freed_held);

  a_pool_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done || (free_count + shadow_held_count == COUNT_W'(DEPTH)));
`endif

endmodule
