// =============================================================================
// cht_calendar_selector.sv : pipelined pick of the most urgent candidate slot
// =============================================================================

module cht_calendar_selector #(
    parameter  int SLOTS  = 1024,
    parameter  int RANKS  = 8,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int RANK_W = $clog2(RANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0]             candidate,
    input logic [SLOTS-1:0][RANK_W-1:0] rank,
    input logic                         enable,

    output logic              group_valid,
    output logic              group_valid_next,
    output logic              pick_valid,
    output logic [SLOT_W-1:0] pick_slot,
    output logic [ SLOTS-1:0] pick_select
);

  localparam int MEMBERS = 32;
  localparam int MEMBER_W = $clog2(MEMBERS);
  localparam int GROUPS = SLOTS / MEMBERS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Log-depth prefix OR, bit i is set when any bit at or below i is set
  function automatic logic [MEMBERS-1:0] prefix_or(logic [MEMBERS-1:0] value);
    logic [MEMBERS-1:0] result;
    result = value;
    for (int span = 1; span < MEMBERS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  function automatic logic [MEMBERS-1:0] lowest_one(logic [MEMBERS-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  function automatic logic [MEMBER_W-1:0] encode(logic [MEMBERS-1:0] onehot);
    logic [MEMBER_W-1:0] index;
    for (int bit_index = 0; bit_index < MEMBER_W; bit_index++) begin
      logic [MEMBERS-1:0] weight;
      for (int member = 0; member < MEMBERS; member++) begin
        weight[member] = member[bit_index];
      end
      index[bit_index] = |(onehot & weight);
    end
    return index;
  endfunction

  // ===========================================================================
  // Stage 1: ranks present in each group
  // ===========================================================================
  // The slot picked in this cycle is left out, so that stage 2 does not come
  // back to a group for a head that is already taken.

  // Ranks are compared on the packed vector a level at a time. A slot's
  // field is all ones in rank_equal when it holds the level, so the AND of
  // its shifted copies leaves the answer in the field's lowest bit, where
  // open_spread keeps the slot's candidate bit. This is the same logic as a
  // compare per slot, but it simulates as a few wide operations.
  logic [ RANKS-1:0][ GROUPS-1:0]             group_rank_q;
  logic [ RANKS-1:0][ GROUPS-1:0]             group_rank_next;
  logic [ SLOTS-1:0]                          open_candidate;
  logic [ SLOTS-1:0][ RANK_W-1:0]             open_spread;
  logic [ SLOTS-1:0][ RANK_W-1:0]             rank_equal;
  logic [ SLOTS-1:0][ RANK_W-1:0]             rank_match;
  logic [GROUPS-1:0][MEMBERS-1:0][RANK_W-1:0] group_match;

  assign open_candidate = candidate & ~pick_select;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      open_spread[slot] = RANK_W'(open_candidate[slot]);
    end
  end

  always_comb begin
    for (int level = 0; level < RANKS; level++) begin
      rank_equal = ~(rank ^{SLOTS{RANK_W'(level)}});
      rank_match = open_spread;
      for (int shift = 0; shift < RANK_W; shift++) begin
        rank_match = rank_match & (rank_equal >> shift);
      end
      group_match = rank_match;
      for (int group = 0; group < GROUPS; group++) begin
        group_rank_next[level][group] = (group_match[group] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rank_q <= '0;
    end else begin
      group_rank_q <= group_rank_next;
    end
  end

  // ===========================================================================
  // Stage 2: lowest rank, then group round robin
  // ===========================================================================
  // The group that stage 3 picks from in this cycle is passed over when any
  // other group holds a candidate. Its flags in stage 1 are a cycle old and
  // may still show the head that stage 3 takes now.

  logic [  RANKS-1:0][GROUPS-1:0] group_rank_other;
  logic [  RANKS-1:0][GROUPS-1:0] group_rank;
  logic [  RANKS-1:0]             rank_present;
  logic [  RANKS-1:0]             rank_lowest;
  logic [ RANK_W-1:0]             rank_index;
  logic [ GROUPS-1:0]             group_request;
  logic [ GROUPS-1:0]             group_grant;
  logic [GROUP_W-1:0]             group_grant_index;
  logic                           group_grant_valid;
  logic [ GROUPS-1:0]             group_select_q;
  logic [GROUP_W-1:0]             group_index_q;
  logic [ RANK_W-1:0]             rank_limit_q;
  logic                           group_valid_q;

  always_comb begin
    for (int level = 0; level < RANKS; level++) begin
      group_rank_other[level] = group_rank_q[level] & ~(group_valid_q ? group_select_q : '0);
    end
    group_rank = (group_rank_other != '0) ? group_rank_other : group_rank_q;
    for (int level = 0; level < RANKS; level++) begin
      rank_present[level] = (group_rank[level] != '0);
    end
    rank_lowest   = rank_present & (~rank_present + 1'b1);
    rank_index    = '0;
    group_request = '0;
    for (int level = 0; level < RANKS; level++) begin
      if (rank_lowest[level]) begin
        rank_index    = RANK_W'(level);
        group_request = group_rank[level];
      end
    end
  end

  cht_rr_arb #(
      .REQUESTERS(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (group_request),
      .advance    (enable),
      .grant      (group_grant),
      .grant_index(group_grant_index),
      .grant_valid(group_grant_valid)
  );

  assign group_valid_next = enable && group_grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q  <= 1'b0;
      group_select_q <= '0;
      group_index_q  <= '0;
      rank_limit_q   <= '0;
    end else begin
      group_valid_q  <= group_valid_next;
      group_select_q <= group_grant;
      group_index_q  <= group_grant_index;
      rank_limit_q   <= rank_index;
    end
  end

  assign group_valid = group_valid_q;

  // ===========================================================================
  // Stage 3: member round robin on current flags
  // ===========================================================================
  // Members at or below the rank chosen in stage 2 compete, so a head that
  // became more urgent meanwhile still counts and one that left does not.

  logic [  GROUPS-1:0][MEMBER_W-1:0] last_member_q;
  logic [ MEMBERS-1:0]               group_candidates;
  logic [ MEMBERS-1:0][  RANK_W-1:0] group_ranks;
  logic [ MEMBERS-1:0]               members;
  logic [MEMBER_W-1:0]               last_member;
  logic [ MEMBERS-1:0]               above_last;
  logic [ MEMBERS-1:0]               masked_members;
  logic [ MEMBERS-1:0]               member_grant;
  logic [MEMBER_W-1:0]               member_index;

  if (GROUPS > 1) begin : g_member_mux
    assign group_candidates = candidate[group_index_q*MEMBERS+:MEMBERS];
    assign group_ranks      = rank[group_index_q*MEMBERS+:MEMBERS];
    assign last_member      = last_member_q[group_index_q];
  end else begin : g_member_single
    assign group_candidates = candidate;
    assign group_ranks      = rank;
    assign last_member      = last_member_q[0];
  end

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      members[member] = group_candidates[member] && (group_ranks[member] <= rank_limit_q);
    end
  end

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      above_last[member] = (MEMBER_W'(member) > last_member);
    end
  end

  assign masked_members = members & above_last;
  assign member_grant = (masked_members != '0) ? lowest_one(masked_members) : lowest_one(members);
  assign member_index = encode(member_grant);

  assign pick_valid = group_valid_q && (members != '0);

  if (GROUPS > 1) begin : g_slot_groups
    assign pick_slot = {group_index_q, member_index};
  end else begin : g_slot_single
    assign pick_slot = member_index;
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      pick_select[group*MEMBERS+:MEMBERS] =
          (group_valid_q && group_select_q[group]) ? member_grant : '0;
    end
  end

  // Members above the last winner of a group go first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_member_q <= '1;
    end else if (pick_valid) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (group_select_q[group]) begin
          last_member_q[group] <= member_index;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pick_within_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pick_valid || rank[pick_slot] <= rank_limit_q);

  a_pick_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_select & ~candidate) == '0);

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick_select
  ) && (pick_valid == (pick_select != '0)));

  a_pick_slot_matches :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_select[pick_slot]);

  a_group_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid_q |-> $onehot(group_select_q));
`endif

endmodule
