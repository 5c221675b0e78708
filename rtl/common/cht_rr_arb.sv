// =============================================================================
// cht_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module cht_rr_arb #(
    parameter int  REQUESTERS = 4,
    localparam int INDEX_W    = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] request,
    input  logic                  advance,
    output logic [REQUESTERS-1:0] grant,
    output logic [   INDEX_W-1:0] grant_index,
    output logic                  grant_valid
);

  logic [REQUESTERS-1:0] priority_mask;
  logic [REQUESTERS-1:0] masked_request;
  logic [REQUESTERS-1:0] masked_grant;
  logic [REQUESTERS-1:0] plain_grant;

  assign masked_request = request & priority_mask;

  // Lowest set bit of each request vector
  assign masked_grant   = masked_request & (~masked_request + 1'b1);
  assign plain_grant    = request & (~request + 1'b1);

  assign grant          = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid    = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < REQUESTERS; index++) begin
      if (grant[index]) begin
        grant_index = INDEX_W'(index);
      end
    end
  end

  // Requesters above the last winner go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule
