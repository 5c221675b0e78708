// =============================================================================
// cht_skid.sv : two-entry skid buffer, registered ready and data
// =============================================================================

module cht_skid #(
    parameter type data_t = logic [7:0]
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  data_t main_data;
  data_t spare_data;
  logic  spare_valid;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (out_ready || !out_valid) begin
        out_valid   <= in_valid || spare_valid;
        spare_valid <= 1'b0;
      end else if (in_valid && in_ready) begin
        spare_valid <= 1'b1;
      end
    end
  end

  assign in_ready = !spare_valid;

  // Data
  always_ff @(posedge clk) begin
    if (out_ready || !out_valid) begin
      main_data <= spare_valid ? spare_data : in_data;
    end
    if (in_valid && in_ready && out_valid && !out_ready) begin
      spare_data <= in_data;
    end
  end

  assign out_data = main_data;

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_spare_only_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);
`endif

endmodule
