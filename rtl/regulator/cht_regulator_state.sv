// =============================================================================
// cht_regulator_state.sv : bucket and group times, expiry sweep
// =============================================================================

module cht_regulator_state
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic  phase,
    input  time_t now,
    input  logic  time_loaded,
    output logic  init_done,
    output logic  hold_intake,
    output logic  idle_request,
    input  logic  upstream_busy,

    // Shaped frame in its state read cycle, phase 0
    input logic                     issue_valid,
    input logic                     issue_regulated,
    input logic                     issue_damped,
    // Identifiers are sized for the large build
    /* verilator lint_off UNUSEDSIGNAL */
    input stream_t                  issue_regulator,
    input sq_t                      issue_sq,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t                    issue_time,
    input time_t                    issue_lrd,
    input time_t                    issue_efd,
    input time_t                    issue_burst_gap,
    input logic                     issue_lrd_below_efd,
    input logic    [DURATION_W-1:0] issue_offset,
    input logic    [DURATION_W-1:0] issue_residence,

    // Decision, four cycles after the issue
    output logic  result_valid,
    output logic  result_nonconforming,
    output logic  result_residence,
    output time_t result_eligibility,

    // A read carries no data and this table has no banks
    /* verilator lint_off UNUSEDSIGNAL */
    input  cht_tbl_req_t tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output cht_tbl_rsp_t tbl_rsp
);

  localparam int REGULATORS = CFG.streams;
  localparam int QUEUES = shaper_queues(CFG);
  localparam int BET_ADDR_W = $clog2(REGULATORS);
  localparam int GE_ADDR_W = $clog2(QUEUES);

  localparam int SWEEP_LIMIT = 16384;  // slots without a sweep visit
  localparam int TABLE_LIMIT = 64;  // slots a table read may wait
  localparam int FORCE_SPACING = 4;  // slots between forced idle slots

  localparam time_t EXPIRY_SPAN = time_t'(1) << 30;

  typedef logic [BET_ADDR_W-1:0] bet_index_t;
  typedef logic [GE_ADDR_W-1:0] ge_index_t;
  typedef logic signed [TIME_W+1:0] offset_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_FRAME,
    OP_SWEEP,
    OP_TABLE
  } op_e;

  typedef enum logic [1:0] {
    MODE_FILL,
    MODE_RUN,
    MODE_DRAIN
  } mode_e;

  // Value of one index after an operation, kept for forwarding
  typedef struct packed {
    logic       bet_use;
    logic       bet_write;
    bet_index_t bet_index;
    time_t      bet_value;
    logic       ge_use;
    logic       ge_write;
    ge_index_t  ge_index;
    time_t      ge_value;
  } written_t;

  // ===========================================================================
  // Mode: fill after reset and after a time load, otherwise run
  // ===========================================================================

  mode_e      mode;
  bet_index_t fill_index;
  time_t      fill_value;
  logic       fill_last;
  logic       drained;

  assign fill_last   = (32'(fill_index) == REGULATORS - 1);
  assign hold_intake = (mode != MODE_RUN) || !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode       <= MODE_FILL;
      fill_index <= '0;
      fill_value <= time_t'(0) - EXPIRY_SPAN;
      init_done  <= 1'b0;
    end else begin
      unique case (mode)
        MODE_FILL: begin
          if (time_loaded) begin
            fill_index <= '0;
            fill_value <= now - EXPIRY_SPAN;
          end else begin
            fill_index <= fill_index + 1'b1;
            if (fill_last) begin
              mode      <= MODE_RUN;
              init_done <= 1'b1;
            end
          end
        end
        MODE_RUN: begin
          if (time_loaded) begin
            mode <= MODE_DRAIN;
          end
        end
        default: begin
          if (drained && !time_loaded) begin
            mode       <= MODE_FILL;
            fill_index <= '0;
            fill_value <= now - EXPIRY_SPAN;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Table requests
  // ===========================================================================

  logic                             table_take;
  logic                             table_busy;
  logic                             table_pending;
  logic                             table_write_step;
  logic                             table_issue;
  logic                             table_fill_answer;
  logic [          TBL_INDEX_W-1:0] table_index;
  logic [$clog2(TABLE_LIMIT+1)-1:0] table_wait;

  assign table_take = tbl_req.valid && tbl_req.table_id == TBL_REG_STATE && init_done
                   && !phase && !table_busy;
  assign table_fill_answer = table_pending && mode == MODE_FILL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy       <= 1'b0;
      table_pending    <= 1'b0;
      table_write_step <= 1'b0;
      table_wait       <= '0;
    end else begin
      table_write_step <= table_take && tbl_req.write;
      if (table_take) begin
        table_busy    <= 1'b1;
        table_pending <= !tbl_req.write;
        table_wait    <= '0;
      end else begin
        if (table_issue || table_fill_answer) begin
          table_pending <= 1'b0;
        end
        if (tbl_rsp.done) begin
          table_busy <= 1'b0;
        end
        if (table_pending && !phase && 32'(table_wait) < TABLE_LIMIT) begin
          table_wait <= table_wait + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_index <= tbl_req.index;
    end
  end

  // ===========================================================================
  // Operation of each slot
  // ===========================================================================
  // A slot without a shaped frame is given to a waiting table read or to the
  // sweep. A starved sweep goes first, so neither can wait without bound.

  logic       [  $clog2(SWEEP_LIMIT+1)-1:0] sweep_gap;
  logic       [$clog2(FORCE_SPACING+1)-1:0] force_gap;
  logic                                     sweep_starved;
  logic                                     table_starved;
  logic                                     sweep_issue;
  bet_index_t                               sweep_bet_index;
  ge_index_t                                sweep_ge_index;
  op_e                                      issue_op;
  logic                                     issue_slot;

  assign sweep_starved = (32'(sweep_gap) >= SWEEP_LIMIT);
  assign table_starved = table_pending && (32'(table_wait) >= TABLE_LIMIT);
  assign issue_slot    = !phase && (mode != MODE_FILL);

  always_comb begin
    issue_op = OP_NONE;
    if (issue_slot) begin
      if (issue_valid) begin
        issue_op = OP_FRAME;
      end else if (mode == MODE_RUN) begin
        if (table_pending && !sweep_starved) begin
          issue_op = OP_TABLE;
        end else begin
          issue_op = OP_SWEEP;
        end
      end
    end
  end

  assign table_issue = (issue_op == OP_TABLE);
  assign sweep_issue = (issue_op == OP_SWEEP);
  assign idle_request = !phase && mode == MODE_RUN && force_gap == '0
                     && (sweep_starved || table_starved);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_gap       <= '0;
      force_gap       <= '0;
      sweep_bet_index <= '0;
      sweep_ge_index  <= '0;
    end else if (!phase) begin
      if (sweep_issue) begin
        sweep_gap       <= '0;
        sweep_bet_index <= sweep_bet_index + 1'b1;
        sweep_ge_index  <= sweep_ge_index + 1'b1;
      end else if (!sweep_starved) begin
        sweep_gap <= sweep_gap + 1'b1;
      end
      if (idle_request) begin
        force_gap <= ($clog2(FORCE_SPACING + 1))'(FORCE_SPACING - 1);
      end else if (force_gap != '0) begin
        force_gap <= force_gap - 1'b1;
      end
    end
  end

  // ===========================================================================
  // State memories
  // ===========================================================================
  // Reads in phase 0, write-back of the previous slot's result in phase 1.

  written_t   written_new;
  written_t   written_last;
  /* verilator lint_off UNUSEDSIGNAL */  // already written when forwarded
  written_t   written_older;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       issue_bet_use;
  logic       issue_ge_use;
  bet_index_t issue_bet_index;
  ge_index_t  issue_ge_index;

  logic       bet_enable;
  logic       bet_write;
  bet_index_t bet_address;
  time_t      bet_wdata;
  time_t      bet_rdata;

  logic       ge_enable;
  logic       ge_write;
  ge_index_t  ge_address;
  time_t      ge_wdata;
  time_t      ge_rdata;

  always_comb begin
    unique case (issue_op)
      OP_FRAME: begin
        issue_bet_use   = issue_regulated;
        issue_ge_use    = 1'b1;
        issue_bet_index = bet_index_t'(issue_regulator);
        issue_ge_index  = ge_index_t'(issue_sq);
      end
      OP_SWEEP: begin
        issue_bet_use   = 1'b1;
        issue_ge_use    = 1'b1;
        issue_bet_index = sweep_bet_index;
        issue_ge_index  = sweep_ge_index;
      end
      OP_TABLE: begin
        issue_bet_use   = 32'(table_index) < REGULATORS;
        issue_ge_use    = 32'(table_index) < QUEUES;
        issue_bet_index = bet_index_t'(table_index);
        issue_ge_index  = ge_index_t'(table_index);
      end
      default: begin
        issue_bet_use   = 1'b0;
        issue_ge_use    = 1'b0;
        issue_bet_index = bet_index_t'(issue_regulator);
        issue_ge_index  = ge_index_t'(issue_sq);
      end
    endcase
  end

  always_comb begin
    if (mode == MODE_FILL) begin
      bet_enable  = 1'b1;
      bet_write   = 1'b1;
      bet_address = fill_index;
      bet_wdata   = fill_value;
      ge_enable   = (32'(fill_index) < QUEUES);
      ge_write    = 1'b1;
      ge_address  = ge_index_t'(fill_index);
      ge_wdata    = fill_value;
    end else if (!phase) begin
      bet_enable  = issue_bet_use;
      bet_write   = 1'b0;
      bet_address = issue_bet_index;
      bet_wdata   = written_last.bet_value;
      ge_enable   = issue_ge_use;
      ge_write    = 1'b0;
      ge_address  = issue_ge_index;
      ge_wdata    = written_last.ge_value;
    end else begin
      bet_enable  = written_last.bet_write;
      bet_write   = 1'b1;
      bet_address = written_last.bet_index;
      bet_wdata   = written_last.bet_value;
      ge_enable   = written_last.ge_write;
      ge_write    = 1'b1;
      ge_address  = written_last.ge_index;
      ge_wdata    = written_last.ge_value;
    end
  end

  cht_ram_1rw #(
      .DEPTH(REGULATORS),
      .WIDTH(TIME_W)
  ) u_bet (
      .clk    (clk),
      .enable (bet_enable),
      .write  (bet_write),
      .address(bet_address),
      .wdata  (bet_wdata),
      .rdata  (bet_rdata)
  );

  cht_ram_1rw #(
      .DEPTH(QUEUES),
      .WIDTH(TIME_W)
  ) u_ge (
      .clk    (clk),
      .enable (ge_enable),
      .write  (ge_write),
      .address(ge_address),
      .wdata  (ge_wdata),
      .rdata  (ge_rdata)
  );

  // ===========================================================================
  // Read stage: frame constants and forwarding hits
  // ===========================================================================

  op_e                         read_op;
  logic                        read_bet_use;
  logic                        read_ge_use;
  bet_index_t                  read_bet_index;
  ge_index_t                   read_ge_index;
  logic                        read_regulated;
  logic                        read_damped;
  time_t                       read_time;
  time_t                       read_lrd;
  time_t                       read_efd;
  time_t                       read_burst_gap;
  logic                        read_lrd_below_efd;
  logic       [DURATION_W-1:0] read_offset;
  logic       [DURATION_W-1:0] read_residence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_op <= OP_NONE;
    end else begin
      read_op <= issue_op;
    end
  end

  always_ff @(posedge clk) begin
    read_bet_use       <= issue_bet_use;
    read_ge_use        <= issue_ge_use;
    read_bet_index     <= issue_bet_index;
    read_ge_index      <= issue_ge_index;
    read_regulated     <= issue_regulated;
    read_damped        <= issue_damped;
    read_time          <= issue_time;
    read_lrd           <= issue_lrd;
    read_efd           <= issue_efd;
    read_burst_gap     <= issue_burst_gap;
    read_lrd_below_efd <= issue_lrd_below_efd;
    read_offset        <= issue_offset;
    read_residence     <= issue_residence;
  end

  // The slot now in the decide stage becomes the last write, and the last
  // write becomes the older one, at the end of this cycle.
  op_e                         decide_op;
  logic                        decide_bet_use;
  logic                        decide_ge_use;
  bet_index_t                  decide_bet_index;
  ge_index_t                   decide_ge_index;

  logic                        hit_bet_last;
  logic                        hit_bet_older;
  logic                        hit_ge_last;
  logic                        hit_ge_older;

  // Frame operands relative to the arrival time t5
  op_e                         sum_op;
  time_t                       sum_bet_raw;
  time_t                       sum_ge_raw;
  logic                        sum_hit_bet_last;
  logic                        sum_hit_bet_older;
  logic                        sum_hit_ge_last;
  logic                        sum_hit_ge_older;
  logic                        sum_bet_use;
  logic                        sum_ge_use;
  bet_index_t                  sum_bet_index;
  ge_index_t                   sum_ge_index;
  logic                        sum_regulated;
  logic                        sum_damped;
  time_t                       sum_lrd;
  time_t                       sum_lrd_minus_time;
  time_t                       sum_efd_minus_time;
  time_t                       sum_lrd_minus_gap;
  time_t                       sum_minus_time;
  time_t                       sum_burst_gap;
  logic                        sum_lrd_below_efd;
  logic       [DURATION_W-1:0] sum_offset;
  logic       [  DURATION_W:0] sum_conform_limit;
  logic       [DURATION_W-1:0] sum_residence;
  time_t                       sum_damper_time;
  time_t                       sum_damper_drain;
  logic                        sum_offset_over;

  assign hit_bet_last = decide_bet_use && read_bet_use && decide_bet_index == read_bet_index;
  assign hit_bet_older = written_last.bet_use && read_bet_use
                      && written_last.bet_index == read_bet_index;
  assign hit_ge_last = decide_ge_use && read_ge_use && decide_ge_index == read_ge_index;
  assign hit_ge_older  = written_last.ge_use && read_ge_use
                      && written_last.ge_index == read_ge_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_op <= OP_NONE;
    end else begin
      sum_op <= read_op;
    end
  end

  always_ff @(posedge clk) begin
    sum_bet_raw        <= bet_rdata;
    sum_ge_raw         <= ge_rdata;
    sum_hit_bet_last   <= hit_bet_last;
    sum_hit_bet_older  <= hit_bet_older;
    sum_hit_ge_last    <= hit_ge_last;
    sum_hit_ge_older   <= hit_ge_older;
    sum_bet_use        <= read_bet_use;
    sum_ge_use         <= read_ge_use;
    sum_bet_index      <= read_bet_index;
    sum_ge_index       <= read_ge_index;
    sum_regulated      <= read_regulated;
    sum_damped         <= read_damped;
    sum_lrd            <= read_lrd;
    sum_lrd_minus_time <= read_lrd - read_time;
    sum_efd_minus_time <= read_efd - read_time;
    sum_lrd_minus_gap  <= read_lrd - read_burst_gap;
    sum_minus_time     <= time_t'(0) - read_time;
    sum_burst_gap      <= read_burst_gap;
    sum_lrd_below_efd  <= read_lrd_below_efd;
    sum_offset         <= read_offset;
    sum_conform_limit  <= {1'b0, read_offset} + (DURATION_W + 1)'(2);
    sum_residence      <= read_residence;
    sum_damper_time    <= read_time + TIME_W'(read_offset);
    sum_damper_drain   <= read_time + TIME_W'(read_offset) - read_burst_gap;
    sum_offset_over    <= read_offset > read_residence;
  end

  // ===========================================================================
  // Sum stage: current values and one add each
  // ===========================================================================

  time_t bet_now;
  time_t ge_now;

  always_comb begin
    if (sum_hit_bet_last) begin
      bet_now = written_last.bet_value;
    end else if (sum_hit_bet_older) begin
      bet_now = written_older.bet_value;
    end else begin
      bet_now = sum_bet_raw;
    end
    if (sum_hit_ge_last) begin
      ge_now = written_last.ge_value;
    end else if (sum_hit_ge_older) begin
      ge_now = written_older.ge_value;
    end else begin
      ge_now = sum_ge_raw;
    end
  end

  logic                   decide_regulated;
  logic                   decide_damped;
  time_t                  decide_bet;
  time_t                  decide_ge;
  time_t                  decide_set;
  time_t                  decide_set_offset;
  time_t                  decide_bft_offset;
  time_t                  decide_set_drain;
  time_t                  decide_ge_offset;
  time_t                  decide_ge_drain;
  /* verilator lint_off UNUSEDSIGNAL */  // only the sign and the 2^30 bit
  time_t                  decide_bet_age;
  time_t                  decide_ge_age;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t                  decide_expired_value;
  logic                   decide_lrd_below_efd;
  logic  [DURATION_W-1:0] decide_offset;
  logic  [  DURATION_W:0] decide_conform_limit;
  logic  [DURATION_W-1:0] decide_residence;
  time_t                  decide_damper_time;
  time_t                  decide_damper_drain;
  logic                   decide_offset_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_op <= OP_NONE;
    end else begin
      decide_op <= sum_op;
    end
  end

  always_ff @(posedge clk) begin
    decide_bet_use       <= sum_bet_use;
    decide_ge_use        <= sum_ge_use;
    decide_bet_index     <= sum_bet_index;
    decide_ge_index      <= sum_ge_index;
    decide_regulated     <= sum_regulated;
    decide_damped        <= sum_damped;
    decide_bet           <= bet_now;
    decide_ge            <= ge_now;
    decide_set           <= bet_now + sum_lrd;
    decide_set_offset    <= bet_now + sum_lrd_minus_time;
    decide_bft_offset    <= bet_now + sum_efd_minus_time;
    decide_set_drain     <= bet_now + sum_lrd_minus_gap;
    decide_ge_offset     <= ge_now + sum_minus_time;
    decide_ge_drain      <= ge_now - sum_burst_gap;
    decide_bet_age       <= bet_now - now;
    decide_ge_age        <= ge_now - now;
    decide_expired_value <= now - EXPIRY_SPAN;
    decide_lrd_below_efd <= sum_lrd_below_efd;
    decide_offset        <= sum_offset;
    decide_conform_limit <= sum_conform_limit;
    decide_residence     <= sum_residence;
    decide_damper_time   <= sum_damper_time;
    decide_damper_drain  <= sum_damper_drain;
    decide_offset_over   <= sum_offset_over;
  end

  // ===========================================================================
  // Decide stage: comparisons and selection
  // ===========================================================================
  // Offsets from t5 are compared as signed numbers two bits wider than a
  // time, so no comparison wraps.

  offset_t set_offset;
  offset_t bft_offset;
  offset_t ge_offset;
  offset_t damper_offset;
  offset_t conform_limit;
  offset_t residence_limit;

  assign set_offset      = offset_t'(signed'(decide_set_offset));
  assign bft_offset      = offset_t'(signed'(decide_bft_offset));
  assign ge_offset       = offset_t'(signed'(decide_ge_offset));
  assign damper_offset   = offset_t'(decide_offset);
  assign conform_limit   = offset_t'(decide_conform_limit);
  assign residence_limit = offset_t'(decide_residence);

  logic set_over_damper;
  logic ge_over_damper;
  logic set_over_ge;
  logic set_over_residence;
  logic ge_over_residence;
  logic set_over_conform;
  logic damper_below_bft;
  logic ge_below_bft;

  assign set_over_damper    = set_offset > damper_offset;
  assign ge_over_damper     = ge_offset > damper_offset;
  assign set_over_ge        = set_offset >= ge_offset;
  assign set_over_residence = set_offset > residence_limit;
  assign ge_over_residence  = ge_offset > residence_limit;
  assign set_over_conform   = set_offset > conform_limit;
  assign damper_below_bft   = damper_offset < bft_offset;
  assign ge_below_bft       = ge_offset < bft_offset;

  logic  pick_set;
  logic  pick_ge;
  time_t eligibility;
  time_t drained_bet;
  logic  below_bft;
  logic  nonconforming;
  logic  residence;
  logic  frame_passes;
  logic  bet_expired;
  logic  ge_expired;

  // SET is no candidate for a damped frame. Its damper time alone decides when
  // it leaves, and a stream inside the 2-tick allowance cannot raise GE.
  assign pick_set = decide_regulated && !decide_damped && set_over_damper && set_over_ge;
  assign pick_ge  = !pick_set && ge_over_damper;

  always_comb begin
    if (pick_set) begin
      eligibility = decide_set;
      drained_bet = decide_set_drain;
    end else if (pick_ge) begin
      eligibility = decide_ge;
      drained_bet = decide_ge_drain;
    end else begin
      eligibility = decide_damper_time;
      drained_bet = decide_damper_drain;
    end
  end

  assign below_bft = damper_below_bft && ge_below_bft && (decide_damped || decide_lrd_below_efd);
  assign nonconforming = decide_regulated && decide_damped && set_over_conform;
  assign residence = decide_regulated && (decide_offset_over || ge_over_residence
                                          || !decide_damped && set_over_residence);
  assign frame_passes = !nonconforming && !residence;

  // Expired when the age, as a signed number, is below -2^30
  assign bet_expired = decide_bet_age[TIME_W-1-:2] == 2'b10;
  assign ge_expired = decide_ge_age[TIME_W-1-:2] == 2'b10;

  always_comb begin
    written_new           = '0;
    written_new.bet_use   = decide_bet_use && decide_op != OP_NONE;
    written_new.bet_index = decide_bet_index;
    written_new.bet_value = decide_bet;
    written_new.ge_use    = decide_ge_use && decide_op != OP_NONE;
    written_new.ge_index  = decide_ge_index;
    written_new.ge_value  = decide_ge;
    unique case (decide_op)
      OP_FRAME: begin
        if (frame_passes) begin
          written_new.bet_write = decide_bet_use;
          written_new.ge_write  = 1'b1;
          written_new.ge_value  = eligibility;
          if (decide_bet_use) begin
            written_new.bet_value = below_bft ? decide_set : drained_bet;
          end
        end
      end
      OP_SWEEP: begin
        if (bet_expired) begin
          written_new.bet_write = 1'b1;
          written_new.bet_value = decide_expired_value;
        end
        if (ge_expired) begin
          written_new.ge_write = 1'b1;
          written_new.ge_value = decide_expired_value;
        end
      end
      default: begin
      end
    endcase
  end

  // Forwarding registers, shifted at the end of every phase 1 cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_last  <= '0;
      written_older <= '0;
    end else if (mode == MODE_FILL) begin
      written_last  <= '0;
      written_older <= '0;
    end else if (phase) begin
      written_last  <= written_new;
      written_older <= written_last;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= (decide_op == OP_FRAME);
    end
  end

  always_ff @(posedge clk) begin
    result_nonconforming <= nonconforming;
    result_residence     <= !nonconforming && residence;
    result_eligibility   <= eligibility;
  end

  // Table answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (decide_op == OP_TABLE) begin
        tbl_rsp.done <= 1'b1;
        if (decide_bet_use) begin
          tbl_rsp.rdata[TIME_W-1:0] <= decide_bet;
        end
        if (decide_ge_use) begin
          tbl_rsp.rdata[2*TIME_W-1:TIME_W] <= decide_ge;
        end
      end else if (table_fill_answer) begin
        tbl_rsp.done <= 1'b1;
        if (32'(table_index) < REGULATORS) begin
          tbl_rsp.rdata[TIME_W-1:0] <= fill_value;
        end
        if (32'(table_index) < QUEUES) begin
          tbl_rsp.rdata[2*TIME_W-1:TIME_W] <= fill_value;
        end
      end else if (table_write_step) begin
        tbl_rsp.done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Drain after a time load
  // ===========================================================================

  assign drained = !upstream_busy && !issue_valid && read_op == OP_NONE && sum_op == OP_NONE
                && decide_op == OP_NONE && !written_last.bet_write && !written_last.ge_write;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_issue_in_phase_0 :
  assert property (@(posedge clk) disable iff (!rst_n) issue_op != OP_NONE |-> !phase);

  a_frame_not_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> mode != MODE_FILL);

  a_write_in_phase_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    mode != MODE_FILL && (bet_enable && bet_write || ge_enable && ge_write) |-> phase);

  a_one_table_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {decide_op == OP_TABLE, table_fill_answer, table_write_step}
  ));

  a_answer_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |-> table_busy);

  a_sweep_served :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sweep_gap) <= SWEEP_LIMIT);

  a_eligibility_not_before_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_op == OP_FRAME && frame_passes |-> !time_before(
      eligibility, decide_ge
  ));

  a_damped_not_from_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_op == OP_FRAME && decide_damped && frame_passes
      |-> eligibility == decide_damper_time || eligibility == decide_ge);
`endif

endmodule
