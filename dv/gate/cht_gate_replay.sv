// =============================================================================
// cht_gate_replay.sv : netlist outputs replayed in place of cht_tm
// =============================================================================

`include "cht_gate_ports.svh"

module cht_gate_replay
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG       = CHT_BUILD,
    parameter type      desc_t    = cht_desc_t,
    parameter type      rdreq_t   = cht_rdreq_t,
    parameter type      discard_t = cht_discard_t,
    parameter type      enq_t     = cht_enq_t,
    parameter type      job_t     = cht_job_t
) (
    input logic clk,
    input logic rst_n,

    input  logic  desc_valid,
    output logic  desc_ready,
    input  desc_t desc,

    output logic   rdreq_valid,
    input  logic   rdreq_ready,
    output rdreq_t rdreq,

    output logic     discard_valid,
    input  logic     discard_ready,
    output discard_t discard,

    input  logic [CFG.ports-1:0]                  s_axis_tvalid,
    output logic [CFG.ports-1:0]                  s_axis_tready,
    input  logic [CFG.ports-1:0][AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic [CFG.ports-1:0]                  s_axis_tlast,
    input  logic [CFG.ports-1:0]                  s_axis_tuser,

    output logic [CFG.ports-1:0]                  m_axis_tvalid,
    input  logic [CFG.ports-1:0]                  m_axis_tready,
    output logic [CFG.ports-1:0][AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic [CFG.ports-1:0]                  m_axis_tlast,
    output logic [CFG.ports-1:0]                  m_axis_tuser,

    input  logic [CFG.ports-1:0]                  s_axis_pre_tvalid,
    output logic [CFG.ports-1:0]                  s_axis_pre_tready,
    input  logic [CFG.ports-1:0][AXIS_DATA_W-1:0] s_axis_pre_tdata,
    input  logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] s_axis_pre_tkeep,
    input  logic [CFG.ports-1:0]                  s_axis_pre_tlast,
    input  logic [CFG.ports-1:0]                  s_axis_pre_tuser,

    output logic [CFG.ports-1:0]                  m_axis_pre_tvalid,
    input  logic [CFG.ports-1:0]                  m_axis_pre_tready,
    output logic [CFG.ports-1:0][AXIS_DATA_W-1:0] m_axis_pre_tdata,
    output logic [CFG.ports-1:0][AXIS_KEEP_W-1:0] m_axis_pre_tkeep,
    output logic [CFG.ports-1:0]                  m_axis_pre_tlast,
    output logic [CFG.ports-1:0]                  m_axis_pre_tuser,

    output logic [CFG.ports-1:0] hold_request,

    output logic [TIME_W-1:0] local_time,
    input  logic [SYNC_W-1:0] sync_time,
    input  logic              sync_time_valid,

    input  logic                    pclk,
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq
);

  localparam int NUM_TQ = tx_queues(CFG);

  // ===========================================================================
  // Probed nets, named as in cht_tm
  // ===========================================================================

  logic                             init_done;
  logic                             release_valid;
  logic                             release_ready;
  cht_release_t                     release_entry;
  logic                             dequeue_valid;
  logic                             dequeue_ready;
  cht_dequeue_t                     dequeue;
  logic                [NUM_TQ-1:0] tq_nonempty;
  logic                             filter_enq_valid;
  logic                             filter_enq_ready;
  logic                             check_req_valid;
  logic                             check_req_ready;
  cht_head_check_req_t              check_req;
  logic                             check_rsp_valid;
  cht_head_check_rsp_t              check_rsp;

  localparam int INPUT_W = $bits(`CHT_GATE_INPUTS);
  localparam int STIMULUS_W = INPUT_W + 2;
  localparam int OBSERVED_W = $bits({`CHT_GATE_OUTPUTS, `CHT_GATE_PROBES});

  logic [OBSERVED_W-1:0] observed;
  logic [STIMULUS_W-1:0] driven;

  assign {`CHT_GATE_OUTPUTS, `CHT_GATE_PROBES} = observed;
  assign driven = {clk, pclk, `CHT_GATE_INPUTS};

  // ===========================================================================
  // Failure and hex lines
  // ===========================================================================

  function automatic void replay_fail(string message);
    $display("TEST FAILED gate replay at %0t ps: %s", $time, message);
    $fatal(1, "TEST FAILED");
  endfunction

  // Unknown digits of the netlist trace read as zero and are counted here.
  // The gate bench has already failed any that a valid qualifies.
  longint unsigned unknown_digits;

  function automatic logic [OBSERVED_W-1:0] parse_observed(string digits);
    logic [OBSERVED_W-1:0] value = '0;
    int                    count = digits.len();
    for (int i = 0; i < count; i++) begin
      byte        character = digits[count-1-i];
      logic [3:0] nibble;
      if (character >= "0" && character <= "9") nibble = 4'(character - "0");
      else if (character >= "a" && character <= "f") nibble = 4'(character - "a" + 10);
      else if (character >= "A" && character <= "F") nibble = 4'(character - "A" + 10);
      else if (character inside {"x", "X", "z", "Z"}) begin
        nibble = 4'h0;
        unknown_digits++;
      end else begin
        replay_fail($sformatf("bad digit '%c' in the netlist trace", character));
      end
      for (int b = 0; b < 4; b++) if (4 * i + b < OBSERVED_W) value[4*i+b] = nibble[b];
    end
    return value;
  endfunction

  function automatic string open_argument(string plusarg);
    string path;
    if (!$value$plusargs({plusarg, "=%s"}, path)) replay_fail({"+", plusarg, " is not given"});
    return path;
  endfunction

  // ===========================================================================
  // Netlist outputs
  // ===========================================================================
  // Each value takes effect through a nonblocking assignment at its recorded
  // time, so the monitors at a clock edge still see the values of the ending
  // cycle, exactly as with the RTL.

  longint          outputs_end;
  bit              outputs_ended;
  longint unsigned output_lines;

  initial begin
    string  path = open_argument("gate_outputs");
    int     handle = $fopen(path, "r");
    string  line;
    string  digits;
    longint at;
    if (handle == 0) replay_fail({"cannot read ", path});
    observed      = '0;
    outputs_ended = 0;
    while ($fgets(
        line, handle
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "end %d", at) == 1) begin
        outputs_end   = at;
        outputs_ended = 1;
        break;
      end
      if ($sscanf(line, "%d %s", at, digits) != 2) replay_fail({"unparsed trace line: ", line});
      if (at > longint'($time)) #(at - longint'($time));
      observed <= parse_observed(digits);
      output_lines++;
    end
    $fclose(handle);
    if (!outputs_ended) replay_fail("the netlist trace has no end line");
  end

  // ===========================================================================
  // Stimulus check
  // ===========================================================================
  // At every rising edge of either clock the inputs that the testbench drives
  // must equal the recorded ones before that edge, and the recording must
  // have the same edge at the same time.

  int                               stimulus_handle;
  bit                               stimulus_next;
  longint                           next_time;
  logic            [STIMULUS_W-1:0] next_value;
  logic            [STIMULUS_W-1:0] expected;
  longint unsigned                  clk_edges;
  longint unsigned                  pclk_edges;

  function automatic void read_stimulus();
    string line;
    string digits;
    stimulus_next = 0;
    while ($fgets(
        line, stimulus_handle
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "end %d", next_time) == 1) return;
      if ($sscanf(line, "%d %h", next_time, next_value) != 2)
        replay_fail({"unparsed stimulus line: ", line});
      stimulus_next = 1;
      return;
    end
  endfunction

  initial begin
    stimulus_handle = $fopen(open_argument("gate_stimulus"), "r");
    if (stimulus_handle == 0) replay_fail("cannot read the stimulus");
    expected = 'x;
    read_stimulus();
  end

  function automatic void check_edge(int clock_bit, string name);
    while (stimulus_next && next_time < longint'($time)) begin
      expected = next_value;
      read_stimulus();
    end
    if (!stimulus_next || next_time != longint'($time) || next_value[clock_bit] !== 1'b1)
      replay_fail($sformatf("%s rises where the recording has no such edge", name));
    if (driven[INPUT_W-1:0] !== expected[INPUT_W-1:0])
      replay_fail($sformatf(
                  "inputs before the %s edge differ from the recording\n  driven   %h\n  recorded %h",
                  name,
                  driven[INPUT_W-1:0],
                  expected[INPUT_W-1:0]
                  ));
    if (outputs_ended && longint'($time) > outputs_end)
      replay_fail($sformatf("the netlist trace ends at %0d ps", outputs_end));
  endfunction

  always @(posedge clk) begin
    check_edge(STIMULUS_W - 1, "clk");
    clk_edges++;
  end

  always @(posedge pclk) begin
    check_edge(STIMULUS_W - 2, "pclk");
    pclk_edges++;
  end

  final
    $display(
        "gate replay: %0d clk and %0d pclk edges matched the stimulus, %0d netlist output lines, %0d unknown digits read as zero",
        clk_edges,
        pclk_edges,
        output_lines,
        unknown_digits
    );

endmodule
