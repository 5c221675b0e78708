// =============================================================================
// cht_tx_select_gate.sv : gate control list and guard band budget of one port
// =============================================================================

module cht_tx_select_gate
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registered synchronized time
    input logic [SYNC_W-1:0] sync_time,
    input logic              sync_valid,
    input logic              active_bank,

    input gate_schedule_t [1:0] schedule,
    input gate_timing_t   [1:0] timing,

    // Projected wire-free times in nanoseconds, express and all frames
    input time_t                  projected_express,
    input time_t                  projected_all,
    input logic  [HOLDOVER_W-1:0] holdover,
    input logic  [    NUM_TC-1:0] preemptable,

    input logic        [NUM_TC-1:0] tq_nonempty,
    input cht_tx_rec_t [NUM_TC-1:0] tq_head,
    input logic        [       1:0] edit_mode,

    // List fetches
    output logic                           fetch_pending,
    output logic                           fetch_bank,
    output logic        [GATE_INDEX_W-1:0] fetch_index,
    input  logic                           fetch_grant,
    input  logic                           fetched_valid,
    input  gate_entry_t                    fetched,

    // Gate view of the selection cycle
    output logic  [  NUM_TC-1:0] gate_open,
    output logic                 view_running,
    output time_t [CHANNELS-1:0] start_view,
    output logic                 gate_bank,
    output logic                 hold_request,
    output logic                 hold_previous
);

  localparam int PRODUCT_W = BUDGET_W + BYTES_PER_NS_W;
  localparam int BYTES_FRACTION_W = 12;

  typedef logic [BUDGET_W-1:0] budget_t;

  typedef enum logic [1:0] {
    GATE_IDLE,
    GATE_WAIT,
    GATE_RUN
  } gate_state_e;

  typedef struct packed {
    logic [MASK_W-1:0]       mask;
    logic                    hold;
    time_t                   end_time;
    logic [GATE_INDEX_W-1:0] index;
    logic                    bank;
    logic                    new_cycle;
    time_t                   cycle_end;
    logic                    stop;
  } slot_t;

  typedef struct packed {
    logic [GATE_INDEX_W-1:0] index;
    logic                    bank;
    logic                    new_cycle;
    logic                    first;
  } fetch_t;

  time_t sync_low;

  assign sync_low = sync_time[TIME_W-1:0];

  // ===========================================================================
  // Fetched entry times
  // ===========================================================================

  gate_state_e                    state;
  logic                           bank;
  logic        [      SYNC_W-1:0] start_time;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry's place in the list is not needed once entered
  slot_t                          current;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                          upcoming;
  logic                           upcoming_valid;
  logic                           in_flight;
  fetch_t                         fetch;

  slot_t                          fetched_slot;
  logic        [  INTERVAL_W-1:0] fetched_cycle_time;
  logic        [GATE_INDEX_W-1:0] fetched_last;
  time_t                          cycle_start;

  assign fetch_bank = fetch.bank;
  assign fetch_index = fetch.index;

  assign fetched_cycle_time = schedule[fetch.bank].cycle_time;
  assign fetched_last = schedule[fetch.bank].last_entry;
  assign cycle_start = fetch.first ? start_time[TIME_W-1:0] : current.cycle_end;

  always_comb begin
    fetched_slot           = '0;
    fetched_slot.mask      = fetched.mask;
    fetched_slot.hold      = fetched.hold;
    fetched_slot.index     = fetch.index;
    fetched_slot.bank      = fetch.bank;
    fetched_slot.new_cycle = fetch.new_cycle || fetch.first;
    if (fetched_slot.new_cycle) begin
      fetched_slot.cycle_end = cycle_start + fetched_cycle_time;
      fetched_slot.end_time  = (fetched_last == '0) ? fetched_slot.cycle_end
                                                    : cycle_start + fetched.interval;
    end else begin
      fetched_slot.cycle_end = current.cycle_end;
      fetched_slot.end_time  = (fetch.index == fetched_last) ? current.cycle_end
                                                             : current.end_time + fetched.interval;
    end
  end

  // ===========================================================================
  // Gate engine
  // ===========================================================================

  logic reached;
  logic started;
  logic enter;
  logic follow_last;

  assign reached = time_reached(sync_low, current.end_time);
  assign started = sync_time >= start_time;
  assign follow_last = upcoming.index == schedule[upcoming.bank].last_entry;

  always_comb begin
    enter = 1'b0;
    case (state)
      GATE_IDLE: ;
      GATE_WAIT: enter = active_bank == bank && started && upcoming_valid;
      default:   enter = reached && upcoming_valid && !upcoming.stop;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= GATE_IDLE;
      bank           <= 1'b0;
      current        <= '0;
      upcoming       <= '0;
      upcoming_valid <= 1'b0;
      fetch_pending  <= 1'b0;
      in_flight      <= 1'b0;
      fetch          <= '0;
      start_time     <= '0;
    end else begin
      if (fetch_grant) begin
        fetch_pending <= 1'b0;
        in_flight     <= 1'b1;
      end
      if (fetched_valid) begin
        in_flight <= 1'b0;
        if (state != GATE_IDLE) begin
          upcoming       <= fetched_slot;
          upcoming_valid <= 1'b1;
        end
      end

      case (state)
        GATE_IDLE: begin
          // Leave only once b has caught up with the active bank, because b is
          // the bank whose list and base time are taken
          bank <= active_bank;
          if (sync_valid && bank == active_bank && schedule[bank].list_enable && !in_flight) begin
            state           <= GATE_WAIT;
            start_time      <= schedule[bank].base_time;
            upcoming_valid  <= 1'b0;
            fetch_pending   <= 1'b1;
            fetch.index     <= '0;
            fetch.bank      <= bank;
            fetch.new_cycle <= 1'b0;
            fetch.first     <= 1'b1;
          end
        end
        GATE_WAIT: begin
          // A fetch not yet granted is dropped, and one in flight is
          // discarded when it lands in idle
          if (active_bank != bank) begin
            state         <= GATE_IDLE;
            fetch_pending <= 1'b0;
          end
        end
        default: begin
          if (reached && upcoming_valid && upcoming.stop) begin
            state <= GATE_IDLE;
          end
        end
      endcase

      // The entry after the one entered is fetched at once
      if (enter) begin
        state          <= GATE_RUN;
        current        <= upcoming;
        bank           <= upcoming.bank;
        upcoming_valid <= 1'b0;
        if (follow_last && !schedule[active_bank].list_enable) begin
          upcoming.stop  <= 1'b1;
          upcoming_valid <= 1'b1;
        end else begin
          fetch_pending   <= 1'b1;
          fetch.index     <= follow_last ? '0 : upcoming.index + 1'b1;
          fetch.bank      <= follow_last ? active_bank : upcoming.bank;
          fetch.new_cycle <= follow_last;
          fetch.first     <= 1'b0;
        end
      end

      if (!sync_valid) begin
        state          <= GATE_IDLE;
        upcoming_valid <= 1'b0;
        fetch_pending  <= 1'b0;
      end
    end
  end

  assign gate_bank = bank;

  // ===========================================================================
  // Guard band budget
  // ===========================================================================
  // Each step holds one add or one multiply. The view stages carry the gate
  // state alongside so that the selection sees one consistent snapshot.

  typedef struct packed {
    logic              running;
    logic [MASK_W-1:0] mask;
    logic [MASK_W-1:0] hold;
    logic [MASK_W-1:0] extend;
    logic              hold_level;
  } view_t;

  view_t                                       snap_view;
  time_t                                       snap_current_end;
  time_t                                       snap_upcoming_end;
  time_t                                       snap_lead_time;
  time_t                                       snap_holdover_time;
  logic    [BYTES_PER_NS_W-1:0]                snap_rate;
  logic    [    HOLDOVER_W-1:0]                holdover_q;

  view_t                                       remain_view;
  time_t   [      CHANNELS-1:0]                remain_start;
  budget_t [      CHANNELS-1:0]                remain_current;
  budget_t [      CHANNELS-1:0]                remain_upcoming;
  logic    [BYTES_PER_NS_W-1:0]                remain_rate;

  view_t                                       budget_view;
  time_t   [      CHANNELS-1:0]                budget_start;
  budget_t [      CHANNELS-1:0]                budget_current;
  budget_t [      CHANNELS-1:0]                budget_upcoming;

  /* verilator lint_off UNUSEDSIGNAL */  // the next mask is used up by the budget stage
  view_t                                       final_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [        NUM_TC-1:0]                fits;

  // Hold in force for the holdover
  time_t                                       hold_rise_time;
  time_t                                       settle_time;
  time_t                                       settle_over;
  logic    [      HOLDOVER_W:0]                settle_low;
  logic                                        hold_lasted;
  logic                                        hold_settled;

  // s - R >= h, modulo 2^32, is found from s less R + h, which is registered
  // ahead, so that only one carry chain follows sync_time. The hold has lasted
  // h unless adding h back carries out of 32 bits.
  assign settle_over = sync_low - settle_time;
  assign settle_low  = {1'b0, settle_over[HOLDOVER_W-1:0]} + {1'b0, holdover_q};
  assign hold_lasted = !(settle_over[TIME_W-1:HOLDOVER_W] == '1 && settle_low[HOLDOVER_W]);

  function automatic budget_t clamp_remaining(time_t remaining);
    if (remaining[TIME_W-1]) return '0;
    if (remaining[TIME_W-2:BUDGET_W] != '0) return '1;
    return remaining[BUDGET_W-1:0];
  endfunction

  function automatic budget_t scale_budget(budget_t remaining, logic [BYTES_PER_NS_W-1:0] rate);
    /* verilator lint_off UNUSEDSIGNAL */  // the fraction is dropped
    logic [PRODUCT_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = PRODUCT_W'(remaining) * PRODUCT_W'(rate);
    if (product[PRODUCT_W-1:BYTES_FRACTION_W+BUDGET_W] != '0) return '1;
    return product[BYTES_FRACTION_W+:BUDGET_W];
  endfunction

  localparam view_t VIEW_RESET = '{
      running: 1'b0,
      mask: '0,
      hold: '1,
      extend: '0,
      hold_level: 1'b0
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_view     <= VIEW_RESET;
      remain_view   <= VIEW_RESET;
      budget_view   <= VIEW_RESET;
      final_view    <= VIEW_RESET;
      fits          <= '0;
      hold_request  <= 1'b0;
      hold_previous <= 1'b0;
      hold_settled  <= 1'b0;
    end else begin
      snap_view.running <= state == GATE_RUN;
      snap_view.mask <= current.mask;
      snap_view.hold <= timing[bank].hold_mask;
      snap_view.extend <= (upcoming_valid && !upcoming.stop) ? upcoming.mask : '0;
      snap_view.hold_level <= current.hold;
      remain_view <= snap_view;
      budget_view <= remain_view;
      final_view <= budget_view;
      hold_request <= final_view.running && final_view.hold_level;
      hold_previous <= hold_request;
      hold_settled <= hold_request && (hold_previous ? hold_lasted : holdover_q == '0);
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        budget_t budget;
        budget = budget_view.extend[class_index] ? budget_upcoming[preemptable[class_index]]
                                                 : budget_current[preemptable[class_index]];
        fits[class_index] <= tq_nonempty[class_index] && (BUDGET_W'(frame_wire_length(
            tq_head[class_index].length, tq_head[class_index].tag_present, edit_mode
        )) <= budget);
      end
    end
  end

  // Start times of the two channels
  // The express start max(Ge, L, min(Ga, L + h)) is formed from compares made
  // side by side, so that no compare waits for the result of another. Ga is
  // left out once a hold has lasted h, since no preemptable frame can then be
  // on the wire.
  time_t                    lead_time;
  time_t                    holdover_time;
  logic                     all_after_lead;
  logic                     all_before_holdover;
  logic                     express_after;
  time_t                    bounded_all;
  time_t [CHANNELS-1:0]     start;

  assign lead_time = snap_lead_time;
  assign holdover_time = snap_holdover_time;
  assign all_after_lead = time_before(lead_time, projected_all);
  assign all_before_holdover = time_before(projected_all, holdover_time);

  always_comb begin
    if (!all_after_lead || hold_settled) begin
      bounded_all   = lead_time;
      express_after = time_before(lead_time, projected_express);
    end else if (all_before_holdover) begin
      bounded_all   = projected_all;
      express_after = time_before(projected_all, projected_express);
    end else begin
      bounded_all   = holdover_time;
      express_after = time_before(holdover_time, projected_express);
    end
    start[0] = express_after ? projected_express : bounded_all;
    start[1] = all_after_lead ? projected_all : lead_time;
  end

  // Holdover is registered ahead of the lead add to keep the csr input off
  // that three-term adder, so h is one cycle older than lead. R + h is formed
  // from the input a cycle ahead, so that it holds the registered h.
  always_ff @(posedge clk) begin
    holdover_q <= holdover;

    // Time of the last hold rise
    if (hold_request && !hold_previous) hold_rise_time <= sync_low;
    settle_time <= ((hold_request && !hold_previous) ? sync_low : hold_rise_time)
        + time_t'(holdover);

    // Snapshot of the engine
    snap_current_end   <= current.end_time;
    snap_upcoming_end  <= upcoming.end_time;
    snap_lead_time     <= sync_low + time_t'(timing[bank].lead);
    snap_holdover_time <= sync_low + time_t'(timing[bank].lead) + time_t'(holdover_q);
    snap_rate          <= timing[bank].bytes_per_ns;

    // Start and remaining time
    remain_rate        <= snap_rate;
    remain_start       <= start;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      remain_current[channel]  <= clamp_remaining(snap_current_end - start[channel]);
      remain_upcoming[channel] <= clamp_remaining(snap_upcoming_end - start[channel]);
    end

    // Budget in bytes
    budget_start <= remain_start;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      budget_current[channel]  <= scale_budget(remain_current[channel], remain_rate);
      budget_upcoming[channel] <= scale_budget(remain_upcoming[channel], remain_rate);
    end

    // Start of the offered frame
    start_view <= budget_start;
  end

  always_comb begin
    view_running = final_view.running;
    for (int class_index = 0; class_index < NUM_TC; class_index++) begin
      gate_open[class_index] = final_view.running
          ? final_view.mask[class_index] && fits[class_index]
          : final_view.hold[class_index];
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_pending && in_flight));

  a_fetch_granted :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_grant |-> fetch_pending);
`endif

endmodule
