// =============================================================================
// cht_skid_props.sv : skid buffer order, integrity and handshake proof
// =============================================================================

module cht_skid_props #(
    parameter  int WIDTH   = 4,
    localparam int DEPTH   = 2,
    localparam int COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,

    input logic track_pick
);

  typedef logic [WIDTH-1:0] data_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  // Formal-only initial value, the solver starts every other register free
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic  in_ready;
  logic  out_valid;
  data_t out_data;

  cht_skid #(
      .data_t(data_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // One entry, picked freely at its push, is followed with the number of
  // entries ahead of it.

  logic                push;
  logic                pop;
  logic  [COUNT_W-1:0] held;
  logic                tracked;
  data_t               tracked_data;
  logic  [COUNT_W-1:0] tracked_ahead;
  logic                tracked_push;
  logic                stalled;
  data_t               stalled_data;

  assign push         = in_valid && in_ready;
  assign pop          = out_valid && out_ready;
  assign tracked_push = push && track_pick && !tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held          <= '0;
      tracked       <= 1'b0;
      tracked_ahead <= '0;
      stalled       <= 1'b0;
    end else begin
      held    <= held + COUNT_W'(push) - COUNT_W'(pop);
      stalled <= out_valid && !out_ready;
      if (tracked_push) begin
        tracked       <= 1'b1;
        tracked_ahead <= held - COUNT_W'(pop);
      end else if (pop && tracked) begin
        if (tracked_ahead == '0) begin
          tracked <= 1'b0;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push) begin
      tracked_data <= in_data;
    end
    stalled_data <= out_data;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // Occupancy and handshake
      assert (in_ready == (held != COUNT_W'(DEPTH)));
      assert (out_valid == (held != '0));
      assert (!stalled || (out_valid && out_data == stalled_data));

      // The followed entry leaves intact, after every entry ahead of it
      assert (!(tracked && tracked_ahead == '0) || (out_valid && out_data == tracked_data));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (pop && tracked && tracked_ahead == '0 && held == COUNT_W'(DEPTH));
    end
  end

endmodule
