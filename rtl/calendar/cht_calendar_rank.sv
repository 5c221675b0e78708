// =============================================================================
// cht_calendar_rank.sv : urgency rank of a key against the look-ahead
// =============================================================================

module cht_calendar_rank
  import cht_pkg::*;
#(
    parameter  int LOOKAHEAD = 64,
    parameter  int RANKS     = 8,
    localparam int RANK_W    = $clog2(RANKS)
) (
    input  time_t              key,
    input  time_t              ahead,
    output logic  [RANK_W-1:0] rank
);

  localparam int RANK_SHIFT = $clog2(LOOKAHEAD / RANKS);
  localparam int LEAD_W = $clog2(LOOKAHEAD);
  localparam int STEP_W = LEAD_W - RANK_SHIFT;

  // With t the key minus the look-ahead time plus LOOKAHEAD, rank 0 is
  // t <= 0, rank j is (j - 1) * LOOKAHEAD / 8 < t <= j * LOOKAHEAD / 8, and
  // the top rank also takes every later key. LOOKAHEAD is a power of two, so
  // inside the window (t - 1) / 8 is the complement of lead bits LEAD_W - 1
  // to RANK_SHIFT and needs no second subtraction after the lead.
  time_t              lead;
  logic  [STEP_W-1:0] step;

  assign lead = ahead - key;
  assign step = ~lead[LEAD_W-1:RANK_SHIFT];

  always_comb begin
    if (lead[TIME_W-1]) begin
      rank = RANK_W'(RANKS - 1);
    end else if (lead[TIME_W-2:LEAD_W] != '0) begin
      rank = '0;
    end else if (32'(step) >= RANKS - 1) begin
      rank = RANK_W'(RANKS - 1);
    end else begin
      rank = RANK_W'(step) + 1'b1;
    end
  end

endmodule
