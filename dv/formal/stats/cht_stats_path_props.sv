// =============================================================================
// cht_stats_path_props.sv : counter path read window and latency proof
// =============================================================================

module cht_stats_path_props #(
    parameter  int LANES   = 3,
    localparam int ENTRIES = 2,
    localparam int WIDTH   = 4,
    localparam int INDEX_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic               event_valid,
    input logic [INDEX_W-1:0] event_index,
    input logic               op_start,
    input logic [INDEX_W-1:0] op_index,
    input logic [INDEX_W-1:0] tracked
);

  // ===========================================================================
  // Reset and clearing
  // ===========================================================================

  // Formal-only initial value, the solver starts every other register free
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  logic               clearing;
  logic [INDEX_W-1:0] clear_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing    <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      clearing    <= clear_index != INDEX_W'(ENTRIES - 1);
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic             op_idle;
  logic             op_done;
  logic [WIDTH-1:0] op_rdata;

  cht_stats_path #(
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH),
      .FIELDS (1),
      .FIELD_W(8'(WIDTH)),
      .LANES  (LANES)
  ) u_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid    (clearing),
      .clear_index    (clear_index),
      .event_valid    (event_valid),
      .event_index    (event_index),
      .event_increment(WIDTH'(1)),
      .op_start       (op_start),
      .op_write       (1'b0),
      .op_index       (16'(op_index)),
      .op_wdata       ('0),
      .op_idle        (op_idle),
      .op_done        (op_done),
      .op_rdata       (op_rdata)
  );

  // ===========================================================================
  // Input rules
  // ===========================================================================

  logic               event_last;
  logic [INDEX_W-1:0] tracked_first;

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      tracked_first <= tracked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_last <= 1'b0;
    end else begin
      event_last <= event_valid;
    end
  end

  always_comb begin
    if (!first_cycle) begin
      assume (tracked == tracked_first);
    end
    if (!rst_n || clearing) begin
      assume (!event_valid && !op_start);
    end
    if (!op_idle) begin
      assume (!op_start);
    end
    if (LANES == 2 && event_last) begin
      assume (!event_valid);
    end
  end

  // ===========================================================================
  // Reference count of the tracked entry
  // ===========================================================================

  logic             tracked_event;
  logic [WIDTH-1:0] count;
  logic [WIDTH-1:0] count_at_start;
  logic [WIDTH-1:0] window;
  logic [WIDTH-1:0] read_offset;
  logic             reading;
  logic [      3:0] waited;

  assign tracked_event = event_valid && event_index == tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count          <= '0;
      count_at_start <= '0;
      reading        <= 1'b0;
      waited         <= '0;
    end else begin
      count <= count + WIDTH'(tracked_event);
      if (op_start) begin
        reading        <= op_index == tracked;
        count_at_start <= count;
        waited         <= '0;
      end else if (!op_idle && waited != 4'd15) begin
        waited <= waited + 1'b1;
      end
    end
  end

  // Events up to the done cycle may be counted, later ones may not
  assign window      = count + WIDTH'(tracked_event) - count_at_start;
  assign read_offset = op_rdata - count_at_start;

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n && !first_cycle) begin
      if (op_done && reading) begin
        assert (read_offset <= window);
      end
      if (!op_idle) begin
        assert (waited < 4'd7);
      end
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      cover (op_done && reading && window != '0);
    end
  end

endmodule
