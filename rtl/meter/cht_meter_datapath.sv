// =============================================================================
// cht_meter_datapath.sv : check pipeline shared by both lanes
// =============================================================================

module cht_meter_datapath
  import cht_pkg::*;
  import cht_meter_pkg::*;
#(
    parameter  cht_cfg_t CFG   = CHT_LARGE,
    localparam int       ROWS  = CFG.meters / 2,
    localparam int       ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic          issue_valid,
    input cht_meter_op_t issue_op,

    // Part and load value of the table window's ring operation, held by the
    // window until that operation's result
    input logic [SLOT_W-1:0] table_part,
    input sum_t              load_sum,

    input cht_meter_general_t [1:0]              general_rdata,
    input cht_meter_window_t  [1:0][WINDOWS-1:0] window_rdata,
    input cht_meter_state_t   [1:0]              state_rdata,
    input ring_t              [1:0]              ring_rdata,

    // Window parts of the configuration, read four cycles after issue
    output logic [1:0] window_read,
    output logic [ROW_W:0] window_address,

    // Ring requests, one cycle before the lane performs them
    output logic [      1:0] ring_read,
    output logic [ROW_W-1:0] ring_read_row,

    output logic             [      1:0] state_write,
    output logic             [ROW_W-1:0] state_write_row,
    output cht_meter_state_t             state_wdata,

    output logic [             1:0] ring_write,
    output logic [       ROW_W-1:0] ring_write_row,
    output logic [RING_ENTRIES-1:0] ring_write_entries,
    output sum_t                    ring_wdata,

    output logic              result_valid,
    output cht_meter_result_t result
);

  localparam int LAST = 9;
  localparam int FORWARD_LAST = 11;
  localparam int SOURCES = 4;

  typedef logic [WINDOWS-1:0][SUM_W-1:0] window_sums_t;

  typedef struct packed {
    cht_meter_op_t                  op;
    cht_meter_general_t             general;
    cht_meter_state_t               ram_state;
    logic [K_W-1:0]                 k;
    logic                           is_check;
    logic                           hold_enqueue;
    sum_t                           contribution;
    time_t                          granule;
    time_t                          deadline;
    logic [WINDOWS-1:0]             window_enable;
    logic [WINDOWS-1:0]             threshold_below;
    window_sums_t                   threshold_less;
    logic [2:0]                     source;
    sum_t                           settled_sum;
    time_t                          lag;
    time_t                          last_granule;
    logic [K_W-1:0]                 last_k;
    epoch_t                         last_epoch;
    time_t                          eval_granule;
    logic [OFFSET_W-1:0]            passed;
    time_t                          new_granule;
    logic [K_W-1:0]                 new_k;
    epoch_t                         new_epoch;
    logic                           state_write;
    logic                           ring_write;
    time_t                          next_key;
    logic [WINDOWS-1:0][SLOT_W-1:0] near_slot;
    logic [WINDOWS-1:0][SLOT_W-1:0] far_slot;
    logic [WINDOWS-1:0]             near_is_sum;
    logic [WINDOWS-1:0]             far_is_sum;
    logic [RING_ENTRIES-1:0]        reads_sum;
    logic                           ring_hit;
    window_sums_t                   near_entry;
    window_sums_t                   far_entry;
    sum_t                           sum_in;
    sum_t                           sum_plus;
    window_sums_t                   count;
    logic [1:0][SUM_W-1:0]          ring_pair;
    logic [WINDOWS-1:0]             index;
    verdict_e                       verdict;
    sum_t                           sum_out;
  } stage_t;

  typedef struct packed {
    meter_t         meter;
    logic           state_write;
    time_t          new_granule;
    logic [K_W-1:0] new_k;
    epoch_t         new_epoch;
    sum_t           sum_out;
  } forward_t;

  // Stage registers, one operation per cycle, lanes alternating
  logic     [             LAST:1] valid;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t   [             LAST:1] stage;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_t   [             LAST:1] next;

  // Results of earlier operations, from the stage registers up to the last
  // stage and from a short chain beyond it
  logic     [     FORWARD_LAST:5] forward_valid;
  forward_t [     FORWARD_LAST:5] forward;
  logic     [FORWARD_LAST:LAST+1] chain_valid;
  forward_t [FORWARD_LAST:LAST+1] chain;

  // One entry of a ring row, by an AND-OR of the decoded slot
  function automatic sum_t ring_entry(ring_t ring, logic [SLOT_W-1:0] slot);
    sum_t entry;
    entry = '0;
    for (int j = 0; j < RING_ENTRIES; j++) begin
      entry |= ring[j] & {SUM_W{slot == SLOT_W'(j)}};
    end
    return entry;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid       <= '0;
      chain_valid <= '0;
    end else begin
      valid       <= {valid[LAST-1:1], issue_valid};
      chain_valid <= {chain_valid[FORWARD_LAST-1:LAST+1], valid[LAST]};
    end
  end

  always_comb begin
    for (int n = 5; n <= LAST; n++) begin
      forward_valid[n]       = valid[n];
      forward[n].meter       = stage[n].op.meter;
      forward[n].state_write = stage[n].state_write;
      forward[n].new_granule = stage[n].new_granule;
      forward[n].new_k       = stage[n].new_k;
      forward[n].new_epoch   = stage[n].new_epoch;
      forward[n].sum_out     = stage[n].sum_out;
    end
    forward_valid[FORWARD_LAST:LAST+1] = chain_valid;
    forward[FORWARD_LAST:LAST+1]       = chain;
  end

  // ===========================================================================
  // Issue and RAM outputs
  // ===========================================================================

  always_comb begin
    next[1]    = '0;
    next[1].op = issue_op;
  end

  always_comb begin
    next[2]           = stage[1];
    next[2].general   = general_rdata[stage[1].op.lane];
    next[2].ram_state = state_rdata[stage[1].op.lane];
  end

  // ===========================================================================
  // Granule and contribution
  // ===========================================================================

  always_comb begin
    time_t base;

    next[3] = stage[2];
    next[3].k = (stage[2].general.k > K_W'(K_MAX)) ? K_W'(K_MAX) : stage[2].general.k;

    base = stage[2].op.check_time;
    if (stage[2].op.kind == KIND_SWEEP) begin
      base = base - SWEEP_AGE;
    end
    next[3].granule = base >> next[3].k;

    next[3].contribution = stage[2].general.frames ? sum_t'(1) : sum_t'(stage[2].op.length);
    next[3].deadline = stage[2].op.check_time + time_t'(stage[2].general.hold_limit);
    next[3].hold_enqueue = (stage[2].op.kind == KIND_ENQUEUE) && stage[2].general.hold;
    next[3].is_check = (stage[2].op.kind == KIND_HEAD)
                    || ((stage[2].op.kind == KIND_ENQUEUE) && !stage[2].general.hold);
  end

  // ===========================================================================
  // Last granule, forwarded from operations not yet written
  // ===========================================================================
  // The state RAM is written 9 cycles after issue, so the four operations of
  // the lane issued before this one may still be in flight. The sum of such
  // an operation is taken once it has reached the last stage.

  logic [SOURCES:1] state_hit;

  always_comb begin
    next[4] = stage[3];
    for (int m = 1; m <= SOURCES; m++) begin
      state_hit[m] = forward_valid[3+2*m] && forward[3+2*m].state_write
                  && (forward[3+2*m].meter == stage[3].op.meter);
    end

    next[4].source       = '0;
    next[4].last_granule = stage[3].ram_state.granule;
    next[4].last_k       = stage[3].ram_state.k;
    next[4].last_epoch   = stage[3].ram_state.epoch;
    for (int m = SOURCES; m >= 1; m--) begin
      if (state_hit[m]) begin
        next[4].source       = 3'(m);
        next[4].last_granule = forward[3+2*m].new_granule;
        next[4].last_k       = forward[3+2*m].new_k;
        next[4].last_epoch   = forward[3+2*m].new_epoch;
      end
    end
    next[4].lag = stage[3].granule - next[4].last_granule;

    next[4].settled_sum = stage[3].ram_state.sum;
    if (next[4].source == 3'd3) begin
      next[4].settled_sum = forward[9].sum_out;
    end else if (next[4].source == 3'd4) begin
      next[4].settled_sum = forward[11].sum_out;
    end
  end

  // ===========================================================================
  // Evaluation granule
  // ===========================================================================

  time_t field_mask;
  time_t sign_bit;
  time_t lag_field;
  logic  lag_negative;
  logic  lag_zero;
  logic  lag_small;
  logic  k_changed;
  logic  sweep_moves;

  always_comb begin
    next[5]      = stage[4];

    field_mask   = {TIME_W{1'b1}} >> stage[4].k;
    sign_bit     = time_t'(32'h8000_0000) >> stage[4].k;
    lag_field    = stage[4].lag & field_mask;
    lag_negative = |(stage[4].lag & sign_bit);
    lag_zero     = (lag_field == '0);
    lag_small    = (lag_field[TIME_W-1:SLOT_W] == '0);
    k_changed    = (stage[4].last_k != stage[4].k) || (stage[4].last_epoch != stage[4].op.epoch);
    sweep_moves  = k_changed || (!lag_negative && lag_field > time_t'(RING_ENTRIES));

    if (k_changed) begin
      next[5].eval_granule = stage[4].granule;
      next[5].passed       = OFFSET_W'(RING_ENTRIES);
    end else if (lag_negative || lag_zero) begin
      next[5].eval_granule = stage[4].last_granule;
      next[5].passed       = '0;
    end else if (lag_small) begin
      next[5].eval_granule = stage[4].granule;
      next[5].passed       = OFFSET_W'(lag_field[SLOT_W-1:0]);
    end else begin
      next[5].eval_granule = stage[4].granule;
      next[5].passed       = OFFSET_W'(RING_ENTRIES);
    end

    next[5].ring_write = stage[4].is_check;
    next[5].state_write = stage[4].is_check || ((stage[4].op.kind == KIND_SWEEP) && sweep_moves)
                       || stage[4].op.load;
    next[5].new_k = next[5].state_write ? stage[4].k : stage[4].last_k;
    next[5].new_epoch = next[5].state_write ? stage[4].op.epoch : stage[4].last_epoch;

    // Sum load keeps TS and leaves the ring stale, kS = 31 restarts the meter
    if (stage[4].op.load) begin
      next[5].new_k       = K_EMPTY;
      next[5].new_epoch   = stage[4].last_epoch;
      next[5].new_granule = '0;
    end else if (stage[4].is_check) begin
      next[5].new_granule = next[5].eval_granule;
    end else if (next[5].state_write) begin
      next[5].new_granule = (stage[4].granule - time_t'(RING_ENTRIES)) & field_mask;
    end else begin
      next[5].new_granule = stage[4].last_granule;
    end
  end

  // ===========================================================================
  // Window slots, thresholds and write mask
  // ===========================================================================

  logic              [        SLOT_W-1:0] granule_slot;
  cht_meter_window_t [       WINDOWS-1:0] window;
  logic              [  RING_ENTRIES-1:0] age_below;
  // Only the high half of the doubled thermometer is taken
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [2*RING_ENTRIES-1:0] age_rotated;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    window = window_rdata[stage[5].op.lane];
  end

  always_comb begin
    next[6] = stage[5];
    granule_slot = stage[5].eval_granule[SLOT_W-1:0];
    if (stage[5].source == 3'd2) begin
      next[6].settled_sum = forward[9].sum_out;
    end

    for (int w = 0; w < WINDOWS; w++) begin
      logic [SUM_W:0] difference;
      difference = {1'b0, window[w].threshold} - {1'b0, stage[5].contribution};
      next[6].window_enable[w] = window[w].enable;
      next[6].threshold_below[w] = difference[SUM_W];
      next[6].threshold_less[w] = difference[SUM_W-1:0];
    end
    // A held enqueue takes no key, so its deadline travels in the key field
    if (stage[5].hold_enqueue) begin
      next[6].next_key = stage[5].deadline;
    end else begin
      next[6].next_key = (stage[5].eval_granule + 1'b1) << stage[5].k;
    end

    for (int w = 0; w < WINDOWS; w++) begin
      logic [OFFSET_W-1:0] near;
      logic [OFFSET_W-1:0] far;
      logic [PERIOD_W-1:0] period;
      logic [  SLOT_W-1:0] period_mask;
      logic [OFFSET_W-1:0] near_offset;
      logic [OFFSET_W-1:0] far_offset;

      near_offset = window[w].near_offset;
      far_offset  = window[w].far_offset;
      period      = window[w].period;
      if (period > PERIOD_W'(PERIOD_MAX)) begin
        period = PERIOD_W'(PERIOD_MAX);
      end
      period_mask = SLOT_W'((1 << period) - 1);
      if (window[w].jumping) begin
        near = '0;
        far  = OFFSET_W'(granule_slot & period_mask) + 1'b1;
      end else begin
        near = (near_offset > OFFSET_W'(RING_ENTRIES)) ? OFFSET_W'(RING_ENTRIES) : near_offset;
        far  = (far_offset > OFFSET_W'(RING_ENTRIES)) ? OFFSET_W'(RING_ENTRIES) : far_offset;
      end
      next[6].near_slot[w]   = granule_slot - near[SLOT_W-1:0];
      next[6].far_slot[w]    = granule_slot - far[SLOT_W-1:0];
      next[6].near_is_sum[w] = (near == '0) || (near <= stage[5].passed);
      next[6].far_is_sum[w]  = (far == '0) || (far <= stage[5].passed);
    end

    // Entry j has age slot - 1 - j, so the entries younger than passed are a
    // thermometer of ages, reversed and rotated left by the slot
    for (int age = 0; age < RING_ENTRIES; age++) begin
      age_below[RING_ENTRIES-1-age] = (OFFSET_W'(age) < stage[5].passed);
    end
    age_rotated = {age_below, age_below} << granule_slot;
    next[6].reads_sum = age_rotated[2*RING_ENTRIES-1:RING_ENTRIES];

    // A ring read takes slots 2p and 2p + 1 through window 0
    if (stage[5].op.kind == KIND_READ) begin
      next[6].near_slot[0]   = {table_part[3:0], 1'b0};
      next[6].far_slot[0]    = {table_part[3:0], 1'b1};
      next[6].near_is_sum[0] = next[6].reads_sum[{table_part[3:0], 1'b0}];
      next[6].far_is_sum[0]  = next[6].reads_sum[{table_part[3:0], 1'b1}];
    end

    next[6].ring_hit = valid[7] && stage[7].ring_write && (stage[7].op.meter == stage[5].op.meter);
  end

  // Requests for the next cycle, as the lane registers them
  always_comb begin
    window_read = '0;
    window_read[stage[4].op.lane] = valid[4];
    window_address = {stage[4].op.bank, stage[4].op.meter[ROW_W:1]};

    ring_read = '0;
    ring_read[stage[4].op.lane] = valid[4] && (stage[4].is_check
                                            || (stage[4].op.kind == KIND_READ && !stage[4].op.load));
    ring_read_row = stage[4].op.meter[ROW_W:1];
  end

  // ===========================================================================
  // Window entries
  // ===========================================================================
  // The ring is written 8 cycles after issue and read 5 cycles after it, so
  // the operation of the lane issued before this one has not written yet.
  // The entries it writes are taken from its sum instead.

  ring_t ring_row;

  always_comb begin
    next[7] = stage[6];
    ring_row = (ring_rdata[0] & {$bits(ring_t) {!stage[6].op.lane}}) |
        (ring_rdata[1] & {$bits(ring_t) {stage[6].op.lane}});
    for (int w = 0; w < WINDOWS; w++) begin
      if (stage[6].ring_hit && stage[8].reads_sum[stage[6].near_slot[w]]) begin
        next[7].near_entry[w] = stage[8].sum_in;
      end else begin
        next[7].near_entry[w] = ring_entry(ring_row, stage[6].near_slot[w]);
      end
      if (stage[6].ring_hit && stage[8].reads_sum[stage[6].far_slot[w]]) begin
        next[7].far_entry[w] = stage[8].sum_in;
      end else begin
        next[7].far_entry[w] = ring_entry(ring_row, stage[6].far_slot[w]);
      end
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  sum_t sum_in;

  always_comb begin
    next[8] = stage[7];
    sum_in = (stage[7].source == 3'd1) ? forward[9].sum_out : stage[7].settled_sum;
    next[8].sum_in = sum_in;
    next[8].sum_plus = sum_in + stage[7].contribution;
    for (int w = 0; w < WINDOWS; w++) begin
      sum_t near_value;
      sum_t far_value;
      near_value       = stage[7].near_is_sum[w] ? sum_in : stage[7].near_entry[w];
      far_value        = stage[7].far_is_sum[w] ? sum_in : stage[7].far_entry[w];
      next[8].count[w] = near_value - far_value;
      if (w == 0) begin
        next[8].ring_pair = {far_value, near_value};
      end
    end
  end

  // ===========================================================================
  // Verdict
  // ===========================================================================

  logic [1:0] admit_entry;

  always_comb begin
    next[9] = stage[8];
    for (int w = 0; w < WINDOWS; w++) begin
      next[9].index[w] = stage[8].window_enable[w]
                      && (stage[8].threshold_below[w]
                          || stage[8].count[w] > stage[8].threshold_less[w]);
    end
    admit_entry = stage[8].general.admit[2*next[9].index+:2];
    case (admit_entry)
      2'd0:    next[9].verdict = VERDICT_PASS;
      2'd1:    next[9].verdict = VERDICT_MARK;
      default: next[9].verdict = VERDICT_DROP;
    endcase
    // The load select sits on the early side, off the verdict path
    next[9].sum_out = (stage[8].is_check && next[9].verdict != VERDICT_DROP) ? stage[8].sum_plus
                    : stage[8].op.load ? load_sum : stage[8].sum_in;
  end

  always_ff @(posedge clk) begin
    stage <= next;
  end

  // ===========================================================================
  // State forwarding chain
  // ===========================================================================

  always_ff @(posedge clk) begin
    chain[LAST+1] <= forward[LAST];
    for (int n = LAST + 2; n <= FORWARD_LAST; n++) begin
      chain[n] <= chain[n-1];
    end
  end

  // ===========================================================================
  // Write-back and results
  // ===========================================================================

  // Only the entries brought current are written, all with the sum before
  // this operation's contribution. The request leaves a cycle early and is
  // performed with the operation in the eighth stage.
  always_comb begin
    ring_write                   = '0;
    ring_write[stage[7].op.lane] = valid[7] && stage[7].ring_write;
    ring_write_row               = stage[7].op.meter[ROW_W:1];
    ring_write_entries           = stage[7].reads_sum;
    ring_wdata                   = sum_in;
  end

  always_comb begin
    state_write                   = '0;
    state_write[stage[9].op.lane] = valid[9] && stage[9].state_write;
    state_write_row               = stage[9].op.meter[ROW_W:1];
    state_wdata.k                 = stage[9].new_k;
    state_wdata.epoch             = stage[9].new_epoch;
    state_wdata.granule           = stage[9].new_granule;
    state_wdata.sum               = stage[9].sum_out;
  end

  // A ring read writes no state, so its new G, kS and TS are those it read
  logic [TBL_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    if (!stage[9].op.load && table_part == SLOT_W'(RING_STATE_PART)) begin
      read_data[SUM_W-1:0] = stage[9].sum_in;
      read_data[75:44]     = stage[9].new_granule;
      read_data[107:76]    = stage[9].eval_granule;
      read_data[112:108]   = stage[9].new_k;
      read_data[114:113]   = stage[9].new_epoch;
    end else if (!stage[9].op.load && table_part < SLOT_W'(RING_STATE_PART)) begin
      read_data[SUM_W-1:0] = stage[9].ring_pair[0];
      read_data[87:44]     = stage[9].ring_pair[1];
      read_data[119:88]    = stage[9].eval_granule;
    end
  end

  always_comb begin
    // Only the operation fields that the unit reports are passed on
    result_valid         = valid[9];
    result.op            = '0;
    result.op.kind       = stage[9].op.kind;
    result.op.meter      = stage[9].op.meter;
    result.op.check_time = stage[9].op.check_time;
    result.op.sq         = stage[9].op.sq;
    result.op.slot       = stage[9].op.slot;
    result.hold          = stage[9].hold_enqueue;
    result.deadline      = stage[9].next_key;
    result.next_key      = stage[9].next_key;
    result.eval_granule  = stage[9].eval_granule;
    result.new_granule   = stage[9].new_granule;
    result.sum           = stage[9].sum_in;
    result.count         = stage[9].count;
    result.index         = stage[9].index;
    result.verdict       = stage[9].verdict;
    result.read_data     = read_data;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Operations two cycles apart come from one lane
  a_lane_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[1] && valid[3] |-> stage[1].op.lane == stage[3].op.lane);

  a_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[1] && valid[2] |-> stage[1].op.lane != stage[2].op.lane);

  a_ring_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_read & ring_write) == '0);

  a_load_is_table_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[1] && stage[1].op.load |-> stage[1].op.kind == KIND_READ
                                     && table_part == SLOT_W'(RING_STATE_PART));

  a_load_keeps_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[9] && stage[9].op.load |-> stage[9].state_write && !stage[9].ring_write);

  a_read_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[9] && stage[9].op.kind == KIND_READ && !stage[9].op.load |-> !stage[9].state_write);

  a_meter_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[1] |-> 32'(stage[1].op.meter) < CFG.meters);
`endif

endmodule
