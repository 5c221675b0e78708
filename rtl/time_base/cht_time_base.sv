// =============================================================================
// cht_time_base.sv : tick prescaler, local time and snapshot
// =============================================================================

module cht_time_base
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic     [      15:0] prescale,
    // ctl.swap is for the register file and the banked tables
    /* verilator lint_off UNUSEDSIGNAL */
    input cht_ctl_t              ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [SYNC_W-1:0] sync_time,
    input logic                  sync_time_valid,

    output time_t                            now,
    output time_t [calendar_groups(CFG)-1:0] lookahead,
    output logic                             tick,
    output logic                             time_loaded,
    output time_t                            capture_local,
    output logic  [              SYNC_W-1:0] capture_sync,
    output logic                             capture_sync_valid
);

  localparam int LOOKAHEAD = CFG.lookahead_cycles;
  localparam int PENDING_W = $clog2(LOOKAHEAD + 1);
  localparam int PRESCALE_W = 16;
  localparam int COPIES = calendar_groups(CFG);

  // ===========================================================================
  // Prescaler
  // ===========================================================================

  logic [PRESCALE_W-1:0] cycle_count;
  logic [  PRESCALE_W:0] cycle_count_next;
  logic                  schedule;

  // A prescale of 0 passes this compare in every cycle, as a prescale of 1
  assign cycle_count_next = {1'b0, cycle_count} + 1'b1;
  assign schedule         = (cycle_count_next >= {1'b0, prescale});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else if (schedule) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count_next[PRESCALE_W-1:0];
    end
  end

  // ===========================================================================
  // Scheduled ticks
  // ===========================================================================
  // Bit 0 feeds lookahead and bit LOOKAHEAD feeds now, so the two counters
  // see every tick exactly LOOKAHEAD cycles apart.

  logic [  LOOKAHEAD:0] scheduled;
  logic [PENDING_W-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scheduled <= '0;
      pending   <= '0;
    end else begin
      scheduled <= {scheduled[LOOKAHEAD-1:0], schedule};
      pending   <= pending + PENDING_W'(schedule) - PENDING_W'(scheduled[LOOKAHEAD-1]);
    end
  end

  // ===========================================================================
  // Local time and look-ahead
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now         <= '0;
      tick        <= 1'b0;
      time_loaded <= 1'b0;
    end else begin
      tick        <= scheduled[LOOKAHEAD] && !ctl.time_load;
      time_loaded <= ctl.time_load;

      if (ctl.time_load) begin
        now <= ctl.time_value;
      end else begin
        now <= now + TIME_W'(scheduled[LOOKAHEAD]);
      end
    end
  end

  // pending counts the ticks in scheduled[LOOKAHEAD-1:0], which all reach
  // now after the load
  time_t lookahead_next;

  assign lookahead_next = ctl.time_load ? ctl.time_value + TIME_W'(pending)
                                        : lookahead[0] + TIME_W'(scheduled[0]);

  // Every calendar group takes its own copy, so that no net carries the
  // load of all slots. The copies are kept because synthesis would merge
  // flip-flops that share their next state.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead <= '0;
    end else begin
      lookahead <= {COPIES{lookahead_next}};
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_local      <= '0;
      capture_sync       <= '0;
      capture_sync_valid <= 1'b0;
    end else if (ctl.capture) begin
      capture_local      <= now;
      capture_sync       <= sync_time;
      capture_sync_valid <= sync_time_valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n) pending == PENDING_W'($countones(
      scheduled[LOOKAHEAD-1:0]
  )));

  a_tick_advances :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> now == $past(now) + 1'b1);

  a_quiet_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !tick && !time_loaded |-> now == $past(now));

  a_lookahead_gap :
  assert property (@(posedge clk) disable iff (!rst_n) lookahead[0] - now == TIME_W'($countones(
      scheduled[LOOKAHEAD:1]
  )));

  a_lookahead_copies :
  assert property (@(posedge clk) disable iff (!rst_n) lookahead == {COPIES{lookahead[0]}});
`endif

endmodule
