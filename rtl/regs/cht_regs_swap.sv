// =============================================================================
// cht_regs_swap.sv : in-flight tracking of the old bank after a swap
// =============================================================================

module cht_regs_swap #(
    parameter int STAGES      = 4,
    parameter int PORTS       = 16,
    parameter int OCCUPANCY_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic active_bank,
    input logic swap,

    // Descriptor accepted at intake
    input logic accept,

    // Per stage: a record passed on (last stage: decided) with its bank, or
    // a record discarded
    input logic [STAGES-1:0] pass_valid,
    input logic [STAGES-1:0] pass_bank,
    input logic [STAGES-1:0] drop_valid,

    // Bank of the gate control list each port runs
    input logic [PORTS-1:0] gate_bank,

    output logic swap_pending
);

  logic [STAGES-1:0]                  enter;
  logic [STAGES-1:0][OCCUPANCY_W-1:0] occupancy;
  logic [STAGES-1:0]                  new_pass;
  logic [STAGES-1:0]                  new_pass_here_or_later;
  logic [STAGES-1:0]                  clean;
  logic [STAGES-1:0]                  clean_next;
  logic                               pending;
  logic                               gates_moved;

  // ===========================================================================
  // Stage occupancy
  // ===========================================================================

  always_comb begin
    enter[0] = accept;
    for (int stage = 1; stage < STAGES; stage++) begin
      enter[stage] = pass_valid[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        occupancy[stage] <= occupancy[stage] + OCCUPANCY_W'(enter[stage]) -
            OCCUPANCY_W'(pass_valid[stage]) - OCCUPANCY_W'(drop_valid[stage]);
      end
    end
  end

  // ===========================================================================
  // Old bank drained
  // ===========================================================================
  // A stage is clean once no record of the old bank can still read a table
  // in it. That holds when a record of the new bank has left the stage or
  // any later one, because every stage keeps order, or when the stage is
  // empty while every earlier stage is clean. A discard does not tell its
  // bank, so discards only count through the occupancy.

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      new_pass[stage] = pass_valid[stage] && pass_bank[stage] == active_bank;
    end

    new_pass_here_or_later[STAGES-1] = new_pass[STAGES-1];
    for (int stage = STAGES - 2; stage >= 0; stage--) begin
      new_pass_here_or_later[stage] = new_pass[stage] || new_pass_here_or_later[stage+1];
    end

    for (int stage = 0; stage < STAGES; stage++) begin
      clean_next[stage] = clean[stage] || new_pass_here_or_later[stage] ||
          ((stage == 0 || clean[stage-1]) && occupancy[stage] == '0);
    end
  end

  assign gates_moved = gate_bank == {PORTS{active_bank}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean   <= '1;
      pending <= 1'b0;
    end else if (swap) begin
      clean   <= '0;
      pending <= 1'b1;
    end else begin
      clean <= clean_next;
      if (clean[STAGES-1] && gates_moved) begin
        pending <= 1'b0;
      end
    end
  end

  // Pending from the cycle of the flip, before the register follows
  assign swap_pending = pending || swap;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_check
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(occupancy[stage]) + 32'(enter[stage]) >= 32'(pass_valid[stage]) + 32'(drop_valid[stage]));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      &occupancy[stage] |-> !enter[stage] || pass_valid[stage] || drop_valid[stage]);
  end

  a_no_swap_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !pending);
`endif

endmodule
