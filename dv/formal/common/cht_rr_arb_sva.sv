// =============================================================================
// cht_rr_arb_sva.sv : round-robin grant bound assertions for simulation
// =============================================================================

module cht_rr_arb_sva #(
    parameter  int REQUESTERS = 4,
    localparam int INDEX_W    = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [REQUESTERS-1:0] request,
    input logic                  advance,
    input logic [REQUESTERS-1:0] grant,
    input logic [   INDEX_W-1:0] grant_index,
    input logic                  grant_valid
);

  localparam int WAIT_W = $clog2(REQUESTERS + 1);

  // ===========================================================================
  // Grants that passed each waiting request over
  // ===========================================================================

  logic [REQUESTERS-1:0][WAIT_W-1:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int index = 0; index < REQUESTERS; index++) begin
        if (!request[index] || (advance && grant[index])) begin
          passed_over[index] <= '0;
        end else if (advance && grant_valid) begin
          passed_over[index] <= passed_over[index] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar index = 0; index < REQUESTERS; index++) begin : g_requester
    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      request[index] && advance && grant_valid && !grant[index] |->
        passed_over[index] < WAIT_W'(REQUESTERS - 1));
  end

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> grant[grant_index] && grant_valid == (request != '0));

endmodule

bind cht_rr_arb cht_rr_arb_sva #(
    .REQUESTERS(REQUESTERS)
) u_bound_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
