// =============================================================================
// cht_qm_tb.sv : self-checking unit testbench of the queue manager
// =============================================================================

`timescale 1ns / 1ps

module cht_qm_tb;
  import cht_pkg::*;

`ifdef CHT_BUILD_SMALL
  localparam cht_cfg_t CFG = CHT_SMALL;
`else
  localparam cht_cfg_t CFG = CHT_LARGE;
`endif

  localparam int N = CFG.descriptors;
  localparam int PORTS = CFG.ports;
  localparam int STREAMS = CFG.streams;
  localparam int NUM_SQ = shaper_queues(CFG);
  localparam int NUM_TQ = tx_queues(CFG);
  localparam int PORT_BITS = $clog2(CFG.ports);
  localparam int KEY_BASE = 1000;

  // Expected outcome of one frame
  localparam int EXPECT_UNKNOWN = 0;
  localparam int EXPECT_ADMIT = 1;
  localparam int EXPECT_SHARE = 2;
  localparam int EXPECT_BUFFER = 3;

  // Pools of the admission model
  localparam int POOL_NONE = -1;
  localparam int POOL_CLASS = 0;
  localparam int POOL_PORT = 1;
  localparam int POOL_SHARED = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  cht_csr_t                      csr;
  time_t                         now;
  logic                          init_done;
  count_t                        free_count;
  logic                          enq_valid;
  logic                          enq_ready;
  cht_enq_t                      enq;
  logic                          discard_valid;
  logic                          discard_ready;
  cht_discard_t                  discard;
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
  cht_job_t                      job;
  logic                          rdreq_valid;
  logic                          rdreq_ready;
  cht_rdreq_t                    rdreq;
  cht_tbl_req_t                  tbl_req;
  cht_tbl_rsp_t                  tbl_rsp;
  logic                          admit_valid;
  cht_admit_event_t              admit;
  logic             [ PORTS-1:0][CHANNELS-1:0] frame_sent;
  logic             [ PORTS-1:0][CHANNELS-1:0] port_allow;

  cht_qm #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .now             (now),
      .init_done       (init_done),
      .free_count      (free_count),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .discard_valid   (discard_valid),
      .discard_ready   (discard_ready),
      .discard         (discard),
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
      .tbl_rsp         (tbl_rsp)
  );

  // ===========================================================================
  // Clock, time and bookkeeping
  // ===========================================================================

  int    cycle;
  int    checks;
  int    watchdog_limit;
  string test_name;
  int    seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  assign now = time_t'(cycle);

  task automatic fail(string message);
    $display("TEST FAILED cycle %0d: %s", cycle, message);
    $fatal(1);
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================

  typedef struct {
    cht_enq_t enq;
    int       accept_cycle;
    int       expect_outcome;
    int       pool;
    bit       accepted;
    bit       must_refuse;
    bit       admitted_seen;
    bit       refused;
    bit       done;
    bit       drop_planned;
    bit       expiry_expected;
    bit       event_seen;
    bit       event_admitted;
    int       id;
  } frame_t;

  frame_t frames       [      $];
  int     epoch_first;
  int     handle_owner [int];
  int     id_owner     [int];

  // Per queue lists of frame numbers in order
  int     sq_pending   [ NUM_SQ] [$];
  int     tq_pending   [ NUM_TQ] [$];

  int     stream_share [STREAMS];
  int     event_pending[      $];

  function automatic int sq_of(cht_enq_t e);
    return (int'(e.desc.egress_port) * PORTS + int'(e.desc.ingress_port)) * NUM_LC +
           int'(e.latency_class);
  endfunction

  function automatic int tq_of(cht_enq_t e);
    return int'(e.desc.egress_port) * NUM_TC + int'(e.traffic_class);
  endfunction

  function automatic int new_frame(int egress, int ingress, bit shaped, int latency_class,
                                   int unshaped_class, int stream, bit marked);
    frame_t f;
    int     serial;
    serial                  = frames.size();
    f                       = '{default: 0};
    f.enq                   = '0;
    f.enq.desc.stream_valid = (stream >= 0);
    f.enq.desc.stream       = stream_t'((stream >= 0) ? stream : $urandom_range(0, 4095));
    f.enq.desc.ingress_port = port_t'(ingress);
    f.enq.desc.egress_port  = port_t'(egress);
    f.enq.desc.pcp          = pcp_t'($urandom_range(0, 7));
    f.enq.desc.length       = len_t'($urandom_range(64, 1522));
    f.enq.desc.rx_time      = $urandom;
    f.enq.desc.proc_time    = time_t'(KEY_BASE + serial);
    f.enq.desc.handle       = handle_t'(serial);
    f.enq.desc.tag_present  = 1'($urandom_range(0, 1));
    f.enq.desc.tag_delay    = $urandom;
    f.enq.bank              = 1'b0;
    f.enq.shaped            = shaped;
    f.enq.latency_class     = shaped ? lc_t'(latency_class) : '0;
    f.enq.traffic_class     = shaped ? tc_t'(7 - latency_class) : tc_t'(unshaped_class);
    f.enq.meter_valid       = 1'($urandom_range(0, 1));
    f.enq.meter             = f.enq.meter_valid ? meter_t'($urandom) : '0;
    f.enq.share             = (stream >= 0) ? count_t'(stream_share[stream]) : '0;
    f.enq.marked            = marked;
    f.enq.eligibility       = time_t'(KEY_BASE + serial);
    f.enq.deadline          = $urandom;
    f.id                    = -1;
    f.pool                  = POOL_NONE;
    if (handle_owner.exists(serial % 65536)) begin
      $display("TEST FAILED handle reuse in one test");
      $fatal(1);
    end
    handle_owner[serial%65536] = serial;
    frames.push_back(f);
    return serial;
  endfunction

  // ===========================================================================
  // Admission model
  // ===========================================================================

  int model_occupancy[STREAMS];
  int model_class_reserved[PORTS][NUM_TC];
  int model_port_reserved[PORTS];
  int model_class_shared[PORTS][NUM_TC];
  int model_shared_used;
  int model_held;
  bit exact;

  task automatic model_clear();
    for (int s = 0; s < STREAMS; s++) model_occupancy[s] = 0;
    for (int p = 0; p < PORTS; p++) begin
      model_port_reserved[p] = 0;
      for (int c = 0; c < NUM_TC; c++) begin
        model_class_reserved[p][c] = 0;
        model_class_shared[p][c]   = 0;
      end
    end
    model_shared_used = 0;
    model_held        = 0;
  endtask

  function automatic longint threshold_of(longint shared_free, logic [3:0] alpha);
    int a;
    a = $signed(alpha);
    if (a >= 0) return shared_free << a;
    return shared_free >> (-a);
  endfunction

  // Decision of the specification, applied to the model counters
  task automatic model_decide(int serial);
    cht_enq_t        e;
    cht_buffer_csr_t b;
    int              p;
    int              c;
    int              s;
    longint          limit;
    longint          shared_free;
    int              pool;
    e    = frames[serial].enq;
    b    = csr.buffer[e.bank];
    p    = int'(e.desc.egress_port);
    c    = int'(e.traffic_class);
    s    = int'(e.desc.stream);
    pool = POOL_NONE;
    if (e.desc.stream_valid && e.share != 0 && model_occupancy[s] >= int'(e.share)) begin
      frames[serial].expect_outcome = EXPECT_SHARE;
      return;
    end
    limit = N;
    for (int q = 0; q < PORTS; q++) limit -= longint'(b.port_min[q]);
    for (int k = 0; k < NUM_TC; k++) limit -= longint'(PORTS) * longint'(b.class_min[k]);
    shared_free = limit - model_shared_used;
    if (shared_free < 0) shared_free = 0;
    if (!e.marked && model_class_reserved[p][c] < int'(b.class_min[c])) begin
      pool = POOL_CLASS;
    end else if (!e.marked && model_port_reserved[p] < int'(b.port_min[p])) begin
      pool = POOL_PORT;
    end else if (longint'(model_class_shared[p][c]) < threshold_of(
            shared_free, e.marked ? b.marked_alpha[c] : b.alpha[c]
        )) begin
      pool = POOL_SHARED;
    end
    if (pool == POOL_NONE || model_held >= N) begin
      frames[serial].expect_outcome = EXPECT_BUFFER;
      return;
    end
    frames[serial].expect_outcome = EXPECT_ADMIT;
    frames[serial].pool           = pool;
    model_held++;
    if (e.desc.stream_valid) model_occupancy[s]++;
    case (pool)
      POOL_CLASS: model_class_reserved[p][c]++;
      POOL_PORT:  model_port_reserved[p]++;
      default: begin
        model_class_shared[p][c]++;
        model_shared_used++;
      end
    endcase
  endtask

  task automatic model_free(int serial);
    cht_enq_t e;
    int       p;
    int       c;
    e = frames[serial].enq;
    p = int'(e.desc.egress_port);
    c = int'(e.traffic_class);
    if (frames[serial].pool == POOL_NONE) return;
    model_held--;
    if (e.desc.stream_valid) model_occupancy[int'(e.desc.stream)]--;
    case (frames[serial].pool)
      POOL_CLASS: model_class_reserved[p][c]--;
      POOL_PORT:  model_port_reserved[p]--;
      default: begin
        model_class_shared[p][c]--;
        model_shared_used--;
      end
    endcase
  endtask

  // ===========================================================================
  // Stimulus controls
  // ===========================================================================

  int enq_list[$];
  int enq_not_before[$];
  int enq_percent;
  int pop_percent;
  int release_delay_max;
  int dequeue_percent;
  int preempt_percent;
  int job_ready_percent;
  int rdreq_ready_percent;
  int discard_ready_percent;

  typedef struct {
    int sq;
    int not_before;
  } pop_script_t;

  pop_script_t pop_script[$];

  // ===========================================================================
  // Filter driver
  // ===========================================================================

  int enq_serial;
  bit enq_taken;
  bit pop_taken;
  bit release_taken;
  bit dequeue_taken;

  always @(negedge clk) begin
    if (!rst_n || enq_taken) begin
      enq_valid <= 1'b0;
      enq_taken = 1'b0;
    end else if (!enq_valid && enq_list.size() != 0 && cycle >= enq_not_before[0] && $urandom_range(
            0, 99
        ) < enq_percent) begin
      enq_serial = enq_list.pop_front();
      void'(enq_not_before.pop_front());
      enq       <= frames[enq_serial].enq;
      enq_valid <= 1'b1;
    end
  end

  // ===========================================================================
  // Calendar model
  // ===========================================================================

  bit        slot_valid         [NUM_SQ];
  bit        slot_busy          [NUM_SQ];
  cht_head_t slot_head          [NUM_SQ];
  int        slot_serial        [NUM_SQ];
  int        live_sqs           [     $];

  int        answer_due_cycle;
  int        answer_sq;
  int        answer_pop_cycle;
  int        answer_serial;
  int        pop_first_seen;
  int        enqueue_first_seen;

  typedef struct {
    int           serial;
    int           ready_cycle;
    cht_release_t entry;
  } staged_t;

  staged_t staged[$];

  function automatic int pick_pop_sq();
    int tries;  // random start
    if (pop_script.size() != 0) begin
      if (cycle >= pop_script[0].not_before && slot_valid[pop_script[0].sq] &&
          !slot_busy[pop_script[0].sq]) begin
        return pop_script[0].sq;
      end
      return -1;
    end
    if (live_sqs.size() == 0 || $urandom_range(0, 99) >= pop_percent) return -1;
    tries = $urandom_range(0, live_sqs.size() - 1);
    for (int step = 0; step < live_sqs.size(); step++) begin
      int candidate;
      candidate = live_sqs[(tries+step)%live_sqs.size()];
      if (slot_valid[candidate] && !slot_busy[candidate]) return candidate;
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    int chosen;
    if (!rst_n) begin
      cal_pop_valid <= 1'b0;
      release_valid <= 1'b0;
      pop_taken     = 1'b0;
      release_taken = 1'b0;
    end else begin
      if (pop_taken) begin
        cal_pop_valid <= 1'b0;
        pop_taken = 1'b0;
      end else if (!cal_pop_valid) begin
        chosen = pick_pop_sq();
        if (chosen >= 0) begin
          if (pop_script.size() != 0) void'(pop_script.pop_front());
          cal_pop.sq    <= sq_t'(chosen);
          cal_pop.head  <= slot_head[chosen];
          cal_pop.drop  <= frames[slot_serial[chosen]].drop_planned;
          cal_pop_valid <= 1'b1;
        end
      end
      if (release_taken) begin
        release_valid <= 1'b0;
        release_taken = 1'b0;
      end else if (!release_valid && staged.size() != 0 && cycle >= staged[0].ready_cycle) begin
        release_entry <= staged[0].entry;
        release_valid <= 1'b1;
      end
    end
  end

  // Head of a shaper queue named by an update, with every frame skipped
  // before it marked as one that must have been refused
  task automatic take_head(int sq, cht_head_t head, int latest_accept, string what);
    int serial;
    serial = int'(head.key) - KEY_BASE;
    check(serial >= epoch_first && serial < frames.size(), {what, ": unknown key"});
    forever begin
      int front;
      check(sq_pending[sq].size() != 0, $sformatf(
            "%s: frame %0d not pending in sq %0d", what, serial, sq));
      front = sq_pending[sq].pop_front();
      if (front == serial) break;
      check(!frames[front].admitted_seen && frames[front].expect_outcome != EXPECT_ADMIT, $sformatf(
            "%s: admitted frame %0d skipped in sq %0d", what, front, sq));
      frames[front].must_refuse = 1'b1;
    end
    check(frames[serial].accept_cycle <= latest_accept, $sformatf(
          "%s: frame %0d linked before its enqueue took effect", what, serial));
    check(
        frames[serial].expect_outcome != EXPECT_SHARE &&
          frames[serial].expect_outcome != EXPECT_BUFFER && !frames[serial].refused,
        $sformatf("%s: refused frame %0d became a head", what, serial));
    check(
        head.length == frames[serial].enq.desc.length &&
          head.traffic_class == frames[serial].enq.traffic_class &&
          head.marked == frames[serial].enq.marked &&
          head.tag_present == frames[serial].enq.desc.tag_present &&
          head.check == frames[serial].enq.hold &&
          head.meter == frames[serial].enq.meter &&
          head.deadline == frames[serial].enq.deadline,
        $sformatf("%s: head record of frame %0d", what, serial));
    check(!id_owner.exists(int'(head.id)), $sformatf("%s: descriptor %0d named twice", what, head.id
          ));
    check(int'(head.id) < N, "descriptor number out of range");
    id_owner[int'(head.id)]      = serial;
    frames[serial].id            = int'(head.id);
    frames[serial].admitted_seen = 1'b1;
    slot_valid[sq]               = 1'b1;
    slot_head[sq]                = head;
    slot_serial[sq]              = serial;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Pop taken
      if (cal_pop_valid && cal_pop_ready) begin
        int sq;
        int serial;
        sq     = int'(cal_pop.sq);
        serial = slot_serial[sq];
        check(slot_valid[sq] && !slot_busy[sq], "pop of a queue without a head");
        slot_busy[sq]    = 1'b1;
        answer_due_cycle = cycle + 1;
        answer_sq        = sq;
        answer_pop_cycle = cycle;
        answer_serial    = serial;
        if (cal_pop.drop) begin
          frames[serial].expiry_expected = 1'b1;
        end else begin
          staged_t entry;
          entry.serial      = serial;
          entry.ready_cycle = cycle + 1 + $urandom_range(0, release_delay_max);
          entry.entry.sq    = cal_pop.sq;
          entry.entry.head  = cal_pop.head;
          staged.push_back(entry);
        end
        pop_taken = 1'b1;
      end

      // Updates
      if (cal_update_valid) begin
        int sq;
        sq = int'(cal_update.sq);
        check(sq < NUM_SQ, "update for a queue out of range");
        if (answer_due_cycle == cycle && sq == answer_sq) begin
          answer_due_cycle = -1;
          slot_busy[sq]    = 1'b0;
          slot_valid[sq]   = 1'b0;
          if (cal_update.set) begin
            take_head(sq, cal_update.head, answer_pop_cycle - 3, "answer");
            enqueue_first_seen++;
          end else begin
            check(cal_update.head == '0, "empty answer carries a record");
            foreach (sq_pending[sq][index]) begin
              int waiting;
              waiting = sq_pending[sq][index];
              if (frames[waiting].accept_cycle <= answer_pop_cycle - 3) begin
                check(frames[waiting].expect_outcome != EXPECT_ADMIT, $sformatf(
                      "empty answer lost admitted frame %0d", waiting));
                frames[waiting].must_refuse = 1'b1;
              end
            end
            pop_first_seen++;
            for (int index = 0; index < live_sqs.size(); index++) begin
              if (live_sqs[index] == sq) begin
                live_sqs.delete(index);
                break;
              end
            end
          end
        end else begin
          check(!slot_valid[sq] && !slot_busy[sq] && cal_update.set, $sformatf(
                "unexpected update for sq %0d", sq));
          take_head(sq, cal_update.head, cycle, "insert");
          check(cycle == frames[slot_serial[sq]].accept_cycle + 3, "insert update latency");
          live_sqs.push_back(sq);
        end
      end
      if (answer_due_cycle >= 0 && answer_due_cycle <= cycle) begin
        fail("pop not answered in the next cycle");
      end

      // Release taken
      if (release_valid && release_ready) begin
        staged_t entry;
        entry = staged.pop_front();
        check(release_entry.head.id == frames[entry.serial].id, "released head");
        tq_pending[tq_of(frames[entry.serial].enq)].push_back(entry.serial);
        release_taken = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Transmission selection and outputs
  // ===========================================================================

  typedef struct {
    int          tq;
    cht_tx_rec_t rec;
    logic [1:0]  edit_mode;
    logic        channel;
  } dequeued_t;

  dequeued_t dequeued      [$];
  logic      rdreq_channels[$];
  int        job_handles   [$];
  int        rdreq_handles [$];
  int        jobs_seen;
  int        expiries_seen;
  int        refusals_seen;

  always @(negedge clk) begin
    if (!rst_n || dequeue_taken) begin
      dequeue_valid <= 1'b0;
      dequeue_taken = 1'b0;
    end
    if (!rst_n) begin
      job_ready     <= 1'b0;
      rdreq_ready   <= 1'b0;
      discard_ready <= 1'b0;
    end else begin
      job_ready     <= $urandom_range(0, 99) < job_ready_percent;
      rdreq_ready   <= $urandom_range(0, 99) < rdreq_ready_percent;
      discard_ready <= $urandom_range(0, 99) < discard_ready_percent;
      if (!dequeue_valid && !dequeue_taken && tq_nonempty != '0 && $urandom_range(
              0, 99
          ) < dequeue_percent) begin
        int start;
        start = $urandom_range(0, NUM_TQ - 1);
        for (int step = 0; step < NUM_TQ; step++) begin
          int   queue;
          logic channel;
          queue   = (start + step) % NUM_TQ;
          channel = 1'($urandom_range(0, 99) < preempt_percent);
          // The other channel when the drawn one is full, if the mix allows it
          if (!port_allow[queue/NUM_TC][channel] && preempt_percent > 0 && preempt_percent < 100) begin
            channel = !channel;
          end
          if (tq_nonempty[queue] && port_allow[queue/NUM_TC][channel]) begin
            dequeue.port          <= port_t'(queue / NUM_TC);
            dequeue.traffic_class <= tc_t'(queue % NUM_TC);
            dequeue.edit_mode     <= 2'($urandom);
            dequeue.channel       <= channel;
            dequeue_valid         <= 1'b1;
            break;
          end
        end
      end
    end
  end

  task automatic resolve_job(int serial, dequeued_t taken);
    cht_enq_t e;
    int       queue;
    e     = frames[serial].enq;
    queue = tq_of(e);
    check(queue == taken.tq, $sformatf("frame %0d left tq %0d", serial, taken.tq));
    check(frames[serial].event_seen && frames[serial].event_admitted, $sformatf(
          "frame %0d left without an admitted event", serial));
    forever begin
      int front;
      check(tq_pending[queue].size() != 0, $sformatf(
            "frame %0d not pending in tq %0d", serial, queue));
      front = tq_pending[queue].pop_front();
      if (front == serial) break;
      check(!frames[front].admitted_seen && frames[front].expect_outcome != EXPECT_ADMIT, $sformatf(
            "frame %0d overtaken in tq %0d", front, queue));
      frames[front].must_refuse = 1'b1;
    end
    if (e.shaped) begin
      check(frames[serial].id == int'(taken.rec.id), "released descriptor mismatch");
      check(taken.rec.t1 == e.eligibility, "t1 of a released frame is not its key");
    end else begin
      check(!id_owner.exists(int'(taken.rec.id)), $sformatf(
            "unshaped descriptor %0d named twice", taken.rec.id));
      check(taken.rec.t1 == time_t'(frames[serial].accept_cycle + 2), "t1 of an unshaped frame");
      frames[serial].id = int'(taken.rec.id);
    end
    check(
        frames[serial].expect_outcome inside {EXPECT_UNKNOWN, EXPECT_ADMIT} &&
          !frames[serial].refused && !frames[serial].done,
        $sformatf("job for frame %0d that must not leave", serial));
    check(
        taken.rec.length == e.desc.length && taken.rec.marked == e.marked &&
          taken.rec.tag_present == e.desc.tag_present,
        "transmission record");
    check(
        job.port == e.desc.egress_port && job.length == e.desc.length &&
          job.t1 == taken.rec.t1 && job.tag_present == e.desc.tag_present &&
          job.marked == e.marked && job.shaped == e.shaped &&
          job.latency_class == e.latency_class && job.traffic_class == e.traffic_class &&
          job.stream_valid == e.desc.stream_valid && job.stream == e.desc.stream,
        $sformatf("job fields of frame %0d", serial));
    check(job.edit_mode == taken.edit_mode, $sformatf(
          "frame %0d job edit mode %0d, dequeued with %0d", serial, job.edit_mode, taken.edit_mode
          ));
    check(job.channel == taken.channel, $sformatf(
          "frame %0d job channel %0d, dequeued on %0d", serial, job.channel, taken.channel));
    if (id_owner.exists(int'(taken.rec.id))) id_owner.delete(int'(taken.rec.id));
    frames[serial].done          = 1'b1;
    frames[serial].admitted_seen = 1'b1;
    model_free(serial);
    jobs_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dequeue_valid && dequeue_ready) begin
        dequeued_t taken;
        taken.tq = int'(dequeue.port) * NUM_TC + int'(dequeue.traffic_class);
        check(tq_nonempty[taken.tq], "dequeue of an empty queue");
        taken.rec       = tq_head[taken.tq];
        taken.edit_mode = dequeue.edit_mode;
        taken.channel   = dequeue.channel;
        dequeued.push_back(taken);
        rdreq_channels.push_back(dequeue.channel);
        dequeue_taken = 1'b1;
      end

      if (job_valid && job_ready) begin
        int serial;
        check(handle_owner.exists(int'(job.handle)), "job with unknown handle");
        serial = handle_owner[int'(job.handle)];
        check(dequeued.size() != 0, "job without a dequeue");
        resolve_job(serial, dequeued.pop_front());
        job_handles.push_back(int'(job.handle));
      end

      if (rdreq_valid && rdreq_ready) begin
        int serial;
        check(handle_owner.exists(int'(rdreq.handle)), "read request with unknown handle");
        serial = handle_owner[int'(rdreq.handle)];
        check(cycle >= frames[serial].accept_cycle + 9, "read request earlier than t + 9");
        check(
            rdreq.port == frames[serial].enq.desc.egress_port &&
              rdreq.length == frames[serial].enq.desc.length,
            "read request fields");
        check(rdreq_channels.size() != 0, "read request without a dequeue");
        check(rdreq.channel == rdreq_channels.pop_front(), $sformatf(
              "read request of frame %0d on channel %0d, not that of its dequeue", serial,
              rdreq.channel));
        rdreq_handles.push_back(int'(rdreq.handle));
      end

      while (job_handles.size() != 0 && rdreq_handles.size() != 0) begin
        check(job_handles.pop_front() == rdreq_handles.pop_front(),
              "jobs and read requests in different orders");
      end

      if (discard_valid && discard_ready) begin
        int serial;
        check(handle_owner.exists(int'(discard.handle)), "discard with unknown handle");
        serial = handle_owner[int'(discard.handle)];
        check(
            discard.stream_valid == frames[serial].enq.desc.stream_valid &&
              discard.stream == frames[serial].enq.desc.stream,
            "discard stream fields");
        check(!frames[serial].done && !frames[serial].refused, $sformatf(
              "frame %0d discarded after it was resolved", serial));
        if (discard.reason == DROP_HEAD_EXPIRY) begin
          check(frames[serial].expiry_expected, "expiry discard of a frame not dropped");
          if (id_owner.exists(frames[serial].id)) id_owner.delete(frames[serial].id);
          frames[serial].done = 1'b1;
          model_free(serial);
          expiries_seen++;
        end else begin
          int queue_list;
          check(discard.reason == DROP_SHARE || discard.reason == DROP_BUFFER, "discard reason");
          check(!frames[serial].admitted_seen, $sformatf("admitted frame %0d refused", serial));
          check(frames[serial].event_seen && !frames[serial].event_admitted, $sformatf(
                "frame %0d refused without a refusal event", serial));
          case (frames[serial].expect_outcome)
            EXPECT_ADMIT: fail($sformatf("frame %0d refused, model admits it", serial));
            EXPECT_SHARE: check(discard.reason == DROP_SHARE, "refusal reason share");
            EXPECT_BUFFER: check(discard.reason == DROP_BUFFER, "refusal reason buffer");
            default: ;
          endcase
          check(cycle >= frames[serial].accept_cycle + 4, "refusal earlier than its decision");
          frames[serial].refused = 1'b1;
          queue_list = frames[serial].enq.shaped ? sq_of(frames[serial].enq) :
              tq_of(frames[serial].enq);
          if (frames[serial].enq.shaped) begin
            foreach (sq_pending[queue_list][index]) begin
              if (sq_pending[queue_list][index] == serial) begin
                sq_pending[queue_list].delete(index);
                break;
              end
            end
          end else begin
            foreach (tq_pending[queue_list][index]) begin
              if (tq_pending[queue_list][index] == serial) begin
                tq_pending[queue_list].delete(index);
                break;
              end
            end
          end
          refusals_seen++;
        end
        handle_owner.delete(int'(discard.handle));
      end
    end
  end

  // Enqueue acceptance, the model decides here in exact mode
  always @(posedge clk) begin
    if (rst_n && enq_valid && enq_ready) begin
      frames[enq_serial].accepted     = 1'b1;
      frames[enq_serial].accept_cycle = cycle;
      event_pending.push_back(enq_serial);
      if (exact) model_decide(enq_serial);
      if (frames[enq_serial].enq.shaped) begin
        sq_pending[sq_of(frames[enq_serial].enq)].push_back(enq_serial);
      end else begin
        tq_pending[tq_of(frames[enq_serial].enq)].push_back(enq_serial);
      end
      enq_taken = 1'b1;
    end
  end

  // Editors and MACs: a job's frame is sent 1 to sent_delay_max cycles after
  // the job, at most one per cycle and in job order per port and channel. A
  // channel takes at most 8 frames between dequeue and sending.
  localparam int PORT_FRAMES = 8;

  int                  sent_delay_max;
  logic [CHANNELS-1:0] sent_hold;  // channels of port 0 that report no sent frame, as a stalled MAC
  int                  port_jobs                                       [PORTS] [CHANNELS];
  int                  sent_due                                        [PORTS] [CHANNELS] [$];
  int                  port_frames                                     [PORTS] [CHANNELS];

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        frame_sent[port][channel] <= 1'b0;
        if (rst_n && sent_due[port][channel].size() != 0 && sent_due[port][channel][0] <= cycle &&
            !(sent_hold[channel] && port == 0)) begin
          frame_sent[port][channel] <= 1'b1;
          void'(sent_due[port][channel].pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          sent_due[port][channel].delete();
          port_frames[port][channel] = 0;
        end
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (init_done) begin
            check(port_allow[port][channel] == (port_frames[port][channel] < PORT_FRAMES),
                  $sformatf("port_allow[%0d][%0d] with %0d frames in flight", port, channel,
                            port_frames[port][channel]));
          end
          if (frame_sent[port][channel]) port_frames[port][channel]--;
        end
      end
      if (dequeue_valid && dequeue_ready) port_frames[int'(dequeue.port)][int'(dequeue.channel)]++;
      if (job_valid && job_ready) begin
        int last;
        int port;
        int channel;
        int due;
        port    = int'(job.port);
        channel = int'(job.channel);
        port_jobs[port][channel]++;
        last = (sent_due[port][channel].size() != 0) ? sent_due[port][channel][$] + 1 : 0;
        due  = cycle + $urandom_range(1, sent_delay_max);
        sent_due[port][channel].push_back(last > due ? last : due);
      end
    end
  end

  // Admission events, one per accepted enqueue in acceptance order
  always @(posedge clk) begin
    if (rst_n && admit_valid) begin
      int       serial;
      cht_enq_t e;
      check(event_pending.size() != 0, "admission event without an enqueue");
      serial = event_pending.pop_front();
      e = frames[serial].enq;
      check(cycle == frames[serial].accept_cycle + 3, $sformatf(
            "admission event of frame %0d not in cycle t + 3", serial));
      check(
          admit.bank == e.bank && admit.stream_valid == e.desc.stream_valid &&
            admit.stream == e.desc.stream && admit.shaped == e.shaped &&
            admit.length == e.desc.length && admit.marked == e.marked &&
            int'(admit.tq) == tq_of(
          e) && int'(admit.sq) == (e.shaped ? sq_of(e) : 0), $sformatf(
          "admission event fields of frame %0d", serial));
      if (exact) begin
        check(admit.admitted == (frames[serial].expect_outcome == EXPECT_ADMIT), $sformatf(
              "admission event verdict of frame %0d", serial));
      end
      frames[serial].event_seen     = 1'b1;
      frames[serial].event_admitted = admit.admitted;
    end
  end

  // Slots in which an admission and a free meet on one stream
  int same_slot_count;
  always @(posedge clk) begin
    same_slot_count += int'(rst_n && dut.u_admit.admit_count &&
                            dut.u_admit.free_count_stream && dut.u_admit.same_stream);
  end

  // Stream share, every occupancy write of the unit
  always @(posedge clk) begin
    if (rst_n && init_done && dut.u_admit.occ_write_enable) begin
      int stream;
      stream = int'(dut.u_admit.occ_write_address);
      if (stream_share[stream] != 0) begin
        check(int'(dut.u_admit.occ_wdata) <= stream_share[stream], $sformatf(
              "stream %0d above its share", stream));
      end
    end
  end

  // Hardware initialization bound
  int reset_release_cycle;
  always @(posedge clk) begin
    if (rst_n && !init_done) begin
      check(!enq_ready && !cal_pop_ready && !release_ready && !dequeue_ready,
            "ready before init_done");
      if (cycle - reset_release_cycle > N + 16) fail("initialization too long");
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_buffer(int class_min, int port_min, int alpha, int marked_alpha);
    for (int bank = 0; bank < 2; bank++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        csr.buffer[bank].class_min[c]    = count_t'(class_min);
        csr.buffer[bank].alpha[c]        = 4'(alpha);
        csr.buffer[bank].marked_alpha[c] = 4'(marked_alpha);
      end
      for (int p = 0; p < MAX_PORTS; p++) begin
        csr.buffer[bank].port_min[p] = count_t'(port_min);
      end
    end
  endtask

  task automatic reset_unit(bit mid_traffic);
    if (mid_traffic) #0.3;
    rst_n <= 1'b0;
    wait_cycles(3);
    enq_list.delete();
    enq_not_before.delete();
    event_pending.delete();
    pop_script.delete();
    staged.delete();
    dequeued.delete();
    rdreq_channels.delete();
    job_handles.delete();
    rdreq_handles.delete();
    id_owner.delete();
    handle_owner.delete();
    live_sqs.delete();
    for (int q = 0; q < NUM_SQ; q++) begin
      sq_pending[q].delete();
      slot_valid[q] = 1'b0;
      slot_busy[q]  = 1'b0;
    end
    for (int q = 0; q < NUM_TQ; q++) tq_pending[q].delete();
    answer_due_cycle = -1;
    epoch_first      = frames.size();
    model_clear();
    @(negedge clk);
    rst_n <= 1'b1;
    reset_release_cycle = cycle;
    // A descriptor is offered from the first cycle after the reset
    if (mid_traffic) send(new_frame(3, 1, 1'b0, 0, 2, -1, 1'b0));
    wait (init_done);
    $display("initialization took %0d cycles", cycle - reset_release_cycle);
    @(posedge clk);
    check(free_count == count_t'(N), "free_count after initialization");
  endtask

  task automatic send(int serial, int not_before = 0);
    enq_list.push_back(serial);
    enq_not_before.push_back(not_before);
  endtask

  function automatic bit all_resolved();
    for (int serial = epoch_first; serial < frames.size(); serial++) begin
      if (!frames[serial].done && !frames[serial].refused) return 1'b0;
    end
    return enq_list.size() == 0;
  endfunction

  // Wait until every frame left or was refused, then check the pool
  task automatic drain(int limit);
    int start;
    start = cycle;
    while (!all_resolved()) begin
      @(posedge clk);
      if (cycle - start > limit) fail("frames still held after drain limit");
    end
    wait_cycles(8);
    check(free_count == count_t'(N), $sformatf("free_count %0d after drain", free_count));
    check(id_owner.size() == 0, "descriptors still owned after drain");
    for (int serial = epoch_first; serial < frames.size(); serial++) begin
      if (frames[serial].must_refuse) check(frames[serial].refused, "skipped frame not refused");
      if (frames[serial].expect_outcome == EXPECT_ADMIT)
        check(frames[serial].done, "admitted frame lost");
    end
  endtask

  task automatic read_occupancy(int stream, output int value);
    @(negedge clk);
    tbl_req          <= '0;
    tbl_req.valid    <= 1'b1;
    tbl_req.table_id <= TBL_OCCUPANCY;
    tbl_req.index    <= TBL_INDEX_W'(stream);
    do @(posedge clk); while (!tbl_rsp.done);
    value = int'(tbl_rsp.rdata);
    check(tbl_rsp.rdata[TBL_DATA_W-1:COUNT_W] == '0, "occupancy upper bits");
    @(negedge clk);
    tbl_req <= '0;
  endtask

  task automatic check_occupancy_zero(int streams_used);
    int value;
    for (int stream = 0; stream < streams_used; stream++) begin
      read_occupancy(stream, value);
      check(value == 0, $sformatf("stream %0d occupancy %0d after drain", stream, value));
    end
  endtask

  task automatic traffic_defaults();
    enq_percent           = 100;
    pop_percent           = 100;
    release_delay_max     = 6;
    dequeue_percent       = 100;
    job_ready_percent     = 100;
    rdreq_ready_percent   = 100;
    discard_ready_percent = 100;
    sent_delay_max        = 20;
    sent_hold             = '0;
    preempt_percent       = 50;
  endtask

  // Random mixed traffic on a few ports so queues grow
  task automatic random_frames(int count, int streams_used, int drop_percent,
                               int shaped_percent = 50, int unstreamed_percent = 10);
    for (int index = 0; index < count; index++) begin
      int serial;
      int stream;
      bit shaped;
      stream = ($urandom_range(0, 99) < unstreamed_percent) ? -1 :
          $urandom_range(0, streams_used - 1);
      shaped = (stream >= 0) && $urandom_range(0, 99) < shaped_percent;
      serial = new_frame(
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 1
          ),
          shaped,
          $urandom_range(
              0, 3
          ),
          $urandom_range(
              0, 3
          ),
          stream,
          1'b0
      );
      if (shaped && $urandom_range(0, 99) < drop_percent) begin
        frames[serial].drop_planned = 1'b1;
        frames[serial].enq.hold     = 1'b1;
      end
      send(serial);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_basic();
    int rounds;
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 3 + (s % 5);
    rounds = 3;
    for (int round = 0; round < rounds; round++) begin
      job_ready_percent     = 40 + 20 * round;
      rdreq_ready_percent   = 50 + 20 * round;
      discard_ready_percent = 60;
      dequeue_percent       = 60;
      random_frames(1500, 24, 0);
      drain(200000);
    end
    check_occupancy_zero(24);
    // Tables of other owners are never answered
    @(negedge clk);
    tbl_req          <= '0;
    tbl_req.valid    <= 1'b1;
    tbl_req.table_id <= TBL_STREAM;
    repeat (40) begin
      @(posedge clk);
      check(tbl_rsp == '0, "answer to another table");
    end
    @(negedge clk);
    tbl_req <= '0;
  endtask

  // A write or an out-of-range read of the occupancy table is answered with
  // zero data and changes nothing
  task automatic table_direct(bit write, int index, int wdata);
    int waited;
    @(negedge clk);
    tbl_req          <= '0;
    tbl_req.valid    <= 1'b1;
    tbl_req.table_id <= TBL_OCCUPANCY;
    tbl_req.write    <= write;
    tbl_req.index    <= TBL_INDEX_W'(index);
    tbl_req.wdata    <= TBL_DATA_W'(wdata);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!tbl_rsp.done && waited < 72);
    check(tbl_rsp.done, $sformatf("no answer to %s of index %0d", write ? "write" : "read", index));
    check(tbl_rsp.rdata == '0, $sformatf(
          "data %0h in answer to %s of index %0d", tbl_rsp.rdata, write ? "write" : "read", index));
    @(negedge clk);
    tbl_req <= '0;
  endtask

  task automatic test_occupancy_table();
    int value;
    for (int stream = 0; stream < 4; stream++) begin
      table_direct(1'b1, stream, 5 + stream);
      read_occupancy(stream, value);
      check(value == 0, $sformatf("stream %0d occupancy %0d after a table write", stream, value));
    end
    table_direct(1'b0, STREAMS, 0);
    table_direct(1'b0, STREAMS + 7, 0);

    // Writes in the middle of traffic must leave the counts to the drain
    random_frames(400, 12, 0);
    for (int stream = 0; stream < 12; stream++) table_direct(1'b1, stream, 3);
    table_direct(1'b0, STREAMS, 0);
    drain(200000);
    check_occupancy_zero(12);
  endtask

  // One enqueue, release and dequeue per slot without backpressure
  task automatic test_rate();
    int enq_count;
    int release_count;
    int dequeue_count;
    int pop_count;
    int stall_count;
    int idle_count;
    int window;
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    release_delay_max = 0;
    random_frames(4000, 16, 0, 100, 0);
    wait_cycles(400);
    window        = 4000;
    enq_count     = 0;
    release_count = 0;
    dequeue_count = 0;
    pop_count     = 0;
    stall_count   = 0;
    idle_count    = 0;
    repeat (window) begin
      @(posedge clk);
      enq_count += int'(enq_valid && enq_ready);
      release_count += int'(release_valid && release_ready);
      dequeue_count += int'(dequeue_valid && dequeue_ready);
      pop_count += int'(cal_pop_valid && cal_pop_ready);
      stall_count += int'(release_valid && !release_ready);
      idle_count += int'(!release_valid);
    end
    $display("rate: %0d pops, %0d release stalls, %0d cycles without a release", pop_count,
             stall_count, idle_count);
    $display("rate: %0d enqueues, %0d releases, %0d dequeues in %0d cycles", enq_count,
             release_count, dequeue_count, window);
    check(enq_count >= window / 2 - 1, "enqueue rate below one per slot");
    check(release_count >= window / 2 - 40, "release rate below one per slot");
    check(dequeue_count >= window / 2 - 40, "dequeue rate below one per slot");
    // Both read slots of the occupancy RAM are busy now, so the read needs the hold
    begin
      int value;
      int start;
      start = cycle;
      read_occupancy(3, value);
      $display("rate: occupancy read under full load took %0d cycles", cycle - start);
      check(cycle - start >= 64 && cycle - start <= 72, "occupancy read time under full load");
    end
    drain(200000);
  endtask

  // Enqueue to a one-element queue against the pop of its head
  task automatic test_meet();
    int sq;
    int head_serial;
    int next_serial;
    int base;
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    release_delay_max = 2;
    pop_percent       = 0;
    for (int offset = -5; offset <= 7; offset++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        head_serial = new_frame(1, 1, 1'b1, 2, 0, 5, 1'b0);
        next_serial = new_frame(1, 1, 1'b1, 2, 0, 5, 1'b0);
        sq = sq_of(frames[head_serial].enq);
        send(head_serial);
        wait (slot_valid[sq]);
        @(negedge clk);
        base = cycle + 2 + repeat_index;
        send(next_serial, base + ((offset < 0) ? -offset : 0));
        pop_script.push_back('{sq: sq, not_before: base + ((offset > 0) ? offset : 0)});
        wait (pop_script.size() == 0);
        // The second head, if any, is popped by the scripted calendar too
        wait (frames[next_serial].admitted_seen);
        wait_cycles(4);
        pop_script.push_back('{sq: sq, not_before: 0});
        drain(2000);
      end
    end
    $display("meet: pop first %0d times, enqueue first %0d times", pop_first_seen,
             enqueue_first_seen);
    check(pop_first_seen >= 4 && enqueue_first_seen >= 4, "both meeting orders covered");
  endtask

  // Back-to-back frames of one stream and one queue
  task automatic test_stream();
    int share;
    int first;
    int same_slot_hits;
    share = 7;
    for (int s = 0; s < STREAMS; s++) stream_share[s] = share;
    exact           = 1'b1;
    pop_percent     = 0;
    dequeue_percent = 0;
    for (int round = 0; round < 2; round++) begin
      first = frames.size();
      for (int index = 0; index < 3 * share; index++) begin
        send(new_frame(2, 3, round == 0, 1, 2, 9, 1'b0));
      end
      wait (enq_list.size() == 0);
      wait_cycles(20);
      for (int index = 0; index < 3 * share; index++) begin
        check(frames[first+index].expect_outcome == ((index < share) ? EXPECT_ADMIT : EXPECT_SHARE),
              "share model sequence");
      end
      pop_percent     = 100;
      dequeue_percent = 100;
      drain(20000);
      pop_percent     = 0;
      dequeue_percent = 0;
    end
    // Admissions and frees of one stream in the same slots
    exact           = 1'b0;
    pop_percent     = 100;
    dequeue_percent = 100;
    same_slot_hits  = 0;
    for (int index = 0; index < 600; index++) begin
      send(new_frame(2, 3, index % 3 == 0, 1, 2, 9, 1'b0));
    end
    same_slot_count = 0;
    wait_cycles(300);
    // A table read while both read slots are busy waits for the enqueue hold
    begin
      int value;
      int start;
      start = cycle;
      read_occupancy(9, value);
      $display("stream: occupancy read under load took %0d cycles, value %0d", cycle - start,
               value);
      check(cycle - start <= 72, "occupancy read under load too slow");
      check(value <= share, "occupancy read above the share");
    end
    drain(40000);
    same_slot_hits = same_slot_count;
    check_occupancy_zero(16);
    $display("stream: %0d slots with an admission and a free of one stream", same_slot_hits);
    check(same_slot_hits > 0, "admission and free never met on one stream");
  endtask

  // Pool exhaustion, every guaranteed minimum still reachable
  task automatic test_exhaust();
    int     class_min;
    int     port_min;
    int     flood;
    int     first;
    int     unused;
    longint limit;
    class_min = 2;
    port_min  = 3;
    set_buffer(class_min, port_min, 7, 0);
    wait_cycles(80);
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    exact           = 1'b1;
    pop_percent     = 0;
    dequeue_percent = 0;

    // One class floods, then marked frames spread over every class take the rest
    flood           = N - PORTS * (port_min + NUM_TC * class_min);
    for (int index = 0; index < flood; index++) begin
      send(new_frame(0, 0, 1'b0, 0, 0, -1, 1'b0));
    end
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < NUM_TC; c++) send(new_frame(p, 1, 1'b0, 0, c, -1, 1'b1));
      end
    end
    wait (enq_list.size() == 0);
    wait_cycles(40);
    limit = N - PORTS * (port_min + NUM_TC * class_min);
    check(model_shared_used == limit, "shared pool not exhausted by the flood");

    // Every other port still gets its class and port minimums, and no more
    first = frames.size();
    for (int p = 1; p < PORTS; p++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int index = 0; index < class_min + 1; index++) begin
          send(new_frame(p, 2, 1'b0, 0, c, -1, 1'b0));
        end
      end
    end
    wait (enq_list.size() == 0);
    wait_cycles(40);
    for (int p = 1; p < PORTS; p++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        for (int index = 0; index < class_min + 1; index++) begin
          int serial;
          serial = first + ((p - 1) * NUM_TC + c) * (class_min + 1) + index;
          if (index < class_min || c < port_min) begin
            check(frames[serial].expect_outcome == EXPECT_ADMIT, "minimum not held");
          end else begin
            check(frames[serial].expect_outcome == EXPECT_BUFFER, "admitted beyond minimums");
          end
        end
      end
    end

    // Only the unused minimums of port 0 remain
    unused = (NUM_TC - 1) * class_min;
    $display("exhaust: free_count %0d, unused minimums %0d", free_count, unused);
    check(free_count == count_t'(unused), "free_count at exhaustion");
    pop_percent     = 100;
    dequeue_percent = 100;
    drain(8 * N);
    set_buffer(8, 32, 0, 15);
    wait_cycles(80);
  endtask

  // Class minimums above the pool, so the free list runs out while every
  // class is still below its minimum
  task automatic test_free_empty();
    int per_class;
    int total;
    int first;
    int admitted;
    int refused;
    per_class = N / (PORTS * NUM_TC) + 1;
    total     = PORTS * NUM_TC * per_class;
    set_buffer(per_class, 0, 0, 0);
    wait_cycles(80);
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    exact           = 1'b1;
    pop_percent     = 0;
    dequeue_percent = 0;
    first           = frames.size();
    for (int index = 0; index < total; index++) begin
      send(new_frame((index / NUM_TC) % PORTS, 0, 1'b0, 0, index % NUM_TC, -1, 1'b0));
    end
    wait (enq_list.size() == 0);
    wait_cycles(40);

    admitted = 0;
    refused  = 0;
    for (int serial = first; serial < frames.size(); serial++) begin
      admitted += int'(frames[serial].expect_outcome == EXPECT_ADMIT);
      refused += int'(frames[serial].refused);
    end
    $display("free_empty: %0d frames, %0d admitted, %0d refused", total, admitted,
             refused);
    check(admitted == N, "every descriptor admitted on a minimum");
    check(refused == total - N, "frames beyond the pool refused");
    check(free_count == '0, "free_count with the pool full");

    pop_percent     = 100;
    dequeue_percent = 100;
    drain(8 * N);
    set_buffer(8, 32, 0, 15);
    wait_cycles(80);
  endtask

  // Dynamic thresholds and marked frames against the model
  task automatic test_threshold();
    int alphas[4];
    int marked_alphas[4];
    alphas        = '{0, -2, 3, -8};
    marked_alphas = '{-1, -3, 2, -8};
    set_buffer(1, 2, 0, 15);
    for (int bank = 0; bank < 2; bank++) begin
      for (int c = 0; c < 4; c++) begin
        csr.buffer[bank].alpha[c]        = 4'(alphas[c] + bank);
        csr.buffer[bank].marked_alpha[c] = 4'(marked_alphas[c]);
      end
    end
    wait_cycles(80);
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    exact = 1'b1;
    for (int round = 0; round < 2; round++) begin
      pop_percent     = 0;
      dequeue_percent = 0;
      for (int index = 0; index < N + N / 2; index++) begin
        int serial;
        serial = new_frame($urandom_range(0, 2), 0, 1'b0, 0, $urandom_range(0, 3), -1,
                           $urandom_range(0, 3) == 0);
        frames[serial].enq.bank = 1'($urandom_range(0, 1));
        send(serial);
      end
      wait (enq_list.size() == 0);
      wait_cycles(40);
      pop_percent     = 100;
      dequeue_percent = 100;
      drain(8 * N);
    end
    set_buffer(8, 32, 0, 15);
    wait_cycles(80);
  endtask

  // Free list after reset, and after a reset in mid-traffic
  task automatic test_reset();
    int first;
    int admitted;
    // Class minimums that cover the pool exactly
    set_buffer(N / (PORTS * NUM_TC), 0, 0, 0);
    wait_cycles(80);
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    for (int round = 0; round < 2; round++) begin
      exact           = 1'b1;
      pop_percent     = 0;
      dequeue_percent = 0;
      first           = frames.size();
      for (int index = 0; index < N + 8; index++) begin
        send(new_frame((index / NUM_TC) % PORTS, 0, 1'b0, 0, index % NUM_TC, -1, 1'b0));
      end
      wait (enq_list.size() == 0);
      wait_cycles(40);
      admitted = 0;
      for (int serial = first; serial < frames.size(); serial++) begin
        admitted += int'(frames[serial].expect_outcome == EXPECT_ADMIT);
      end
      check(admitted == N, "every descriptor can be allocated once");
      check(free_count == '0, "free_count with the pool full");
      pop_percent     = 100;
      dequeue_percent = 100;
      drain(8 * N);
      // The full pool named every descriptor number exactly once
      begin
        bit seen[N];
        int distinct;
        distinct = 0;
        for (int serial = first; serial < frames.size(); serial++) begin
          if (frames[serial].done) begin
            check(frames[serial].id >= 0 && frames[serial].id < N && !seen[frames[serial].id],
                  "descriptor number repeated in a full pool");
            seen[frames[serial].id] = 1'b1;
            distinct++;
          end
        end
        check(distinct == N, "descriptor numbers of a full pool");
      end
      // Reset with traffic in flight
      exact = 1'b0;
      for (int s = 0; s < STREAMS; s++) stream_share[s] = 4;
      random_frames(400, 8, 10);
      wait_cycles(300 + 97 * round);
      reset_unit(1'b1);
      drain(2000);
      for (int s = 0; s < STREAMS; s++) stream_share[s] = 0;
    end
  endtask

  task automatic clear_port_jobs();
    for (int port = 0; port < PORTS; port++) begin
      for (int channel = 0; channel < CHANNELS; channel++) port_jobs[port][channel] = 0;
    end
  endtask

  // Port 0 stalls with frames queued for it while the other ports run on
  task automatic test_stall();
    int start;
    int waiting;
    clear_port_jobs();
    preempt_percent = 0;
    sent_hold       = '1;
    random_frames(2000, 24, 0);
    start = cycle;
    do begin
      @(posedge clk);
      waiting = 0;
      for (int serial = epoch_first; serial < frames.size(); serial++) begin
        if (frames[serial].enq.desc.egress_port != 0 && !frames[serial].done &&
            !frames[serial].refused)
          waiting++;
      end
      if (cycle - start > 100000) fail($sformatf("%0d frames of other ports held", waiting));
    end while (waiting != 0 || enq_list.size() != 0);
    $display("stall: other ports done after %0d cycles, port 0 took %0d jobs", cycle - start,
             port_jobs[0][0]);
    check(port_jobs[0][0] == PORT_FRAMES, $sformatf(
          "port 0 took %0d jobs while its frames were not sent", port_jobs[0][0]));
    check(!port_allow[0][0], "port 0 allowed with 8 frames in flight");
    for (int port = 1; port < 4; port++) check(port_jobs[port][0] > 0, "a port took no job");
    for (int port = 0; port < PORTS; port++) begin
      check(port_jobs[port][1] == 0, "preemptable job without a preemptable dequeue");
    end
    sent_hold = '0;
    drain(200000);
  endtask

  // The express channel of port 0 stalls. Its preemptable channel and every
  // other port must go on, so every frame leaves while the stall lasts.
  task automatic test_channel_stall();
    int start;
    int port0_running;
    for (int round = 0; round < 2; round++) begin
      clear_port_jobs();
      sent_hold = (round == 0) ? 2'b01 : 2'b10;
      random_frames(2000, 24, 0);
      start = cycle;
      while (!all_resolved()) begin
        @(posedge clk);
        if (cycle - start > 100000) fail("frames held behind the stalled channel");
      end
      wait_cycles(40);
      port0_running = port_jobs[0][round == 0 ? 1 : 0];
      $display("channel_stall: channel %0d of port 0 took %0d jobs, channel %0d took %0d",
               round, port_jobs[0][round], 1 - round, port0_running);
      check(port_jobs[0][round] == PORT_FRAMES, $sformatf(
            "stalled channel %0d of port 0 took %0d jobs", round, port_jobs[0][round]));
      check(!port_allow[0][round], "stalled channel allowed with 8 frames in flight");
      check(port_allow[0][1-round], "running channel of port 0 not allowed");
      check(port0_running > 0, "port 0 took no job on its running channel");
      drain(200000);
      sent_hold = '0;
      wait_cycles(40);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        check(port_frames[0][channel] == 0, "frames of port 0 still in flight after the stall");
      end
    end
  endtask

  // Random channels with backpressure everywhere. Each channel must see its
  // frames in dequeue order and its own limit of 8.
  task automatic test_channels();
    int preemptable_jobs;
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 4 + (s % 3);
    for (int round = 0; round < 3; round++) begin
      clear_port_jobs();
      preempt_percent       = (round == 0) ? 100 : 30 + 20 * round;
      job_ready_percent     = 50 + 20 * round;
      rdreq_ready_percent   = 60;
      discard_ready_percent = 70;
      sent_delay_max        = 60 - 20 * round;
      random_frames(1500, 24, 10);
      drain(200000);
      preemptable_jobs = 0;
      for (int port = 0; port < PORTS; port++) preemptable_jobs += port_jobs[port][1];
      $display("channels: round %0d, %0d preemptable jobs", round, preemptable_jobs);
      check(preemptable_jobs > 0, "no preemptable job");
    end
    sent_delay_max = 20;
    check_occupancy_zero(24);
  endtask

  task automatic test_drop();
    for (int s = 0; s < STREAMS; s++) stream_share[s] = 6;
    for (int round = 0; round < 2; round++) begin
      job_ready_percent     = 70;
      discard_ready_percent = 50 + 40 * round;
      random_frames(1500, 12, 35);
      drain(200000);
    end
    check(expiries_seen > 100, "expired heads were reported");
    check_occupancy_zero(12);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watchdog_limit   = 3000000;
    cycle            = 0;
    checks           = 0;
    exact            = 1'b0;
    answer_due_cycle = -1;
    rst_n            = 1'b0;
    tbl_req          = '0;
    csr              = '0;
    set_buffer(8, 32, 0, 15);
    traffic_defaults();
    reset_unit(1'b0);
    case (test_name)
      "basic":           test_basic();
      "rate":            test_rate();
      "meet":            test_meet();
      "stream":          test_stream();
      "exhaust":         test_exhaust();
      "threshold":       test_threshold();
      "reset":           test_reset();
      "drop":            test_drop();
      "stall":           test_stall();
      "channel_stall":   test_channel_stall();
      "channels":        test_channels();
      "occupancy_table": test_occupancy_table();
      "free_empty":      test_free_empty();
      default:           fail({"unknown test ", test_name});
    endcase
    $display("frames %0d, jobs %0d, refusals %0d, expiries %0d", frames.size(), jobs_seen,
             refusals_seen, expiries_seen);
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
