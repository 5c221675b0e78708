// =============================================================================
// cht_rr_arb_props.sv : round-robin arbiter grant bound proof
// =============================================================================

module cht_rr_arb_props #(
    parameter  int REQUESTERS = 5,
    localparam int INDEX_W    = $clog2(REQUESTERS)
) (
    input logic clk,
    input logic rst_n,

    input logic [REQUESTERS-1:0] request,
    input logic                  advance,

    input logic [INDEX_W-1:0] watched
);

  localparam int WAIT_W = $clog2(REQUESTERS + 1);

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

  logic [REQUESTERS-1:0] grant;
  logic [   INDEX_W-1:0] grant_index;
  logic                  grant_valid;

  cht_rr_arb #(
      .REQUESTERS(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // ===========================================================================
  // Grant bound
  // ===========================================================================
  // The watched requester is free in the first cycle and constant after it.
  // A request counts as waiting in each granted cycle that passes it over.

  logic [INDEX_W-1:0] watched_last;
  logic [ WAIT_W-1:0] passed_over;
  logic               granted;

  always_ff @(posedge clk) begin
    watched_last <= watched;
  end

  always_comb begin
    assume (32'(watched) < REQUESTERS);
    if (!first_cycle) begin
      assume (watched == watched_last);
    end
  end

  assign granted = grant[watched];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else if (!request[watched] || (advance && granted)) begin
      passed_over <= '0;
    end else if (advance && grant_valid) begin
      passed_over <= passed_over + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assert (passed_over < WAIT_W'(REQUESTERS));
      assert ((grant & (grant - 1'b1)) == '0 && grant_valid == (request != '0));
      assert ((grant & ~request) == '0);
      assert (32'(grant_index) < REQUESTERS && (!grant_valid || grant[grant_index]));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (passed_over == WAIT_W'(REQUESTERS - 1) && advance && granted);
    end
  end

endmodule
