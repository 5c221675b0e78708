// =============================================================================
// cht_regs_swap_sva.sv : old bank ownership assertions for simulation
// =============================================================================

module cht_regs_swap_sva #(
    parameter int STAGES = 4,
    parameter int PORTS  = 16
) (
    input logic clk,
    input logic rst_n,

    input logic active_bank,
    input logic swap,
    input logic accept,

    input logic [STAGES-1:0] pass_valid,
    input logic [STAGES-1:0] pass_bank,
    input logic [STAGES-1:0] drop_valid,

    input logic [PORTS-1:0] gate_bank,

    input logic swap_pending
);

  typedef logic [31:0] tally_t;

  // ===========================================================================
  // Records per stage and bank
  // ===========================================================================
  // A discard does not tell its bank, so a stage is known to hold a record
  // of the old bank only when it holds more records than the new bank can
  // account for. The tallies restart whenever a stage runs empty.

  logic   [STAGES-1:0]      enter;
  logic   [STAGES-1:0]      enter_bank;
  tally_t [STAGES-1:0]      held;
  tally_t [STAGES-1:0][1:0] bank_held;
  logic   [STAGES-1:0]      old_record;

  always_comb begin
    enter[0]      = accept;
    enter_bank[0] = active_bank;
    for (int stage = 1; stage < STAGES; stage++) begin
      enter[stage]      = pass_valid[stage-1];
      enter_bank[stage] = pass_bank[stage-1];
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      old_record[stage] = held[stage] > bank_held[stage][active_bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= '0;
      bank_held <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        tally_t held_next;
        held_next = held[stage] + tally_t'(enter[stage]) - tally_t'(pass_valid[stage]) -
            tally_t'(drop_valid[stage]);
        held[stage] <= held_next;
        for (int bank = 0; bank < 2; bank++) begin
          if (held_next == '0) begin
            bank_held[stage][bank] <= '0;
          end else begin
            bank_held[stage][bank] <= bank_held[stage][bank] +
                tally_t'(enter[stage] && enter_bank[stage] == 1'(bank)) -
                tally_t'(pass_valid[stage] && pass_bank[stage] == 1'(bank));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Gate lists running since before the last swap
  // ===========================================================================
  // A gate list only ever starts on the active bank, so a port that has kept
  // its bank since the last swap runs the old bank when the two differ. The
  // regs unit testbench moves gate_bank to the shadow bank a few cycles ahead
  // of the swap, and only this form of the check accepts that.

  logic [PORTS-1:0] gate_bank_last;
  logic [PORTS-1:0] gate_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_kept <= '0;
    end else begin
      gate_kept <= swap ? '1 : gate_kept & ~(gate_bank ^ gate_bank_last);
    end
  end

  always_ff @(posedge clk) begin
    gate_bank_last <= gate_bank;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_old_record_pending :
  assert property (@(posedge clk) disable iff (!rst_n) old_record != '0 |-> swap_pending);

  a_old_gate_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((gate_bank ^ {PORTS{active_bank}}) & gate_kept & ~(gate_bank ^ gate_bank_last)) != '0 |->
      swap_pending);

endmodule

bind cht_regs_swap cht_regs_swap_sva #(
    .STAGES(STAGES),
    .PORTS (PORTS)
) u_ownership_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .active_bank (active_bank),
    .swap        (swap),
    .accept      (accept),
    .pass_valid  (pass_valid),
    .pass_bank   (pass_bank),
    .drop_valid  (drop_valid),
    .gate_bank   (gate_bank),
    .swap_pending(swap_pending)
);
