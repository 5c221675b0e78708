// =============================================================================
// cht_stats_path.sv : counter lanes of one event source
// =============================================================================

module cht_stats_path #(
    parameter  int                  ENTRIES = 1024,
    parameter  int                  WIDTH   = 32,
    parameter  int                  FIELDS  = 1,
    parameter  logic [FIELDS*8-1:0] FIELD_W = 8'd32,
    parameter  int                  LANES   = 2,
    localparam int                  INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset, one index per cycle
    input logic               clear_valid,
    input logic [INDEX_W-1:0] clear_index,

    // Counter events, at most one per cycle on three lanes and at most one
    // in two cycles on two
    input logic               event_valid,
    input logic [INDEX_W-1:0] event_index,
    input logic [  WIDTH-1:0] event_increment,

    // Table operation, started by a one-cycle pulse while idle
    input  logic             op_start,
    input  logic             op_write,
    input  logic [     15:0] op_index,
    input  logic [WIDTH-1:0] op_wdata,
    output logic             op_idle,
    output logic             op_done,
    output logic [WIDTH-1:0] op_rdata
);

  localparam logic [1:0] CMD_NONE = 2'd0;
  localparam logic [1:0] CMD_ADD = 2'd1;
  localparam logic [1:0] CMD_READ = 2'd2;
  localparam logic [1:0] CMD_LOAD = 2'd3;

  function automatic logic [WIDTH-1:0] field_mask(int field);
    logic [WIDTH-1:0] mask;
    int               lsb;
    lsb = 0;
    for (int k = 0; k < field; k++) lsb += int'(FIELD_W[k*8+:8]);
    mask = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index >= lsb && bit_index < lsb + int'(FIELD_W[field*8+:8])) begin
        mask[bit_index] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [WIDTH-1:0] field_add(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic [WIDTH-1:0] sum;
    sum = '0;
    for (int field = 0; field < FIELDS; field++) begin
      sum = sum | (((a & field_mask(field)) + (b & field_mask(field))) & field_mask(field));
    end
    return sum;
  endfunction

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ISSUE,
    ST_WAIT,
    ST_DONE
  } state_e;

  // ===========================================================================
  // Event register
  // ===========================================================================

  logic               phase;
  logic               event_q;
  logic               event_held;
  logic               event_hold;
  logic               event_pending;
  logic [INDEX_W-1:0] event_index_q;
  logic [  WIDTH-1:0] event_increment_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase      <= 1'b0;
      event_q    <= 1'b0;
      event_held <= 1'b0;
    end else begin
      phase      <= !phase;
      event_q    <= event_valid;
      event_held <= event_hold;
    end
  end

  // A held event keeps its fields, because no event follows it in the next
  // cycle on a path that holds events
  always_ff @(posedge clk) begin
    if (event_valid) begin
      event_index_q     <= event_index;
      event_increment_q <= event_increment;
    end
  end

  assign event_pending = event_q || event_held;

  // ===========================================================================
  // Lane schedule
  // ===========================================================================
  // Lane 0 issues only in cycles of phase 0 and lane 1 only in cycles of
  // phase 1. A command reads its RAM one cycle after issue and writes it four
  // cycles after issue, so reads and writes of one lane fall in different
  // phases and never meet on its single port.

  state_e             state;
  logic   [LANES-1:0] lane_issued;
  logic   [LANES-1:0] lane_take_op;
  logic   [LANES-1:0] lane_take_event;

  if (LANES == 2) begin : g_two_lanes
    // The operation waits for an event on its first lane and displaces the
    // event on its last lane. The displaced event is held one cycle and then
    // issues on the other lane, which the operation has already read.
    always_comb begin
      lane_take_op    = '0;
      lane_take_event = '0;
      event_hold      = 1'b0;
      if (state == ST_ISSUE && !lane_issued[phase] && (!event_q || lane_issued[!phase])) begin
        lane_take_op[phase] = 1'b1;
        event_hold          = event_q;
      end else begin
        lane_take_event[phase] = event_pending;
      end
    end
  end else if (LANES == 3) begin : g_three_lanes
    // The operation reads the two phase lanes in its first two cycles, while
    // the events of those cycles go to the spare lane, and then the spare
    // lane in its third cycle. The spare lane thus issues in three
    // consecutive cycles, which keeps its reads and writes apart.
    localparam logic [1:0] SPARE = 2'd2;

    logic [1:0] phase_lane;

    assign phase_lane = {1'b0, phase};

    always_comb begin
      lane_take_op    = '0;
      lane_take_event = '0;
      event_hold      = 1'b0;
      if (state == ST_ISSUE && !lane_issued[phase_lane]) begin
        lane_take_op[phase_lane] = 1'b1;
        lane_take_event[SPARE]   = event_pending;
      end else begin
        if (state == ST_ISSUE && !lane_issued[SPARE]) begin
          lane_take_op[SPARE] = 1'b1;
        end
        lane_take_event[phase_lane] = event_pending;
      end
    end
  end else begin : g_bad_lanes
    $error("cht_stats_path takes two or three lanes");
  end

  // ===========================================================================
  // Table operation
  // ===========================================================================

  logic                            op_write_q;
  logic [INDEX_W-1:0]              op_index_q;
  logic [  WIDTH-1:0]              op_wdata_q;
  logic [  WIDTH-1:0]              op_sum;
  logic [  LANES-1:0]              lane_returned;
  logic [  LANES-1:0][        1:0] lane_kind;
  logic [  LANES-1:0][INDEX_W-1:0] lane_index;
  logic [  LANES-1:0][  WIDTH-1:0] lane_data;
  logic [  LANES-1:0]              lane_read_valid;
  logic [  LANES-1:0][  WIDTH-1:0] lane_read_value;
  logic [  WIDTH-1:0]              returned_value;

  assign op_idle = (state == ST_IDLE);
  assign op_done = (state == ST_DONE);

  // The operation loads its data into lane 0 and 0 into the others
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_kind[lane]  = CMD_NONE;
      lane_index[lane] = event_index_q;
      lane_data[lane]  = event_increment_q;
      if (lane_take_op[lane]) begin
        lane_kind[lane]  = op_write_q ? CMD_LOAD : CMD_READ;
        lane_index[lane] = op_index_q;
        lane_data[lane]  = (lane == 0) ? op_wdata_q : '0;
      end else if (lane_take_event[lane]) begin
        lane_kind[lane] = CMD_ADD;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      lane_issued   <= '0;
      lane_returned <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          lane_issued   <= '0;
          lane_returned <= '0;
          if (op_start) begin
            state <= (32'(op_index) < ENTRIES) ? ST_ISSUE : ST_DONE;
          end
        end

        ST_ISSUE: begin
          lane_issued   <= lane_issued | lane_take_op;
          lane_returned <= lane_returned | lane_read_valid;
          if (&(lane_issued | lane_take_op)) begin
            state <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          lane_returned <= lane_returned | lane_read_valid;
          if (&(lane_returned | lane_read_valid)) begin
            state <= ST_DONE;
          end
        end

        ST_DONE: state <= ST_IDLE;

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Lanes return one at a time, so the entry is summed as they come
  always_comb begin
    returned_value = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_read_valid[lane]) begin
        returned_value = lane_read_value[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      if (op_start) begin
        op_write_q <= op_write;
        op_index_q <= INDEX_W'(op_index);
        op_wdata_q <= op_wdata;
      end
      op_sum <= '0;
    end else if (|lane_read_valid && !op_write_q) begin
      op_sum <= field_add(op_sum, returned_value);
    end
  end

  assign op_rdata = op_sum;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cht_stats_lane #(
        .ENTRIES(ENTRIES),
        .WIDTH  (WIDTH),
        .FIELDS (FIELDS),
        .FIELD_W(FIELD_W)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_valid(clear_valid),
        .clear_index(clear_index),
        .cmd_kind   (lane_kind[lane]),
        .cmd_index  (lane_index[lane]),
        .cmd_data   (lane_data[lane]),
        .read_valid (lane_read_valid[lane]),
        .read_value (lane_read_value[lane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> state == ST_IDLE);

  a_nothing_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_valid |-> !event_valid && !op_start && state == ST_IDLE);

  a_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> 32'(event_index) < ENTRIES);

  a_op_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> ##[1:7] op_done);

  a_one_return :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_read_valid));

  a_lane_0_phase :
  assert property (@(posedge clk) disable iff (!rst_n) lane_kind[0] != CMD_NONE |-> !phase);

  a_lane_1_phase :
  assert property (@(posedge clk) disable iff (!rst_n) lane_kind[1] != CMD_NONE |-> phase);

  a_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_pending |-> |lane_take_event || event_hold);

  if (LANES == 2) begin : g_two_lane_rules
    a_event_gaps :
    assert property (@(posedge clk) disable iff (!rst_n) event_valid |=> !event_valid);

    a_held_alone :
    assert property (@(posedge clk) disable iff (!rst_n) event_held |-> !event_q && !event_hold);
  end
`endif

endmodule
