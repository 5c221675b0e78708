// =============================================================================
// cht_regs_swap_props.sv : old bank ownership proof of the swap
// =============================================================================

module cht_regs_swap_props #(
    parameter  int STAGES      = 4,
    parameter  int PORTS       = 2,
    parameter  int OCCUPANCY_W = 2,
    localparam int CAPACITY    = (1 << OCCUPANCY_W) - 1,
    localparam int SLOT_W      = $clog2(CAPACITY)
) (
    input logic clk,
    input logic rst_n,

    input logic swap_request,
    input logic accept,

    input logic [STAGES-1:0]             pass_request,
    input logic [STAGES-1:0]             drop_request,
    input logic [STAGES-1:0][SLOT_W-1:0] drop_slot,

    input logic [PORTS-1:0] gate_move
);

  typedef logic [OCCUPANCY_W-1:0] stage_count_t;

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
  // Register file abstraction
  // ===========================================================================
  // A swap command is refused while a swap is pending. An accepted one flips
  // the active bank and pulses swap in the same edge.

  logic active_bank;
  logic swap;
  logic swap_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
      swap        <= 1'b0;
    end else begin
      swap <= swap_request && !swap_pending;
      if (swap_request && !swap_pending) begin
        active_bank <= !active_bank;
      end
    end
  end

  // ===========================================================================
  // Pipeline abstraction
  // ===========================================================================
  // Every stage keeps its records in order with the bank each latched at
  // intake. A pass takes the oldest record on to the next stage, a discard
  // removes any record, and a stage holds at most CAPACITY records. A record
  // leaves a stage no earlier than the cycle after it entered.

  logic         [STAGES-1:0]               enter;
  logic         [STAGES-1:0]               enter_bank;
  logic         [STAGES-1:0]               pass_valid;
  logic         [STAGES-1:0]               pass_bank;
  logic         [STAGES-1:0]               drop_valid;
  stage_count_t [STAGES-1:0]               stage_count;
  logic         [STAGES-1:0][CAPACITY-1:0] stage_bank;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      pass_valid[stage] = pass_request[stage] && stage_count[stage] != '0;
      pass_bank[stage] = stage_bank[stage][0];
      drop_valid[stage] = drop_request[stage] && 32'(drop_slot[stage]) < 32'(stage_count[stage]) &&
          !(pass_valid[stage] && drop_slot[stage] == '0);
    end
    enter[0]      = accept;
    enter_bank[0] = active_bank;
    for (int stage = 1; stage < STAGES; stage++) begin
      enter[stage]      = pass_valid[stage-1];
      enter_bank[stage] = pass_bank[stage-1];
    end
  end

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      if (enter[stage] && !pass_valid[stage] && !drop_valid[stage]) begin
        assume (32'(stage_count[stage]) < CAPACITY);
      end
    end
  end

  // Slot 0 is the oldest record. A pass and a discard in one cycle remove
  // two different records.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_count[stage] <= stage_count[stage] + stage_count_t'(enter[stage]) -
            stage_count_t'(pass_valid[stage]) - stage_count_t'(drop_valid[stage]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      logic [CAPACITY-1:0] banks;
      int                  count;
      banks = stage_bank[stage];
      count = 32'(stage_count[stage]);
      if (drop_valid[stage]) begin
        for (int slot = 0; slot < CAPACITY - 1; slot++) begin
          if (slot >= 32'(drop_slot[stage])) begin
            banks[slot] = banks[slot+1];
          end
        end
        count = count - 1;
      end
      if (pass_valid[stage]) begin
        banks = banks >> 1;
        count = count - 1;
      end
      for (int slot = 0; slot < CAPACITY; slot++) begin
        if (enter[stage] && slot == count) begin
          banks[slot] = enter_bank[stage];
        end
      end
      stage_bank[stage] <= banks;
    end
  end

  // ===========================================================================
  // Gate lists
  // ===========================================================================
  // A port moves to the active bank at the end of any gate cycle, never back.

  logic [PORTS-1:0] gate_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_bank <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (gate_move[port]) begin
          gate_bank[port] <= active_bank;
        end
      end
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  cht_regs_swap #(
      .STAGES     (STAGES),
      .PORTS      (PORTS),
      .OCCUPANCY_W(OCCUPANCY_W)
  ) u_swap (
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

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic old_record;
  logic old_gate;

  always_comb begin
    old_record = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int slot = 0; slot < CAPACITY; slot++) begin
        if (32'(slot) < 32'(stage_count[stage]) && stage_bank[stage][slot] != active_bank) begin
          old_record = 1'b1;
        end
      end
    end
    old_gate = gate_bank != {PORTS{active_bank}};
  end

  // The bank that APB may write has no user unless a swap is pending
  always_comb begin
    if (rst_n) begin
      assert (swap_pending || !old_record);
      assert (swap_pending || !old_gate);
    end
  end

  // Reachability, so that the proof is not vacuous
  logic swap_done;
  logic swapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swapped <= 1'b0;
    end else if (swap) begin
      swapped <= 1'b1;
    end
  end

  assign swap_done = swapped && !swap_pending;

  always_comb begin
    if (rst_n) begin
      cover (swap_pending && old_record && stage_count[STAGES-1] != '0);
      cover (swap_done && stage_count[0] != '0 && stage_count[STAGES-1] != '0);
    end
  end

endmodule
