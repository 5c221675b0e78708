// =============================================================================
// cht_tx_select_gate.sv : gate control lists and guard band budgets
// =============================================================================

module cht_tx_select_gate
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
#(
    parameter  cht_cfg_t CFG         = CHT_LARGE,
    localparam int       PORTS       = CFG.ports,
    localparam int       NUM_TQ      = tx_queues(CFG),
    localparam int       LIST_ADDR_W = $clog2(PORTS * 2 * GATE_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic [SYNC_W-1:0] sync_time,
    input logic              sync_time_valid,
    input logic              active_bank,

    input gate_schedule_t [1:0][PORTS-1:0] schedule,
    input gate_timing_t   [1:0][PORTS-1:0] timing,

    // Projected wire-free time in nanoseconds, per port
    input time_t [PORTS-1:0] projected,

    input logic        [   NUM_TQ-1:0]      tq_nonempty,
    input cht_tx_rec_t [   NUM_TQ-1:0]      tq_head,
    input logic        [MAX_PORTS-1:0][1:0] edit_mode,

    // List fetches
    input  logic                          fetch_slot,
    output logic                          fetch_valid,
    output logic        [LIST_ADDR_W-1:0] fetch_address,
    input  gate_entry_t                   fetch_data,

    // Gate view of the selection cycle
    output logic  [NUM_TQ-1:0] gate_open,
    output logic  [ PORTS-1:0] view_running,
    output time_t [ PORTS-1:0] start_view,
    output logic  [ PORTS-1:0] gate_bank,
    output time_t              sync_now
);

  localparam int PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int PRODUCT_W = BUDGET_W + BYTES_PER_NS_W;
  localparam int BYTES_FRACTION_W = 12;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;
  typedef logic [BUDGET_W-1:0] budget_t;

  typedef enum logic [1:0] {
    GATE_IDLE,
    GATE_WAIT,
    GATE_RUN
  } gate_state_e;

  typedef struct packed {
    logic [MASK_W-1:0]       mask;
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

  // ===========================================================================
  // Synchronized time
  // ===========================================================================

  logic  [SYNC_W-1:0] sync_q;
  logic               sync_valid_q;
  time_t              sync_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q       <= '0;
      sync_valid_q <= 1'b0;
    end else begin
      sync_q       <= sync_time;
      sync_valid_q <= sync_time_valid;
    end
  end

  assign sync_low = sync_q[TIME_W-1:0];
  assign sync_now = sync_low;

  // ===========================================================================
  // Fetch arbitration
  // ===========================================================================

  logic        [PORTS-1:0] fetch_pending;
  logic        [PORTS-1:0] in_flight;
  fetch_t      [PORTS-1:0] fetch;
  /* verilator lint_off UNUSEDSIGNAL */  // the read address is taken from fetch_port
  logic        [PORTS-1:0] fetch_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  port_index_t             fetch_port;
  logic                    fetch_any;

  cht_rr_arb #(
      .REQUESTERS(PORTS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_slot ? fetch_pending : '0),
      .advance    (fetch_valid),
      .grant      (fetch_grant),
      .grant_index(fetch_port),
      .grant_valid(fetch_any)
  );

  assign fetch_valid   = fetch_slot && fetch_any;
  assign fetch_address = {fetch_port, fetch[fetch_port].bank, fetch[fetch_port].index};

  // Read data returns the cycle after the read and is registered once more
  logic        read_valid_q;
  port_index_t read_port_q;
  logic        fetched_valid;
  port_index_t fetched_port;
  gate_entry_t fetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      fetched_valid <= 1'b0;
    end else begin
      read_valid_q  <= fetch_valid;
      fetched_valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) read_port_q <= fetch_port;
    if (read_valid_q) begin
      fetched_port <= read_port_q;
      fetched      <= fetch_data;
    end
  end

  // ===========================================================================
  // Fetched entry times
  // ===========================================================================

  gate_state_e [       PORTS-1:0] state;
  logic        [       PORTS-1:0] bank;
  logic        [      SYNC_W-1:0] start_time         [PORTS];
  slot_t       [       PORTS-1:0] current;
  slot_t       [       PORTS-1:0] upcoming;
  logic        [       PORTS-1:0] upcoming_valid;

  slot_t                          fetched_slot;
  logic        [  INTERVAL_W-1:0] fetched_cycle_time;
  logic        [GATE_INDEX_W-1:0] fetched_last;
  time_t                          cycle_start;

  assign fetched_cycle_time = schedule[fetch[fetched_port].bank][fetched_port].cycle_time;
  assign fetched_last = schedule[fetch[fetched_port].bank][fetched_port].last_entry;
  assign cycle_start = fetch[fetched_port].first ? start_time[fetched_port][TIME_W-1:0]
                                                 : current[fetched_port].cycle_end;

  always_comb begin
    fetched_slot           = '0;
    fetched_slot.mask      = fetched.mask;
    fetched_slot.index     = fetch[fetched_port].index;
    fetched_slot.bank      = fetch[fetched_port].bank;
    fetched_slot.new_cycle = fetch[fetched_port].new_cycle || fetch[fetched_port].first;
    if (fetched_slot.new_cycle) begin
      fetched_slot.cycle_end = cycle_start + fetched_cycle_time;
      fetched_slot.end_time  = (fetched_last == '0) ? fetched_slot.cycle_end
                                                                   : cycle_start + fetched.interval;
    end else begin
      fetched_slot.cycle_end = current[fetched_port].cycle_end;
      fetched_slot.end_time  = (fetch[fetched_port].index == fetched_last)
                               ? current[fetched_port].cycle_end
                               : current[fetched_port].end_time + fetched.interval;
    end
  end

  // ===========================================================================
  // Gate engines
  // ===========================================================================

  logic [PORTS-1:0] reached;
  logic [PORTS-1:0] started;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      reached[port] = time_reached(sync_low, current[port].end_time);
      started[port] = sync_q >= start_time[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= '{default: GATE_IDLE};
      bank           <= '0;
      current        <= '0;
      upcoming       <= '0;
      upcoming_valid <= '0;
      fetch_pending  <= '0;
      in_flight      <= '0;
      fetch          <= '0;
      for (int port = 0; port < PORTS; port++) start_time[port] <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic enter;
        logic follow_last;
        enter = 1'b0;

        if (fetch_valid && fetch_port == port_index_t'(port)) begin
          fetch_pending[port] <= 1'b0;
          in_flight[port]     <= 1'b1;
        end
        if (fetched_valid && fetched_port == port_index_t'(port)) begin
          in_flight[port] <= 1'b0;
          if (state[port] != GATE_IDLE) begin
            upcoming[port]       <= fetched_slot;
            upcoming_valid[port] <= 1'b1;
          end
        end

        case (state[port])
          GATE_IDLE: begin
            // Leave only once b has caught up with the active bank, because b is
            // the bank whose list and base time are taken
            bank[port] <= active_bank;
            if (sync_valid_q && bank[port] == active_bank
                && schedule[bank[port]][port].list_enable && !in_flight[port]) begin
              state[port]           <= GATE_WAIT;
              start_time[port]      <= schedule[bank[port]][port].base_time;
              upcoming_valid[port]  <= 1'b0;
              fetch_pending[port]   <= 1'b1;
              fetch[port].index     <= '0;
              fetch[port].bank      <= bank[port];
              fetch[port].new_cycle <= 1'b0;
              fetch[port].first     <= 1'b1;
            end
          end
          GATE_WAIT: begin
            // A fetch not yet granted is dropped, and one in flight is
            // discarded when it lands in idle
            if (active_bank != bank[port]) begin
              state[port]         <= GATE_IDLE;
              fetch_pending[port] <= 1'b0;
            end else if (started[port] && upcoming_valid[port]) begin
              enter = 1'b1;
            end
          end
          default: begin
            if (reached[port] && upcoming_valid[port]) begin
              if (upcoming[port].stop) begin
                state[port] <= GATE_IDLE;
              end else begin
                enter = 1'b1;
              end
            end
          end
        endcase

        // The entry after the one entered is fetched at once
        if (enter) begin
          state[port]          <= GATE_RUN;
          current[port]        <= upcoming[port];
          bank[port]           <= upcoming[port].bank;
          upcoming_valid[port] <= 1'b0;
          follow_last = upcoming[port].index == schedule[upcoming[port].bank][port].last_entry;
          if (follow_last && !schedule[active_bank][port].list_enable) begin
            upcoming[port].stop  <= 1'b1;
            upcoming_valid[port] <= 1'b1;
          end else begin
            fetch_pending[port]   <= 1'b1;
            fetch[port].index     <= follow_last ? '0 : upcoming[port].index + 1'b1;
            fetch[port].bank      <= follow_last ? active_bank : upcoming[port].bank;
            fetch[port].new_cycle <= follow_last;
            fetch[port].first     <= 1'b0;
          end
        end

        if (!sync_valid_q) begin
          state[port]          <= GATE_IDLE;
          upcoming_valid[port] <= 1'b0;
          fetch_pending[port]  <= 1'b0;
        end
      end
    end
  end

  assign gate_bank = bank;

  // ===========================================================================
  // Guard band budgets
  // ===========================================================================
  // Each step holds one add or one multiply. The view stages carry the gate
  // state alongside so that the selection sees one consistent snapshot.

  typedef struct packed {
    logic              running;
    logic [MASK_W-1:0] mask;
    logic [MASK_W-1:0] hold;
    logic [MASK_W-1:0] extend;
  } view_t;

  view_t   [ PORTS-1:0]                     snap_view;
  time_t   [ PORTS-1:0]                     snap_current_end;
  time_t   [ PORTS-1:0]                     snap_upcoming_end;
  time_t   [ PORTS-1:0]                     snap_lead_time;
  logic    [ PORTS-1:0][BYTES_PER_NS_W-1:0] snap_rate;

  view_t   [ PORTS-1:0]                     remain_view;
  time_t   [ PORTS-1:0]                     remain_start;
  budget_t [ PORTS-1:0]                     remain_current;
  budget_t [ PORTS-1:0]                     remain_upcoming;
  logic    [ PORTS-1:0][BYTES_PER_NS_W-1:0] remain_rate;

  view_t   [ PORTS-1:0]                     budget_view;
  time_t   [ PORTS-1:0]                     budget_start;
  budget_t [ PORTS-1:0]                     budget_current;
  budget_t [ PORTS-1:0]                     budget_upcoming;

  view_t   [ PORTS-1:0]                     final_view;
  logic    [NUM_TQ-1:0]                     fits;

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

  localparam view_t VIEW_RESET = '{running: 1'b0, mask: '0, hold: '1, extend: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_view   <= {PORTS{VIEW_RESET}};
      remain_view <= {PORTS{VIEW_RESET}};
      budget_view <= {PORTS{VIEW_RESET}};
      final_view  <= {PORTS{VIEW_RESET}};
      fits        <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        snap_view[port].running <= state[port] == GATE_RUN;
        snap_view[port].mask <= current[port].mask;
        snap_view[port].hold <= timing[bank[port]][port].hold_mask;
        snap_view[port].extend  <= (upcoming_valid[port] && !upcoming[port].stop)
                                   ? upcoming[port].mask : '0;
        remain_view[port] <= snap_view[port];
        budget_view[port] <= remain_view[port];
        final_view[port] <= budget_view[port];
        for (int class_index = 0; class_index < NUM_TC; class_index++) begin
          int      queue;
          budget_t budget;
          queue = port * NUM_TC + class_index;
          budget = budget_view[port].extend[class_index] ? budget_upcoming[port]
                                                         : budget_current[port];
          fits[queue] <= tq_nonempty[queue] && (BUDGET_W'(frame_wire_length(
              tq_head[queue].length, tq_head[queue].tag_present, edit_mode[port]
          )) <= budget);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      logic  projected_later;
      time_t start;

      // Snapshot of the engine
      snap_current_end[port]  <= current[port].end_time;
      snap_upcoming_end[port] <= upcoming[port].end_time;
      snap_lead_time[port]    <= sync_low + time_t'(timing[bank[port]][port].lead);
      snap_rate[port]         <= timing[bank[port]][port].bytes_per_ns;

      // Start and remaining time
      projected_later = time_before(snap_lead_time[port], projected[port]);
      start = projected_later ? projected[port] : snap_lead_time[port];
      remain_rate[port] <= snap_rate[port];
      remain_start[port] <= start;
      remain_current[port] <= clamp_remaining(snap_current_end[port] - start);
      remain_upcoming[port] <= clamp_remaining(snap_upcoming_end[port] - start);

      // Budget in bytes
      budget_start[port] <= remain_start[port];
      budget_current[port] <= scale_budget(remain_current[port], remain_rate[port]);
      budget_upcoming[port] <= scale_budget(remain_upcoming[port], remain_rate[port]);

      // Start of the offered frame
      start_view[port] <= budget_start[port];
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      view_running[port] = final_view[port].running;
      for (int class_index = 0; class_index < NUM_TC; class_index++) begin
        gate_open[port*NUM_TC+class_index] = final_view[port].running
            ? final_view[port].mask[class_index] && fits[port*NUM_TC+class_index]
            : final_view[port].hold[class_index];
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [PORTS-1:0] fetch_overlap;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      fetch_overlap[port] = fetch_pending[port] && in_flight[port];
    end
  end

  a_one_fetch_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_overlap == '0);

  a_fetch_granted :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> fetch_pending[fetch_port]);
`endif

endmodule
