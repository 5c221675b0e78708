// =============================================================================
// cht_stream_mux.sv : round-robin merge of valid/ready streams
// =============================================================================

module cht_stream_mux #(
    parameter int  SOURCES = 2,
    parameter type data_t  = logic [7:0]
) (
    input logic clk,
    input logic rst_n,

    input  logic  [SOURCES-1:0] in_valid,
    output logic  [SOURCES-1:0] in_ready,
    input  data_t [SOURCES-1:0] in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  localparam int INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic [SOURCES-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;
  logic               merged_ready;

  cht_rr_arb #(
      .REQUESTERS(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (in_valid),
      .advance    (merged_ready),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign in_ready = merged_ready ? grant : '0;

  // Output register
  cht_skid #(
      .data_t(data_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (merged_ready),
      .in_data  (in_data[grant_index]),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

`ifndef SYNTHESIS
  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_valid & in_ready));
`endif

endmodule
