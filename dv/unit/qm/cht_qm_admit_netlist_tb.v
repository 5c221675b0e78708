// =============================================================================
// cht_qm_admit_netlist_tb.v : four-state bench of the buffer admission netlist
// =============================================================================

`timescale 1ns / 1ps

module cht_qm_admit_netlist_tb;

`ifdef CHT_BUILD_SMALL
  localparam integer PORTS = 8;
  localparam integer DESCRIPTORS = 4096;
  localparam BUILD = "small";
`else
  localparam integer PORTS = 16;
  localparam integer DESCRIPTORS = 16384;
  localparam BUILD = "large";
`endif

  localparam integer MAX_PORTS = 16;
  localparam integer NUM_TC = 8;
  localparam integer COUNT_W = 15;
  localparam integer PORT_W = 4;
  localparam integer TC_W = 3;
  localparam integer REFRESH_CYCLES = 2 * (PORTS + 8) + 2;
  localparam integer WATCHDOG_CYCLES = 200_000;

  localparam [1:0] POOL_CLASS = 2'd0;
  localparam [1:0] POOL_PORT = 2'd1;
  localparam [1:0] POOL_SHARED = 2'd2;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  reg                          clk = 1'b0;
  reg                          rst_n = 1'b0;
  reg                          phase = 1'b0;
  reg  [   NUM_TC*COUNT_W-1:0] class_min;
  reg  [MAX_PORTS*COUNT_W-1:0] port_min;
  reg  [         NUM_TC*4-1:0] alpha;
  reg  [         NUM_TC*4-1:0] marked_alpha;
  reg                          enq_fire = 1'b0;
  reg  [           PORT_W-1:0] enq_port = '0;
  reg  [             TC_W-1:0] enq_class = '0;
  reg                          enq_marked = 1'b0;
  wire                         init_done;
  wire                         decision_valid;
  wire                         decision_admit;
  wire [                  1:0] decision_pool;
  wire [           PORT_W-1:0] decision_port;
  wire [             TC_W-1:0] decision_class;

  cht_qm_admit_shell u_shell (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .class_min     (class_min),
      .port_min      (port_min),
      .alpha         (alpha),
      .marked_alpha  (marked_alpha),
      .enq_fire      (enq_fire),
      .enq_port      (enq_port),
      .enq_class     (enq_class),
      .enq_marked    (enq_marked),
      .init_done     (init_done),
      .decision_valid(decision_valid),
      .decision_admit(decision_admit),
      .decision_pool (decision_pool),
      .decision_port (decision_port),
      .decision_class(decision_class)
  );

  always #1 clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= !phase;
  end

  // ===========================================================================
  // Reference model of the admission rules
  // ===========================================================================

  integer              class_min_value   [   NUM_TC];
  integer              port_min_value    [MAX_PORTS];
  integer              alpha_value       [   NUM_TC];
  integer              marked_alpha_value[   NUM_TC];
  integer              class_reserved    [MAX_PORTS] [NUM_TC];
  integer              port_reserved     [MAX_PORTS];
  integer              class_shared      [MAX_PORTS] [NUM_TC];
  integer              shared_used;

  integer              cycle = 0;
  integer              checks = 0;
  integer              admitted = 0;
  integer              refused = 0;
  integer              pool_count        [        3];

  // Enqueues waiting for their decision
  reg     [PORT_W-1:0] sent_port         [        $];
  reg     [  TC_W-1:0] sent_class        [        $];
  reg                  sent_marked       [        $];

  function automatic integer expected_shared_limit();
    integer limit;
    integer port_sum;
    integer class_sum;
    port_sum  = 0;
    class_sum = 0;
    for (int q = 0; q < PORTS; q++) port_sum = port_sum + port_min_value[q];
    for (int k = 0; k < NUM_TC; k++) class_sum = class_sum + class_min_value[k];
    limit = DESCRIPTORS - port_sum - PORTS * class_sum;
    return limit;
  endfunction

  function automatic integer threshold(integer log2, integer shared_free);
    longint value;
    if (log2 >= 0) value = longint'(shared_free) << log2;
    else value = longint'(shared_free) >> (-log2);
    return integer'(value & 64'h3F_FFFF);
  endfunction

  // Pool of the expected decision, or -1 for a refusal
  function automatic integer expected_pool(integer port, integer class_index, bit marked);
    integer shared_free;
    integer log2;
    if (!marked && class_reserved[port][class_index] < class_min_value[class_index])
      return POOL_CLASS;
    if (!marked && port_reserved[port] < port_min_value[port]) return POOL_PORT;
    shared_free = expected_shared_limit() - shared_used;
    if (shared_free < 0) shared_free = 0;
    log2 = marked ? marked_alpha_value[class_index] : alpha_value[class_index];
    if (class_shared[port][class_index] < threshold(log2, shared_free)) return POOL_SHARED;
    return -1;
  endfunction

  task automatic fail(input string message);
    $display("TEST FAILED admit_netlist (%0s build) at cycle %0d: %0s", BUILD, cycle, message);
    $finish;
  endtask

  // ===========================================================================
  // Decision check
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    if (rst_n && init_done === 1'b1) begin
      if (decision_valid !== 1'b0 && decision_valid !== 1'b1) fail("decision_valid is unknown");
      if (decision_valid) begin
        integer port;
        integer class_index;
        integer pool;
        bit     marked;
        if (sent_port.size() == 0) fail("decision without an enqueue");
        port        = sent_port.pop_front();
        class_index = sent_class.pop_front();
        marked      = sent_marked.pop_front();
        pool        = expected_pool(port, class_index, marked);
        if (decision_port !== port[PORT_W-1:0] || decision_class !== class_index[TC_W-1:0])
          fail($sformatf(
               "decision for port %0d class %0d, expected port %0d class %0d",
               decision_port,
               decision_class,
               port,
               class_index
               ));
        if (decision_admit !== 1'b0 && decision_admit !== 1'b1)
          fail($sformatf(
               "decision_admit is %b after %0d shared admissions", decision_admit, shared_used));
        if (decision_admit !== (pool >= 0))
          fail($sformatf(
               "port %0d class %0d marked %0d %0s with %0d held in the shared pool, expected %0s (shared_limit %0d)",
               port,
               class_index,
               marked,
               decision_admit ? "admitted" : "refused",
               shared_used,
               pool >= 0 ? "admission" : "refusal",
               expected_shared_limit()
               ));
        if (pool >= 0 && decision_pool !== pool[1:0])
          fail($sformatf("pool %0d, expected %0d", decision_pool, pool));
        checks = checks + 1;

        // Counters after the decision
        if (pool == POOL_CLASS) class_reserved[port][class_index]++;
        if (pool == POOL_PORT) port_reserved[port]++;
        if (pool == POOL_SHARED) begin
          class_shared[port][class_index]++;
          shared_used++;
        end
        if (pool >= 0) begin
          admitted++;
          pool_count[pool]++;
        end else begin
          refused++;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic enqueue(input integer port, input integer class_index, input bit marked,
                         input integer count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      if (phase) @(negedge clk);
      enq_fire   = 1'b1;
      enq_port   = port[PORT_W-1:0];
      enq_class  = class_index[TC_W-1:0];
      enq_marked = marked;
      sent_port.push_back(port[PORT_W-1:0]);
      sent_class.push_back(class_index[TC_W-1:0]);
      sent_marked.push_back(marked);
      @(negedge clk);
      enq_fire = 1'b0;
    end
  endtask

  task automatic settle();
    while (sent_port.size() != 0) @(posedge clk);
  endtask

  task automatic report(input string step, input integer before_admitted,
                        input integer before_refused);
    $display("%0s: %0d admitted, %0d refused, %0d held in the shared pool of %0d", step,
             admitted - before_admitted, refused - before_refused, shared_used,
             expected_shared_limit());
  endtask

  integer limit;
  integer first_admitted;
  integer first_refused;

  initial begin
    // Distinct minimums, with unused ports set to catch a sum over too many
    for (int k = 0; k < NUM_TC; k++) begin
      class_min_value[k]    = k + 10;
      alpha_value[k]        = 0;
      marked_alpha_value[k] = 0;
    end
    marked_alpha_value[1] = 7;
    for (int q = 0; q < MAX_PORTS; q++) begin
      port_min_value[q] = q < PORTS ? 40 + 3 * q : 500 + q;
      port_reserved[q]  = 0;
      for (int k = 0; k < NUM_TC; k++) begin
        class_reserved[q][k] = 0;
        class_shared[q][k]   = 0;
      end
    end
    shared_used = 0;
    for (int pool = 0; pool < 3; pool++) pool_count[pool] = 0;
    for (int k = 0; k < NUM_TC; k++) begin
      class_min[k*COUNT_W+:COUNT_W] = class_min_value[k][COUNT_W-1:0];
      alpha[k*4+:4]                 = alpha_value[k][3:0];
      marked_alpha[k*4+:4]          = marked_alpha_value[k][3:0];
    end
    for (int q = 0; q < MAX_PORTS; q++)
    port_min[q*COUNT_W+:COUNT_W] = port_min_value[q][COUNT_W-1:0];
    limit = expected_shared_limit();

    // Reset and initialization
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (init_done !== 1'b1) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES / 2) fail("init_done never rose");
    end
    repeat (REFRESH_CYCLES) @(posedge clk);

    // Marked frames of one class at alpha 0 stop at half the pool
    first_admitted = admitted;
    first_refused  = refused;
    enqueue(3, 6, 1'b1, limit / 2 + 16);
    settle();
    report("marked, port 3 class 6, alpha 0", first_admitted, first_refused);

    // Marked frames at alpha 7 take the pool to its edge
    first_admitted = admitted;
    first_refused  = refused;
    enqueue(PORTS - 1, 1, 1'b1, limit - shared_used + 16);
    settle();
    report($sformatf("marked, port %0d class 1, alpha 7", PORTS - 1), first_admitted,
           first_refused);

    // Unmarked frames fill their class and port reserves, then find no room
    first_admitted = admitted;
    first_refused  = refused;
    enqueue(0, 2, 1'b0, class_min_value[2] + port_min_value[0] + 16);
    settle();
    report("unmarked, port 0 class 2, alpha 0", first_admitted, first_refused);

    if (pool_count[POOL_SHARED] == 0 || pool_count[POOL_CLASS] == 0 ||
        pool_count[POOL_PORT] == 0 || refused == 0)
      fail("a pool or the refusal was never reached");
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

endmodule
