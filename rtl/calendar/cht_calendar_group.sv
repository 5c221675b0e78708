// =============================================================================
// cht_calendar_group.sv : slot state, keys and scanner lanes of one group
// =============================================================================

module cht_calendar_group
  import cht_pkg::*;
#(
    parameter  int MEMBERS   = 32,
    parameter  int PHASES    = 8,
    parameter  int LOOKAHEAD = 64,
    parameter  int RANKS     = 8,
    localparam int MEMBER_W  = $clog2(MEMBERS),
    localparam int PHASE_W   = (PHASES > 1) ? $clog2(PHASES) : 1,
    localparam int RANK_W    = $clog2(RANKS)
) (
    input logic                clk,
    input logic                rst_n,
    input time_t               lookahead,
    input logic  [PHASE_W-1:0] phase,

    // Updates and head check answers
    input logic  [MEMBERS-1:0] update_select,
    input logic                update_set,
    input logic                update_due,
    input logic                update_check,
    input time_t               update_key,
    input logic  [ RANK_W-1:0] update_rank,
    input logic  [MEMBERS-1:0] answer_select,
    input logic                answer_pass,
    input logic                answer_mark,
    input logic                hold_due,
    input time_t               hold_key,
    input logic  [ RANK_W-1:0] hold_rank,

    // Selection
    input  logic                           check_open,
    input  logic [MEMBERS-1:0]             pick_select,
    output logic [MEMBERS-1:0]             candidate,
    output logic [MEMBERS-1:0][RANK_W-1:0] rank,
    output logic [MEMBERS-1:0]             valid,
    output logic [MEMBERS-1:0]             due,
    output logic [MEMBERS-1:0]             busy,

    // Read of a picked slot
    input  logic  [MEMBER_W-1:0] read_member,
    output time_t                read_key,
    output logic                 read_passed,
    output logic                 read_mark
);

  localparam int LANES = MEMBERS / PHASES;

  typedef logic [RANK_W-1:0] rank_t;

  // ===========================================================================
  // Slot flags
  // ===========================================================================

  logic  [MEMBERS-1:0] valid_q;
  logic  [MEMBERS-1:0] due_q;
  logic  [MEMBERS-1:0] busy_q;
  logic  [MEMBERS-1:0] passed_q;
  logic  [MEMBERS-1:0] head_mark_q;
  logic  [MEMBERS-1:0] check_q;
  time_t [MEMBERS-1:0] key_q;  // packed to stay in flip-flops
  rank_t [MEMBERS-1:0] rank_q;

  logic  [MEMBERS-1:0] pass_select;
  logic  [MEMBERS-1:0] hold_select;
  logic  [MEMBERS-1:0] mark_select;
  logic  [MEMBERS-1:0] scan_set;
  logic  [MEMBERS-1:0] scan_visit;
  logic  [MEMBERS-1:0] held;

  assign pass_select = answer_pass ? answer_select : '0;
  assign hold_select = answer_pass ? '0 : answer_select;
  assign mark_select = answer_mark ? pass_select : '0;

  // Held heads sit out odd cycles and a full check path, so that pops keep
  // every other pick
  assign held = check_q & ~passed_q;
  assign candidate = valid_q & due_q & ~busy_q & ~(check_open ? '0 : held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      due_q       <= '0;
      busy_q      <= '0;
      passed_q    <= '0;
      head_mark_q <= '0;
      check_q     <= '0;
    end else begin
      valid_q <= (valid_q & ~update_select) | (update_set ? update_select : '0);
      due_q    <= ((due_q | scan_set) & ~update_select & ~hold_select)
                | (update_due ? update_select : '0) | (hold_due ? hold_select : '0);
      busy_q <= (busy_q | pick_select) & ~update_select & ~answer_select;
      passed_q <= (passed_q & ~update_select) | pass_select;
      head_mark_q <= (head_mark_q & ~update_select) | mark_select;
      check_q <= (check_q & ~update_select) | (update_set && update_check ? update_select : '0);
    end
  end

  // Keys need no reset, a key is read only while its slot is valid. The keys
  // and ranks of a group are written in one statement, because a block per
  // slot costs the simulation more. The mux per slot is kept, because an
  // AND-OR merge under masks synthesized to about 220 more cells per group.
  logic  [MEMBERS-1:0] update_write;
  time_t [MEMBERS-1:0] key_next;

  assign update_write = update_set ? update_select : '0;

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      key_next[member] = update_write[member] ? update_key
                       : hold_select[member] ? hold_key : key_q[member];
    end
  end

  always_ff @(posedge clk) begin
    key_q <= key_next;
  end

  assign rank  = rank_q;
  assign valid = valid_q;
  assign due   = due_q;
  assign busy  = busy_q;

  // ===========================================================================
  // Scanner lanes
  // ===========================================================================

  // Lane l covers members l * PHASES to l * PHASES + PHASES - 1. Each lane
  // selects its key with a mux of constant indices, because an index
  // computed from the phase would shift the whole key array per lane.
  time_t [LANES-1:0] lane_key;
  logic  [LANES-1:0] lane_valid;
  logic  [LANES-1:0] lane_hit;
  rank_t [LANES-1:0] lane_rank;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_key[lane]   = key_q[lane*PHASES];
      lane_valid[lane] = valid_q[lane*PHASES];
      for (int step = 1; step < PHASES; step++) begin
        if (phase == PHASE_W'(step)) begin
          lane_key[lane]   = key_q[lane*PHASES+step];
          lane_valid[lane] = valid_q[lane*PHASES+step];
        end
      end
      lane_hit[lane] = lane_valid[lane] && time_reached(lookahead, lane_key[lane]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cht_calendar_rank #(
        .LOOKAHEAD(LOOKAHEAD),
        .RANKS    (RANKS)
    ) u_rank (
        .key  (lane_key[lane]),
        .ahead(lookahead),
        .rank (lane_rank[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int step = 0; step < PHASES; step++) begin
        scan_set[lane*PHASES+step]   = lane_hit[lane] && (phase == PHASE_W'(step));
        scan_visit[lane*PHASES+step] = (phase == PHASE_W'(step));
      end
    end
  end

  // Ranks need no reset either, a rank is read only for a candidate
  rank_t [MEMBERS-1:0] rank_next;

  always_comb begin
    for (int member = 0; member < MEMBERS; member++) begin
      rank_next[member] = update_write[member] ? update_rank
                        : hold_select[member] ? hold_rank
                        : scan_visit[member] ? lane_rank[member/PHASES] : rank_q[member];
    end
  end

  always_ff @(posedge clk) begin
    rank_q <= rank_next;
  end

  // ===========================================================================
  // Read of a picked slot
  // ===========================================================================

  assign read_key    = key_q[read_member];
  assign read_passed = passed_q[read_member];
  assign read_mark   = head_mark_q[read_member];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (MEMBERS % PHASES != 0) begin : g_phase_check
    $error("cht_calendar_group: a group must hold whole scanner lanes");
  end

`ifndef SYNTHESIS
  a_update_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(update_select));

  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(answer_select));

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_select));
`endif

endmodule
