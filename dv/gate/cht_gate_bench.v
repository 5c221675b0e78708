// =============================================================================
// cht_gate_bench.v : stimulus replay bench for cht_tm netlists
// =============================================================================

`timescale 1ps / 1fs

`include "cht_gate_ports.svh"
`include "cht_gate_widths.vh"

module cht_gate_bench;

  localparam P          = `CHT_GATE_W_PORTS;
  localparam INPUT_W    = `CHT_GATE_W_INPUTS;
  localparam STIMULUS_W = INPUT_W + 2;
  localparam OBSERVED_W = `CHT_GATE_W_OUTPUTS + `CHT_GATE_W_PROBES;

  // Inputs are applied this long after their recorded time, or halfway to the
  // next recorded event where that is nearer
  localparam real APPLY_PS = 100.0;

  // ===========================================================================
  // Ports
  // ===========================================================================

  reg                               clk;
  reg                               pclk;
  reg  [               INPUT_W-1:0] applied;

  wire                              rst_n;
  wire                              presetn;
  wire                              desc_valid;
  wire [     `CHT_GATE_W_desc-1:0] desc;
  wire                              rdreq_ready;
  wire                              discard_ready;
  wire [                     P-1:0] s_axis_tvalid;
  wire [P*`CHT_GATE_W_data-1:0]     s_axis_tdata;
  wire [P*`CHT_GATE_W_keep-1:0]     s_axis_tkeep;
  wire [                     P-1:0] s_axis_tlast;
  wire [                     P-1:0] s_axis_tuser;
  wire [                     P-1:0] m_axis_tready;
  wire [                     P-1:0] s_axis_pre_tvalid;
  wire [P*`CHT_GATE_W_data-1:0]     s_axis_pre_tdata;
  wire [P*`CHT_GATE_W_keep-1:0]     s_axis_pre_tkeep;
  wire [                     P-1:0] s_axis_pre_tlast;
  wire [                     P-1:0] s_axis_pre_tuser;
  wire [                     P-1:0] m_axis_pre_tready;
  wire [     `CHT_GATE_W_sync-1:0] sync_time;
  wire                              sync_time_valid;
  wire                              psel;
  wire                              penable;
  wire                              pwrite;
  wire [    `CHT_GATE_W_paddr-1:0] paddr;
  wire [    `CHT_GATE_W_pdata-1:0] pwdata;
  wire [  `CHT_GATE_W_pdata/8-1:0] pstrb;
  wire [                       2:0] pprot;

  wire                              desc_ready;
  wire                              rdreq_valid;
  wire [    `CHT_GATE_W_rdreq-1:0] rdreq;
  wire                              discard_valid;
  wire [  `CHT_GATE_W_discard-1:0] discard;
  wire [                     P-1:0] s_axis_tready;
  wire [                     P-1:0] m_axis_tvalid;
  wire [P*`CHT_GATE_W_data-1:0]     m_axis_tdata;
  wire [P*`CHT_GATE_W_keep-1:0]     m_axis_tkeep;
  wire [                     P-1:0] m_axis_tlast;
  wire [                     P-1:0] m_axis_tuser;
  wire [                     P-1:0] s_axis_pre_tready;
  wire [                     P-1:0] m_axis_pre_tvalid;
  wire [P*`CHT_GATE_W_data-1:0]     m_axis_pre_tdata;
  wire [P*`CHT_GATE_W_keep-1:0]     m_axis_pre_tkeep;
  wire [                     P-1:0] m_axis_pre_tlast;
  wire [                     P-1:0] m_axis_pre_tuser;
  wire [                     P-1:0] hold_request;
  wire [     `CHT_GATE_W_time-1:0] local_time;
  wire [    `CHT_GATE_W_pdata-1:0] prdata;
  wire                              pready;
  wire                              pslverr;
  wire                              irq;

  assign `CHT_GATE_INPUTS = applied;

  cht_tm u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc             (desc),
      .rdreq_valid      (rdreq_valid),
      .rdreq_ready      (rdreq_ready),
      .rdreq            (rdreq),
      .discard_valid    (discard_valid),
      .discard_ready    (discard_ready),
      .discard          (discard),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .s_axis_pre_tvalid(s_axis_pre_tvalid),
      .s_axis_pre_tready(s_axis_pre_tready),
      .s_axis_pre_tdata (s_axis_pre_tdata),
      .s_axis_pre_tkeep (s_axis_pre_tkeep),
      .s_axis_pre_tlast (s_axis_pre_tlast),
      .s_axis_pre_tuser (s_axis_pre_tuser),
      .m_axis_pre_tvalid(m_axis_pre_tvalid),
      .m_axis_pre_tready(m_axis_pre_tready),
      .m_axis_pre_tdata (m_axis_pre_tdata),
      .m_axis_pre_tkeep (m_axis_pre_tkeep),
      .m_axis_pre_tlast (m_axis_pre_tlast),
      .m_axis_pre_tuser (m_axis_pre_tuser),
      .hold_request     (hold_request),
      .local_time       (local_time),
      .sync_time        (sync_time),
      .sync_time_valid  (sync_time_valid),
      .pclk             (pclk),
      .presetn          (presetn),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // ===========================================================================
  // Probes
  // ===========================================================================

  wire                              init_done;
  wire                              release_valid;
  wire                              release_ready;
  wire [`CHT_GATE_W_release_entry-1:0] release_entry;
  wire                              dequeue_valid;
  wire                              dequeue_ready;
  wire [  `CHT_GATE_W_dequeue-1:0] dequeue;
  wire [       `CHT_GATE_W_TQ-1:0] tq_nonempty;
  wire                              filter_enq_valid;
  wire                              filter_enq_ready;
  wire                              check_req_valid;
  wire                              check_req_ready;
  wire [`CHT_GATE_W_check_req-1:0] check_req;
  wire                              check_rsp_valid;
  wire [`CHT_GATE_W_check_rsp-1:0] check_rsp;

  // The netlist keeps the hierarchy, so these nets keep their RTL names
`ifdef CHT_GATE_NETLIST
  `include "cht_gate_netlist_probes.vh"
`else
  assign init_done        = u_dut.init_done;
  assign release_valid    = u_dut.release_valid;
  assign release_ready    = u_dut.release_ready;
  assign release_entry    = u_dut.release_entry;
  assign dequeue_valid    = u_dut.dequeue_valid;
  assign dequeue_ready    = u_dut.dequeue_ready;
  assign dequeue          = u_dut.dequeue;
  assign tq_nonempty      = u_dut.tq_nonempty;
  assign filter_enq_valid = u_dut.filter_enq_valid;
  assign filter_enq_ready = u_dut.filter_enq_ready;
  assign check_req_valid  = u_dut.check_req_valid;
  assign check_req_ready  = u_dut.check_req_ready;
  assign check_req        = u_dut.check_req;
  assign check_rsp_valid  = u_dut.check_rsp_valid;
  assign check_rsp        = u_dut.check_rsp;
`endif

  wire [OBSERVED_W-1:0] observed = {`CHT_GATE_OUTPUTS, `CHT_GATE_PROBES};

  // ===========================================================================
  // Known-value checks
  // ===========================================================================
  // Checked before every recorded event once both resets have been released,
  // which are exactly the points at which the testbench samples. Data must be
  // known wherever its valid or the APB access phase qualifies it.

  reg        after_reset;
  reg        core_in_reset;
  reg        apb_in_reset;
  integer    errors;
  integer    unknown_events;
  integer    checked_events;
  integer    qualified_checks;

  function unknown;
    input [OBSERVED_W-1:0] value;
    unknown = ^value === 1'bx;
  endfunction

  task report_unknown;
    input [8*24-1:0] name;
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("UNKNOWN %0s at %0d ps", name, $rtoi($realtime));
        $fflush;
      end
    end
  endtask

  task check_known;
    input clk_rise;
    input pclk_rise;
    integer p;
    reg [`CHT_GATE_W_data-1:0] data;
    reg [`CHT_GATE_W_keep-1:0] keep;
    begin
      checked_events = checked_events + 1;
      if (unknown(`CHT_GATE_CONTROLS)) begin
        unknown_events = unknown_events + 1;
        if (unknown(desc_ready)) report_unknown("desc_ready");
        if (unknown(rdreq_valid)) report_unknown("rdreq_valid");
        if (unknown(discard_valid)) report_unknown("discard_valid");
        if (unknown(s_axis_tready)) report_unknown("s_axis_tready");
        if (unknown(m_axis_tvalid)) report_unknown("m_axis_tvalid");
        if (unknown(s_axis_pre_tready)) report_unknown("s_axis_pre_tready");
        if (unknown(m_axis_pre_tvalid)) report_unknown("m_axis_pre_tvalid");
        if (unknown(hold_request)) report_unknown("hold_request");
        if (unknown({pready, pslverr, irq})) report_unknown("pready, pslverr or irq");
      end
      if (unknown({init_done, release_valid, release_ready, dequeue_valid, dequeue_ready,
                   tq_nonempty, filter_enq_valid, filter_enq_ready, check_req_valid,
                   check_req_ready, check_rsp_valid}))
        report_unknown("probe valid or ready");
      if (unknown(local_time)) report_unknown("local_time");
      if (clk_rise) begin
        qualified_checks = qualified_checks + 1;
        if (rdreq_valid === 1'b1 && unknown(rdreq)) report_unknown("rdreq");
        if (discard_valid === 1'b1 && unknown(discard)) report_unknown("discard");
        if (release_valid === 1'b1 && unknown(release_entry)) report_unknown("release_entry");
        if (dequeue_valid === 1'b1 && unknown(dequeue)) report_unknown("dequeue");
        if (check_req_valid === 1'b1 && unknown(check_req)) report_unknown("check_req");
        if (check_rsp_valid === 1'b1 && unknown(check_rsp)) report_unknown("check_rsp");
        for (p = 0; p < P; p = p + 1) begin
          data = m_axis_tdata >> (p * `CHT_GATE_W_data);
          keep = m_axis_tkeep >> (p * `CHT_GATE_W_keep);
          if (m_axis_tvalid[p] === 1'b1 &&
              unknown({data, keep, m_axis_tlast[p], m_axis_tuser[p]}))
            report_unknown("m_axis beat");
          data = m_axis_pre_tdata >> (p * `CHT_GATE_W_data);
          keep = m_axis_pre_tkeep >> (p * `CHT_GATE_W_keep);
          if (m_axis_pre_tvalid[p] === 1'b1 &&
              unknown({data, keep, m_axis_pre_tlast[p], m_axis_pre_tuser[p]}))
            report_unknown("m_axis_pre beat");
        end
      end
      if (pclk_rise && psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
        qualified_checks = qualified_checks + 1;
        if (unknown({prdata, pslverr})) report_unknown("prdata");
      end
    end
  endtask

  // ===========================================================================
  // Output trace
  // ===========================================================================
  // One line per step with any change, at the whole picosecond at or before
  // it, holding the values at the end of that step.

  integer      trace;
  real         last_line;
  reg   [63:0] stamp;

  always @(observed) begin
    if (trace != 0 && $realtime != last_line) begin
      stamp = $rtoi($realtime);
      $fstrobe(trace, "%0d %h", stamp, observed);
      last_line = $realtime;
    end
  end

  // ===========================================================================
  // Replay
  // ===========================================================================

  reg  [8*4096-1:0]     line;
  reg  [8*4096-1:0]     word;
  integer               stimulus;
  integer               fields;
  reg  [STIMULUS_W-1:0] value;
  reg  [STIMULUS_W-1:0] next_value;
  reg  [63:0]           at;
  reg  [63:0]           next_at;
  reg                   have_next;
  reg  [63:0]           end_at;
  real                  step;
  reg  [63:0]           events;
  reg  [63:0]           clk_cycles;
  reg  [1023:0]         path;
  reg  [63:0]           cycle_limit;
  reg                   clk_rise;
  reg  [63:0]           last_unknown_cycle;
  reg  [63:0]           reset_cycle;
  reg                   pclk_rise;

  task bench_fail;
    input [8*80-1:0] message;
    begin
      $display("GATE BENCH FAILED: %0s", message);
      $fatal(1, "GATE BENCH FAILED");
    end
  endtask

  task read_line;
    reg done;
    begin
      have_next = 0;
      done      = stimulus == 0;
      while (!done) begin
        line = 0;
        if ($fgets(line, stimulus) == 0) begin
          done = 1;
        end else if ($sscanf(line, "end %d", end_at) == 1) begin
          $fclose(stimulus);
          stimulus = 0;
          done     = 1;
        end else if ($sscanf(line, "%d %h", next_at, next_value) == 2) begin
          have_next = 1;
          done      = 1;
        end else if ($sscanf(line, "# %s", word) != 1) begin
          $display("unparsed stimulus line: %0s", line);
          bench_fail("unparsed stimulus line");
        end
      end
    end
  endtask

  initial begin
    errors           = 0;
    unknown_events   = 0;
    checked_events   = 0;
    qualified_checks = 0;
    after_reset      = 0;
    core_in_reset    = 0;
    apb_in_reset     = 0;
    events           = 0;
    clk_cycles       = 0;
    last_unknown_cycle = 0;
    reset_cycle      = 0;
    end_at           = 0;
    last_line        = -1.0;
    clk              = 1'bx;
    pclk             = 1'bx;
    applied          = {INPUT_W{1'bx}};

    if (!$value$plusargs("gate_outputs=%s", path)) bench_fail("+gate_outputs is not given");
    trace = $fopen(path, "w");
    $fdisplay(trace, "# outputs %0d", OBSERVED_W);
    $fstrobe(trace, "0 %h", observed);
    last_line = 0.0;

    if (!$value$plusargs("gate_stimulus=%s", path)) bench_fail("+gate_stimulus is not given");
    stimulus = $fopen(path, "r");
    if (stimulus == 0) bench_fail("cannot read the stimulus");

    // A cycle limit cuts the run short to measure the simulator's speed
    if (!$value$plusargs("gate_cycles=%d", cycle_limit)) cycle_limit = 0;

    read_line;
    while (have_next && (cycle_limit == 0 || clk_cycles < cycle_limit)) begin
      value = next_value;
      at    = next_at;
      read_line;

      // Settled values of the ending interval, then the clock edges
      if (at > $realtime) #(at - $realtime);
      clk_rise  = value[STIMULUS_W-1] === 1'b1 && clk === 1'b0;
      pclk_rise = value[STIMULUS_W-2] === 1'b1 && pclk === 1'b0;
      if (after_reset) check_known(clk_rise, pclk_rise);
      else if (unknown(`CHT_GATE_CONTROLS)) last_unknown_cycle = clk_cycles;
      if (clk_rise) clk_cycles = clk_cycles + 1;
      clk  = value[STIMULUS_W-1];
      pclk = value[STIMULUS_W-2];

      step = APPLY_PS;
      if (have_next && (next_at - at) / 2.0 < step) step = (next_at - at) / 2.0;
      #(step);
      applied = value[INPUT_W-1:0];
      events  = events + 1;

      // Reset state as applied
      if (rst_n === 1'b0) core_in_reset = 1;
      if (presetn === 1'b0) apb_in_reset = 1;
      if (!after_reset && core_in_reset && apb_in_reset && rst_n === 1'b1 && presetn === 1'b1) begin
        after_reset = 1;
        reset_cycle = clk_cycles;
      end
      if (clk_rise && clk_cycles % 1024 == 0) begin
`ifdef VERILATOR
        $display("gate bench: %0d clk cycles at %0d ps", clk_cycles, $rtoi($realtime));
`else
        $display("gate bench: %0d clk cycles at %0d ps, %0d event points checked, %0d unknown",
                 clk_cycles, $rtoi($realtime), checked_events, errors);
`endif
        $fflush;
      end
    end

    if (cycle_limit != 0 && clk_cycles >= cycle_limit) begin
      $display("gate bench: stopped after %0d clk cycles at %0d ps, %0d event points checked",
               clk_cycles, $rtoi($realtime), checked_events);
`ifndef VERILATOR
      $display("gate bench: %0d event points with an unknown control output, %0d unknown values",
               unknown_events, errors);
`endif
      $display("GATE BENCH PARTIAL: a cut run neither passes nor writes a complete trace");
      $finish;
    end
    if (end_at > $realtime) #(end_at - $realtime);
    $fdisplay(trace, "end %0d", $rtoi($realtime));
    $fclose(trace);
    trace = 0;

    $display("gate bench: %0d stimulus events, %0d clk cycles, %0d ps simulated", events,
             clk_cycles, $rtoi($realtime));
    if (!after_reset || checked_events == 0) bench_fail("the stimulus never released both resets");
    if (end_at == 0) bench_fail("the stimulus has no end line");

    // A two-state simulator holds no unknown value, so in Verilator these
    // checks cannot fail and only the replay into the testbench checks the run
`ifdef VERILATOR
    $display("gate bench: reset released at clk cycle %0d", reset_cycle);
    $display("GATE BENCH PASSED: trace complete, unknown values are not checked in two-state Verilator");
`else
    $display("gate bench: %0d event points and %0d qualified samples checked for unknown values",
             checked_events, qualified_checks);
    $display("gate bench: %0d event points with an unknown control output", unknown_events);
    $display("gate bench: control outputs known from clk cycle %0d on, reset released at cycle %0d",
             last_unknown_cycle + 1, reset_cycle);
    if (errors != 0) begin
      $display("%0d unknown values after reset", errors);
      bench_fail("unknown values after reset");
    end
    $display("GATE BENCH PASSED: every control output known at %0d event points after reset",
             checked_events);
`endif
    $finish;
  end

endmodule
