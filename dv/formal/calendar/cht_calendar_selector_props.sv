// =============================================================================
// cht_calendar_selector_props.sv : pick bound of a due slot
// =============================================================================

module cht_calendar_selector_props #(
    parameter  int SLOTS     = 64,
    parameter  int RANKS     = 8,
    parameter  int BOUND     = 66,
    parameter  int FIRST_GAP = 3,
    parameter  int GAP       = 2,
    localparam int SLOT_W    = $clog2(SLOTS),
    localparam int RANK_W    = $clog2(RANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0]             candidate,
    input logic [SLOTS-1:0][RANK_W-1:0] rank,
    input logic                         enable,

    input logic [SLOT_W-1:0] watched
);

  typedef logic [7:0] cycles_t;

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

  logic              group_valid;
  logic              group_valid_next;
  logic              pick_valid;
  logic [SLOT_W-1:0] pick_slot;
  logic [ SLOTS-1:0] pick_select;

  cht_calendar_selector #(
      .SLOTS(SLOTS),
      .RANKS(RANKS)
  ) u_selector (
      .clk             (clk),
      .rst_n           (rst_n),
      .candidate       (candidate),
      .rank            (rank),
      .enable          (enable),
      .group_valid     (group_valid),
      .group_valid_next(group_valid_next),
      .pick_valid      (pick_valid),
      .pick_select     (pick_select),
      .pick_slot       (pick_slot)
  );

  // ===========================================================================
  // Slot flags
  // ===========================================================================
  // A picked slot turns busy at the end of its pick cycle, so it is no
  // candidate in the next cycle. Every other slot may come and go and change
  // its rank in any cycle.

  logic [SLOTS-1:0] picked_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_last <= '0;
    end else begin
      picked_last <= pick_select;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((candidate & picked_last) == '0);
    end
  end

  // ===========================================================================
  // Watched slot
  // ===========================================================================
  // The watched slot is chosen by the solver and constant. Once it is a
  // candidate of rank 0 (its key reached) it stays one until it is picked.
  // waited counts the enabled cycles of the wait before the current one.

  logic    [SLOT_W-1:0] watched_last;
  logic                 due;
  logic                 waiting;
  logic                 waiting_last;
  logic                 picked;
  cycles_t              waited;

  always_ff @(posedge clk) begin
    watched_last <= watched;
  end

  always_comb begin
    if (!first_cycle) begin
      assume (watched == watched_last);
    end
  end

  assign due     = candidate[watched] && rank[watched] == '0;
  assign picked  = pick_select[watched];
  assign waiting = waiting_last || due;

  always_comb begin
    if (rst_n && waiting_last) begin
      assume (due);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_last <= 1'b0;
      waited       <= '0;
    end else if (!waiting || picked) begin
      waiting_last <= 1'b0;
      waited       <= '0;
    end else begin
      waiting_last <= 1'b1;
      if (enable && waited != '1) begin
        waited <= waited + cycles_t'(1);
      end
    end
  end

  // ===========================================================================
  // Lemmas
  // ===========================================================================
  // passed counts the picks of other slots of the watched group during the
  // wait. gap counts the enabled cycles since the wait began or since the
  // last pick from the watched group, whichever is later.

  localparam int MEMBERS = 32;

  typedef logic [5:0] picks_t;
  typedef logic [3:0] gap_t;

  logic   group_pick;
  picks_t passed;
  gap_t   gap;

  always_comb begin
    group_pick = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pick_select[slot] && slot / MEMBERS == 32'(watched) / MEMBERS) begin
        group_pick = 1'b1;
      end
    end
  end

  // The last member picked from the watched group, rebuilt from the picks.
  // Members after it and up to the watched one, in round robin order, are
  // the most that can still go ahead of the watched slot.
  typedef logic [4:0] member_t;

  member_t last_member;
  member_t ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_member <= '1;
    end else if (group_pick) begin
      last_member <= member_t'(pick_slot);
    end
  end

  assign ahead = member_t'(watched) - last_member - member_t'(1);

  // A pick in the first cycle of the wait was chosen before the watched
  // slot reached stage 1, so the gap runs on from the start of the wait.
  logic group_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed     <= '0;
      gap        <= '0;
      group_seen <= 1'b0;
    end else if (!waiting || picked) begin
      passed     <= '0;
      gap        <= '0;
      group_seen <= 1'b0;
    end else begin
      if (group_pick && passed != '1) begin
        passed <= passed + picks_t'(1);
      end
      if (group_pick && waiting_last) begin
        gap        <= gap_t'(enable);
        group_seen <= 1'b1;
      end else if (enable && gap != '1) begin
        gap <= gap + gap_t'(1);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // abc pdr does not decide the bound or the link in one task within 10
  // minutes. Each lemma is therefore proved in its own task, and a later
  // task assumes the lemmas proved before it. At most MEMBERS - 1 picks go
  // ahead of the watched slot in its group, picks from the group come at
  // most GAP enabled cycles apart once the wait has started (the first
  // within FIRST_GAP), and waited is at most the sum of those gaps.

  logic member_lemma;
  logic group_lemma;
  logic link_lemma;

  always_comb begin
    member_lemma = !(waiting && !picked && 32'(passed) >= MEMBERS);
    group_lemma = !(waiting && !group_pick && 32'(gap) >= (group_seen ? GAP : FIRST_GAP));
    link_lemma   = !waiting_last ||
        32'(waited) <= 32'(gap) + (group_seen ? FIRST_GAP + GAP * (32'(passed) - 1) : 0);
  end

  // Harness counters rest at zero outside a wait
  always_comb begin
    if (rst_n && !waiting_last) begin
      assert (waited == '0 && passed == '0 && gap == '0 && !group_seen);
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef MEMBER_LEMMA
      assert (member_lemma);
      assert (!(waiting_last && 32'(passed) + 32'(ahead) >= MEMBERS));
`elsif GROUP_LEMMA
      assert (group_lemma);
`elsif LINK_LEMMA
      assume (member_lemma);
      assume (group_lemma);
      assert (link_lemma);
`else
      assume (member_lemma);
      assume (group_lemma);
      assume (link_lemma);
      assert (!(waiting && !picked && 32'(waited) >= BOUND));
`endif
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef MEMBER_LEMMA
      cover (waiting && picked && 32'(passed) >= MEMBERS - 1);
`elsif GROUP_LEMMA
      cover (waiting && group_pick && !group_seen && 32'(gap) >= FIRST_GAP);
      cover (waiting && group_pick && group_seen && 32'(gap) >= GAP);
`endif
    end
  end

endmodule
