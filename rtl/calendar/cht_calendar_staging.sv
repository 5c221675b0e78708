// =============================================================================
// cht_calendar_staging.sv : age-ordered staging set and release port
// =============================================================================

module cht_calendar_staging
  import cht_pkg::*;
#(
    parameter  int ENTRIES = 16,
    localparam int FILL_W  = $clog2(ENTRIES + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input time_t now,

    input  logic         insert_write,
    input  logic         insert_valid,
    input  cht_release_t insert_entry,
    output logic         room,

    output logic         release_valid,
    input  logic         release_ready,
    output cht_release_t release_entry,

    output logic [FILL_W-1:0] count
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [ENTRIES-1:0] prefix_or(logic [ENTRIES-1:0] value);
    logic [ENTRIES-1:0] result;
    result = value;
    for (int span = 1; span < ENTRIES; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // ===========================================================================
  // Entries, oldest at index 0
  // ===========================================================================

  cht_release_t [ENTRIES-1:0] entry_q;
  logic         [ENTRIES-1:0] valid_q;
  logic         [ENTRIES-1:0] reached_q;
  logic         [ENTRIES-1:0] blocked_q;
  logic         [ FILL_W-1:0] count_q;
  logic                       locked_q;
  logic         [ENTRIES-1:0] locked_select_q;

  assign count = count_q;
  assign room  = (count_q < FILL_W'(ENTRIES));

  // ===========================================================================
  // Release choice
  // ===========================================================================

  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] oldest_eligible;
  logic [ENTRIES-1:0] present_select;
  logic               remove;
  logic [ENTRIES-1:0] remove_select;
  logic [ENTRIES-1:0] shift;

  assign eligible        = valid_q & reached_q & ~blocked_q;
  assign oldest_eligible = eligible & ~(prefix_or(eligible) << 1);

  // A presented entry stays until taken, even if an older one becomes eligible
  assign present_select  = locked_q ? locked_select_q : oldest_eligible;
  assign release_valid   = locked_q || (eligible != '0);

  // The entry is picked by an AND-OR of the one-hot select rather than by an
  // encoded index, because this path ends at an output port.
  always_comb begin
    release_entry = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      release_entry = release_entry | (present_select[entry] ? entry_q[entry] : '0);
    end
  end

  assign remove        = release_valid && release_ready;
  assign remove_select = remove ? present_select : '0;
  assign shift         = prefix_or(remove_select);

  // ===========================================================================
  // Per-entry flags before the shift
  // ===========================================================================

  logic [ENTRIES-1:0] reached_now;
  logic [ENTRIES-1:0] blocked_now;
  logic [ENTRIES-1:0] survivor;
  logic               insert_reached;
  logic               insert_blocked;

  assign survivor = valid_q & ~remove_select;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      reached_now[entry] = valid_q[entry] &&
          (reached_q[entry] || time_reached(now, entry_q[entry].head.key));
    end
  end

  // An entry waits for every older entry of its own shaper queue. A hold can
  // leave a successor with an earlier key than its head.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [ENTRIES-1:0] older_same;
      older_same = '0;
      for (int older = 0; older < entry; older++) begin
        older_same[older] = survivor[older] && (entry_q[older].sq == entry_q[entry].sq);
      end
      blocked_now[entry] = valid_q[entry] && (older_same != '0);
    end
  end

  always_comb begin
    logic [ENTRIES-1:0] same_queue;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      same_queue[entry] = survivor[entry] && (entry_q[entry].sq == insert_entry.sq);
    end
    insert_blocked = (same_queue != '0);
    insert_reached = time_reached(now, insert_entry.head.key);
  end

  // ===========================================================================
  // Shift out the released entry, append the new one
  // ===========================================================================

  cht_release_t [ENTRIES-1:0] entry_above;
  logic         [ENTRIES-1:0] valid_above;
  logic         [ENTRIES-1:0] reached_above;
  logic         [ENTRIES-1:0] blocked_above;
  cht_release_t [ENTRIES-1:0] entry_next;
  logic         [ENTRIES-1:0] valid_next;
  logic         [ENTRIES-1:0] reached_next;
  logic         [ENTRIES-1:0] blocked_next;
  logic         [ FILL_W-1:0] tail;

  // Each entry's upper neighbour, empty above the top
  assign entry_above = entry_q >> $bits(cht_release_t);
  assign valid_above = valid_q >> 1;
  assign reached_above = reached_now >> 1;
  assign blocked_above = blocked_now >> 1;

  assign tail = count_q - FILL_W'(remove);

  // The tail entry is written on insert_write and made valid on insert_valid.
  // The calendar decides a drop late in the cycle, and this keeps that
  // decision off the select of every entry bit. The tail is never a valid
  // entry, so a write that is not made valid changes nothing.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (insert_write && (tail == FILL_W'(entry))) begin
        entry_next[entry]   = insert_entry;
        valid_next[entry]   = insert_valid;
        reached_next[entry] = insert_reached;
        blocked_next[entry] = insert_blocked;
      end else if (shift[entry]) begin
        entry_next[entry]   = entry_above[entry];
        valid_next[entry]   = valid_above[entry];
        reached_next[entry] = reached_above[entry];
        blocked_next[entry] = blocked_above[entry];
      end else begin
        entry_next[entry]   = entry_q[entry];
        valid_next[entry]   = valid_q[entry];
        reached_next[entry] = reached_now[entry];
        blocked_next[entry] = blocked_now[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      reached_q       <= '0;
      blocked_q       <= '0;
      count_q         <= '0;
      locked_q        <= 1'b0;
      locked_select_q <= '0;
    end else begin
      valid_q         <= valid_next;
      reached_q       <= reached_next;
      blocked_q       <= blocked_next;
      count_q         <= tail + FILL_W'(insert_valid);
      locked_q        <= release_valid && !release_ready;
      locked_select_q <= present_select;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> room);

  a_insert_written :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> insert_write);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FILL_W'(ENTRIES));

  a_valid_packed :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == ENTRIES'((1 << count_q) - 1));

  a_release_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> time_reached(
      now, release_entry.head.key
  ));

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_ready |=> release_valid && $stable(
      release_entry
  ));

  a_present_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> $onehot(
      present_select & valid_q
  ));

  a_present_select_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      present_select
  ) && (present_select & ~valid_q) == '0);
`endif

endmodule
