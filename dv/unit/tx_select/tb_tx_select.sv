// =============================================================================
// tb_tx_select.sv : unit testbench of transmission selection
// =============================================================================

module tb_tx_select;
  import cht_pkg::*;

  localparam cht_cfg_t CFG = CHT_BUILD;
  localparam int NUM_TQ = tx_queues(CFG);
  localparam int PORTS = CFG.ports;
  localparam int WATCHDOG = 100000;
  localparam int HISTORY = 8;
  localparam int FLIGHT_LIMIT = 8;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           enable;
  cht_csr_t                       csr;
  time_t                          now;
  logic         [NUM_TQ-1:0]      tq_nonempty;
  cht_tx_rec_t  [NUM_TQ-1:0]      tq_head;
  logic                           dequeue_valid;
  logic                           dequeue_ready;
  cht_dequeue_t                   dequeue;
  logic         [ PORTS-1:0][CHANNELS-1:0][3:0] mac_bytes;
  logic         [ PORTS-1:0][CHANNELS-1:0]      frame_sent;
  logic         [SYNC_W-1:0]      sync_time;
  logic                           sync_time_valid;
  cht_tbl_req_t                   tbl_req;
  cht_tbl_rsp_t                   tbl_rsp;
  logic         [ PORTS-1:0]      gate_bank;
  logic         [ PORTS-1:0]      hold_request;
  logic         [ PORTS-1:0][CHANNELS-1:0] port_allow;

  cht_tx_select #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .csr            (csr),
      .now            (now),
      .tq_nonempty    (tq_nonempty),
      .tq_head        (tq_head),
      .dequeue_valid  (dequeue_valid),
      .dequeue_ready  (dequeue_ready),
      .dequeue        (dequeue),
      .mac_bytes      (mac_bytes),
      .frame_sent     (frame_sent),
      .port_allow     (port_allow),
      .sync_time      (sync_time),
      .sync_time_valid(sync_time_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp        (tbl_rsp),
      .gate_bank      (gate_bank),
      .hold_request   (hold_request)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Environment models
  // ===========================================================================
  // Queue manager: FIFOs of records whose head hides for 1 to 4 cycles
  // after a dequeue, and port_allow of the express channel low while 8 frames
  // are in flight or for a random stretch. MAC: takes a dequeued frame after
  // a loop delay and accepts up to 8 bytes per beat. The preemptable channel
  // stays idle.
  //
  // frame_sent is shown with the byte report of the last beat, one cycle
  // after the beat, which only keeps a frame counted one cycle longer.

  typedef struct {
    int port;
    int remaining;
    int start_cycle;
  } mac_frame_t;

  cht_tx_rec_t     queue_model      [NUM_TQ] [$];
  int              hide_until       [NUM_TQ];
  mac_frame_t      mac_frames       [ PORTS] [$];
  int              beat_every       [ PORTS];
  int              allow_hold       [ PORTS];
  logic            allow_random     [ PORTS];
  int              in_flight        [ PORTS];
  int              next_id;

  // ===========================================================================
  // Reference model of the selection rules
  // ===========================================================================

  longint          outstanding_model[ PORTS];
  int              last_accept_cycle[ PORTS];
  logic            enabled_model;
  logic            pending_model;
  cht_dequeue_t    request_model;
  int              last_winner;
  logic            port_open_model  [ PORTS];

  typedef struct {
    int port;
    int accept_cycle;
    int edited;
  } flight_t;

  flight_t     flights             [$];

  int unsigned checks;
  int          cycle;
  string       test_name;

  // Knobs
  int          arrival_per_mille;
  int          ready_percent;
  int          active_ports;
  int          loop_min;
  int          loop_max;

  // Coverage
  int          selections;
  int          priority_choices;
  int          lower_class_choices;
  int          crowded_selections;
  int          limit_blocks;
  int          withdrawals;
  int          backpressure_cycles;
  int          mode_races;
  int          mode_change_percent;
  int          allow_blocks;
  int          allow_releases;
  int          allow_percent;
  int          flight_blocks;

  task automatic fail(input string message);
    $display("TEST FAILED cycle=%0d %s", cycle, message);
    $fatal(1, "tb_tx_select: %s", message);
  endtask

  function automatic logic visible(input int queue);
    return queue_model[queue].size() != 0 && cycle >= hide_until[queue];
  endfunction

  // Edited length in the mode that the request carries
  function automatic int edited_length(input edit_mode_t mode, input cht_tx_rec_t rec);
    int length = int'(rec.length);
    case (mode)
      EDIT_INSERT: return rec.tag_present ? length : length + 8;
      EDIT_STRIP: begin
        if (!rec.tag_present) return length;
        return (length - 8 < 64) ? 64 : length - 8;
      end
      default: return length;
    endcase
  endfunction

  // ===========================================================================
  // One clock edge
  // ===========================================================================

  task automatic step();
    logic            accept;
    logic            offered       [PORTS];
    logic            any_offered;
    int              winner;
    int              best_class;
    int              eligible;
    int              queue;
    int              offered_count;

    cycle++;
    if (cycle > WATCHDOG) fail("cycle watchdog expired");

    // Request of this cycle against the model
    if (dequeue_valid !== (pending_model && enabled_model)) begin
      fail($sformatf(
           "dequeue_valid=%b, model expects %b", dequeue_valid, pending_model && enabled_model));
    end
    if (dequeue_valid && dequeue !== request_model) begin
      fail($sformatf(
           "request port %0d class %0d mode %0d, model expects port %0d class %0d mode %0d",
           dequeue.port,
           dequeue.traffic_class,
           dequeue.edit_mode,
           request_model.port,
           request_model.traffic_class,
           request_model.edit_mode
           ));
    end
    if (hold_request !== '0) fail($sformatf("hold_request=%b without a gate list", hold_request));
    checks++;
    accept = dequeue_valid && dequeue_ready;
    if (dequeue_valid && !dequeue_ready) backpressure_cycles++;

    // Offered ports, from the values of this cycle and the one before
    any_offered   = 1'b0;
    offered_count = 0;
    for (int port = 0; port < PORTS; port++) begin
      logic has_class;
      has_class = 1'b0;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        has_class |= visible(port * NUM_TC + class_index);
      end
      offered[port] = has_class && port_open_model[port] && (cycle - last_accept_cycle[port] > 3)
          && port_allow[port][0];
      if (has_class && !port_open_model[port]) limit_blocks++;
      if (has_class && port_open_model[port] && !port_allow[port][0]) allow_blocks++;
      if (has_class && in_flight[port] >= FLIGHT_LIMIT) flight_blocks++;
      any_offered |= offered[port];
      offered_count += int'(offered[port]);
    end

    // Selection
    if (enabled_model && !pending_model && any_offered) begin
      winner = -1;
      for (int step_index = 1; step_index <= PORTS; step_index++) begin
        int port = (last_winner + step_index) % PORTS;
        if (winner < 0 && offered[port]) winner = port;
      end
      best_class = -1;
      eligible   = 0;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        if (visible(winner * NUM_TC + class_index)) begin
          best_class = class_index;
          eligible++;
        end
      end
      if (eligible > 1) priority_choices++;
      if (eligible > 1 && best_class < NUM_TC - 1) lower_class_choices++;
      if (offered_count > 2) crowded_selections++;
      request_model.port          = port_t'(winner);
      request_model.traffic_class = tc_t'(best_class);
      request_model.edit_mode     = csr.port[winner].edit_mode;
      last_winner                 = winner;
      selections++;
      pending_model = 1'b1;
    end else if (!enabled_model) begin
      if (pending_model) withdrawals++;
      pending_model = 1'b0;
    end else if (accept) begin
      pending_model = 1'b0;
    end

    // Accepted dequeue: queue manager and MAC
    if (accept) begin
      flight_t     flight;
      cht_tx_rec_t rec;
      queue = int'(dequeue.port) * NUM_TC + int'(dequeue.traffic_class);
      if (!visible(queue)) fail($sformatf("dequeue of queue %0d without a visible head", queue));
      rec                 = queue_model[queue].pop_front();
      hide_until[queue]   = cycle + 1 + $urandom_range(1, 4);
      flight.port         = int'(dequeue.port);
      flight.accept_cycle = cycle;
      flight.edited       = edited_length(request_model.edit_mode, rec);
      if (csr.port[flight.port].edit_mode != request_model.edit_mode) mode_races++;
      flights.push_back(flight);
      last_accept_cycle[flight.port] = cycle;
      in_flight[flight.port]++;
      mac_frames[flight.port].push_back('{flight.port, flight.edited,
                                        cycle + $urandom_range(loop_min, loop_max)});
    end

    // Outstanding count, model of the next cycle
    for (int port = 0; port < PORTS; port++) begin
      port_open_model[port] = outstanding_model[port] < longint'(csr.port[port].byte_limit);
      outstanding_model[port] -= longint'(mac_bytes[port]);
    end
    for (int index = 0; index < flights.size(); index++) begin
      if (cycle - flights[index].accept_cycle == 2) begin
        outstanding_model[flights[index].port] += flights[index].edited;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (outstanding_model[port] < 0) fail("MAC model accepted bytes that were not dequeued");
    end
    while (flights.size() != 0 && cycle - flights[0].accept_cycle >= 2) void'(flights.pop_front());

    // Observed state against the model, after this edge
    if (pending_model && !enabled_model) fail("model kept a request while disabled");

    // Enable is taken through a register
    enabled_model = enable;

    // Drive the next cycle
    drive_next();
  endtask

  // Compare the kept per-port state one cycle late, when the design has
  // taken the same edge
  always @(negedge clk) begin
    if (rst_n && cycle > 0) begin
      for (int port = 0; port < PORTS; port++) begin
        if (longint'(dut.outstanding[port][0]) != outstanding_model[port]) begin
          fail($sformatf(
               "outstanding of port %0d is %0d, model expects %0d",
               port,
               dut.outstanding[port][0],
               outstanding_model[port]
               ));
        end
        if (dut.outstanding[port][1] != '0) begin
          fail($sformatf("preemptable outstanding of port %0d is %0d", port,
                         dut.outstanding[port][1]));
        end
        checks += 2;
      end
    end
  end

  task automatic drive_next();
    logic        [NUM_TQ-1:0]      shown;
    cht_tx_rec_t [NUM_TQ-1:0]      heads;
    logic        [ PORTS-1:0][CHANNELS-1:0][3:0] beats;
    logic        [ PORTS-1:0][CHANNELS-1:0]      ends;
    logic        [ PORTS-1:0][CHANNELS-1:0]      allow;
    // Arrivals
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      if (queue / NUM_TC < active_ports && queue_model[queue].size() < 8 && $urandom_range(
              999
          ) < arrival_per_mille) begin
        cht_tx_rec_t rec;
        rec.id = desc_id_t'(next_id);
        rec.t1 = $urandom;
        rec.length =
            len_t'(($urandom_range(3) == 0) ? $urandom_range(64, 1522) : $urandom_range(64, 80));
        rec.marked = 1'b0;
        rec.tag_present = 1'($urandom);
        next_id++;
        queue_model[queue].push_back(rec);
      end
    end

    // Queue manager outputs. Whole vectors are assigned at once, because
    // indexed NBAs in a loop of a task kept only the last index here.
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      shown[queue] = queue_model[queue].size() != 0 && cycle + 1 >= hide_until[queue];
      heads[queue] = shown[queue] ? queue_model[queue][0] : cht_tx_rec_t'($urandom);
    end
    tq_nonempty <= shown;
    tq_head     <= heads;

    // MAC beats, and frames in flight as the queue manager counts them
    beats = '0;
    ends  = '0;
    for (int port = 0; port < PORTS; port++) begin
      int take = 0;
      if (frame_sent[port][0]) in_flight[port]--;
      if (mac_frames[port].size() != 0 && mac_frames[port][0].start_cycle <= cycle
          && (cycle % beat_every[port]) == 0) begin
        take = (mac_frames[port][0].remaining < 8) ? mac_frames[port][0].remaining : 8;
        mac_frames[port][0].remaining -= take;
        if (mac_frames[port][0].remaining == 0) begin
          void'(mac_frames[port].pop_front());
          ends[port][0] = 1'b1;
        end
      end
      beats[port][0] = 4'(take);
    end
    mac_bytes  <= beats;
    frame_sent <= ends;

    // Port register writes while frames are in flight
    if ($urandom_range(99) < mode_change_percent) begin
      csr.port[$urandom_range(PORTS-1)].edit_mode <= 2'($urandom);
    end

    // Queue manager full for a random stretch of cycles. The preemptable
    // channel's allow is random and must not matter.
    if (allow_percent < 100) begin
      for (int port = 0; port < PORTS; port++) begin
        if (allow_hold[port] > 0) begin
          allow_hold[port]--;
        end else begin
          logic next;
          next = ($urandom_range(99) < allow_percent);
          if (!allow_random[port] && next) allow_releases++;
          allow_random[port] = next;
          allow_hold[port]   = $urandom_range(1, 40);
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      allow[port][0] = allow_random[port] && in_flight[port] < FLIGHT_LIMIT;
      allow[port][1] = 1'($urandom);
    end
    port_allow <= allow;

    dequeue_ready <= ($urandom_range(99) < ready_percent);
    now           <= now + 1'b1;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      step();
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int unsigned seed;
  int          run_length;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));

    checks              = 0;
    cycle               = 0;
    next_id             = 0;
    selections          = 0;
    priority_choices    = 0;
    lower_class_choices = 0;
    crowded_selections  = 0;
    limit_blocks        = 0;
    withdrawals         = 0;
    backpressure_cycles = 0;
    mode_races          = 0;
    mode_change_percent = 0;
    allow_blocks        = 0;
    allow_releases      = 0;
    allow_percent       = 100;
    flight_blocks       = 0;
    pending_model       = 1'b0;
    enabled_model       = 1'b0;
    request_model       = '0;
    last_winner         = PORTS - 1;
    run_length          = 6000;

    // Defaults, then the scenario
    arrival_per_mille   = 20;
    ready_percent       = 100;
    active_ports        = PORTS;
    loop_min            = 3;
    loop_max            = 40;
    csr                 = '0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      csr.port[port].edit_mode  = 2'($urandom_range(3));
      csr.port[port].byte_limit = 16'd4000;
    end
    for (int port = 0; port < PORTS; port++) begin
      beat_every[port] = 1;
    end

    case (test_name)
      "priority": begin
        active_ports    = 2;
        arrival_per_mille = 5;
      end
      "round_robin": begin
        arrival_per_mille = 400;
      end
      "byte_limit": begin
        arrival_per_mille = 300;
        for (int port = 0; port < MAX_PORTS; port++) begin
          csr.port[port].byte_limit = 16'($urandom_range(1, 300));
        end
        for (int port = 0; port < PORTS; port++) begin
          beat_every[port] = $urandom_range(1, 6);
        end
      end
      "mode_change": begin
        arrival_per_mille   = 300;
        ready_percent       = 60;
        mode_change_percent = 40;
      end
      "port_allow": begin
        arrival_per_mille = 200;
        allow_percent     = 50;
      end
      "random": begin
        arrival_per_mille = 80;
        ready_percent = 70;
        for (int port = 0; port < MAX_PORTS; port++) begin
          csr.port[port].byte_limit = 16'($urandom_range(0, 2000));
        end
        for (int port = 0; port < PORTS; port++) begin
          beat_every[port] = $urandom_range(1, 4);
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    for (int port = 0; port < PORTS; port++) begin
      outstanding_model[port] = 0;
      last_accept_cycle[port] = -100;
      port_open_model[port]   = 1'b0;
      allow_hold[port]        = 0;
      allow_random[port]      = 1'b1;
      in_flight[port]         = 0;
    end
    for (int queue = 0; queue < NUM_TQ; queue++) hide_until[queue] = 0;

    // Local time starts close to the wrap
    rst_n           = 1'b0;
    enable          = 1'b0;
    now             = 32'hFFFF_F000;
    tq_nonempty     = '0;
    tq_head         = '0;
    dequeue_ready   = 1'b1;
    mac_bytes       = '0;
    frame_sent      = '0;
    sync_time       = 64'd1_000_000;
    sync_time_valid = 1'b0;
    tbl_req         = '0;
    port_allow      = '1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Nothing may be requested before enable
    run_cycles(200);
    if (selections != 0) fail("selection while enable was low");

    @(negedge clk);
    enable = 1'b1;
    for (int chunk = 0; chunk < run_length / 500; chunk++) begin
      run_cycles(500);
      if (test_name == "random") begin
        @(negedge clk);
        enable = 1'b0;
        run_cycles($urandom_range(1, 3));
        @(negedge clk);
        enable = 1'b1;
      end
    end

    $display("coverage: lower_class_choices=%0d", lower_class_choices);
    $display(
        "coverage: selections=%0d priority_choices=%0d crowded=%0d limit_blocks=%0d withdrawals=%0d backpressure=%0d",
        selections, priority_choices, crowded_selections, limit_blocks, withdrawals,
        backpressure_cycles);
    $display("coverage: mode_races=%0d", mode_races);
    $display("coverage: allow_blocks=%0d allow_releases=%0d flight_blocks=%0d", allow_blocks,
             allow_releases, flight_blocks);

    if (selections < 250) fail("too few selections");
    case (test_name)
      "priority": begin
        if (priority_choices < 100) fail("too few choices between classes");
        if (lower_class_choices < 50) fail("too few choices won below class 7");
      end
      "round_robin":
      if (crowded_selections < 100) fail("too few selections among three or more ports");
      "byte_limit": if (limit_blocks < 100) fail("byte limit never held back a port");
      "mode_change":
      if (mode_races < 20) fail("too few mode changes between selection and acceptance");
      "port_allow": begin
        if (allow_blocks < 100) fail("port_allow never held back an open port");
        if (allow_releases < 20) fail("too few ports released by port_allow");
      end
      "random": begin
        if (withdrawals == 0) fail("no request was withdrawn by enable");
        if (backpressure_cycles == 0) fail("no request was held by dequeue_ready");
      end
      default: ;
    endcase

    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
