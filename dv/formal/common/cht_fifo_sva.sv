// =============================================================================
// cht_fifo_sva.sv : FIFO order and handshake assertions for simulation
// =============================================================================

module cht_fifo_sva #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,

    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,

    input logic [COUNT_W-1:0] count
);

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // The next push after the followed entry has left is followed in turn.

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] held;
  logic               tracked;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] tracked_ahead;
  logic               tracked_push;

  assign push         = in_valid && in_ready;
  assign pop          = out_valid && out_ready;
  assign tracked_push = push && !tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held          <= '0;
      tracked       <= 1'b0;
      tracked_ahead <= '0;
    end else begin
      held <= held + COUNT_W'(push) - COUNT_W'(pop);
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
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == held);

  a_ready_until_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held != COUNT_W'(DEPTH)));

  a_valid_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != '0));

  a_stalled_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && out_data == $past(
      out_data
  ));

  a_entry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracked && tracked_ahead == '0 |-> out_valid && out_data == tracked_data);

endmodule

bind cht_fifo cht_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH($bits(data_t))
) u_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
