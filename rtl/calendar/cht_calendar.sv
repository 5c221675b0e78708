// =============================================================================
// cht_calendar.sv : eligibility calendar of shaper-queue heads
// =============================================================================

module cht_calendar
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic  clk,
    input logic  rst_n,
    input time_t now,
    input time_t lookahead,

    // Queue manager
    input  logic            update_valid,
    input  cht_cal_update_t update,
    output logic            pop_valid,
    input  logic            pop_ready,
    output cht_cal_pop_t    pop,
    output logic            release_valid,
    input  logic            release_ready,
    output cht_release_t    release_entry,

    // Meter head checks
    output logic                check_req_valid,
    input  logic                check_req_ready,
    output cht_head_check_req_t check_req,
    input  logic                check_rsp_valid,
    input  cht_head_check_rsp_t check_rsp
);

  localparam int SLOTS = shaper_queues(CFG);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LANES = CFG.scan_lanes;
  localparam int PHASES = SLOTS / LANES;
  localparam int PHASE_W = (PHASES > 1) ? $clog2(PHASES) : 1;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  // Two pops more than the check FIFO, so that the heads in flight leave
  // room for the pop that waits for the queue manager and the next one
  localparam int POP_DEPTH = 6;
  localparam int POP_CNT_W = $clog2(POP_DEPTH + 1);
  localparam int LOOKAHEAD = CFG.lookahead_cycles;
  localparam int RANKS = 8;
  localparam int RANK_W = $clog2(RANKS);
  localparam int RANK_SHIFT = $clog2(LOOKAHEAD / RANKS);

  typedef logic [RANK_W-1:0] rank_t;

  localparam int LEAD_W = $clog2(LOOKAHEAD);
  localparam int STEP_W = LEAD_W - RANK_SHIFT;

  // Urgency of a key seen against the look-ahead time. With t the key minus
  // the look-ahead time plus LOOKAHEAD, rank 0 is t <= 0, rank j is
  // (j - 1) * LOOKAHEAD / 8 < t <= j * LOOKAHEAD / 8, and the top rank also
  // takes every later key. LOOKAHEAD is a power of two, so inside the window
  // (t - 1) / 8 is the complement of lead bits LEAD_W - 1 to RANK_SHIFT and
  // needs no second subtraction after the lead.
  function automatic rank_t urgency(time_t key, time_t ahead);
    time_t              lead;
    logic  [STEP_W-1:0] step;
    lead = ahead - key;
    step = ~lead[LEAD_W-1:RANK_SHIFT];
    if (lead[TIME_W-1]) begin
      return rank_t'(RANKS - 1);
    end else if (lead[TIME_W-2:LEAD_W] != '0) begin
      return '0;
    end else if (32'(step) >= RANKS - 1) begin
      return rank_t'(RANKS - 1);
    end else begin
      return rank_t'(step) + 1'b1;
    end
  endfunction

  // Head record without its key, which lives in flip-flops
  typedef struct packed {
    desc_id_t id;
    len_t     length;
    tc_t      traffic_class;
    logic     marked;
    logic     tag_present;
    logic     check;
    meter_t   meter;
    time_t    deadline;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  // ===========================================================================
  // Registered inputs
  // ===========================================================================

  logic                update_valid_q;
  cht_cal_update_t     update_q;
  logic                answer_valid_q;
  cht_head_check_rsp_t answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      answer_valid_q <= 1'b0;
    end else begin
      update_valid_q <= update_valid;
      answer_valid_q <= check_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    update_q <= update;
    answer_q <= check_rsp;
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic  [ SLOTS-1:0] valid_q;
  logic  [ SLOTS-1:0] due_q;
  logic  [ SLOTS-1:0] busy_q;
  logic  [ SLOTS-1:0] passed_q;
  logic  [ SLOTS-1:0] head_mark_q;
  logic  [ SLOTS-1:0] check_q;
  time_t [ SLOTS-1:0] key_q;  // packed to stay in flip-flops
  rank_t [ SLOTS-1:0] rank_q;

  logic  [SLOT_W-1:0] update_slot;
  logic  [SLOT_W-1:0] answer_slot;
  logic  [ SLOTS-1:0] update_select;
  logic  [ SLOTS-1:0] answer_select;
  logic  [ SLOTS-1:0] pass_select;
  logic  [ SLOTS-1:0] hold_select;
  logic  [ SLOTS-1:0] mark_select;
  logic               update_due;
  logic               hold_due;
  logic  [ SLOTS-1:0] scan_set;
  logic  [ SLOTS-1:0] scan_visit;
  rank_t              update_rank;
  rank_t              hold_rank;
  logic  [ SLOTS-1:0] pick_select;
  logic  [ SLOTS-1:0] candidate;
  logic  [ SLOTS-1:0] held;
  logic               check_open;

  assign update_slot = update_q.sq[SLOT_W-1:0];
  assign answer_slot = answer_q.sq[SLOT_W-1:0];

  assign update_select = update_valid_q ? (SLOTS'(1) << update_slot) : '0;
  assign answer_select = answer_valid_q ? (SLOTS'(1) << answer_slot) : '0;
  assign pass_select = answer_q.pass ? answer_select : '0;
  assign hold_select = answer_q.pass ? '0 : answer_select;
  assign mark_select = answer_q.mark ? pass_select : '0;

  // Bypass: a key already inside the look-ahead is due at once
  assign update_due = update_q.set && time_reached(lookahead, update_q.head.key);
  assign update_rank = urgency(update_q.head.key, lookahead);
  assign hold_due = time_reached(lookahead, answer_q.next_key);
  assign hold_rank = urgency(answer_q.next_key, lookahead);

  // Held heads sit out odd cycles and a full check path, so that pops keep
  // every other pick
  assign held = check_q & ~passed_q;
  assign candidate = valid_q & due_q & ~busy_q & ~(check_open ? '0 : held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      due_q       <= '0;
      busy_q      <= '0;
      passed_q    <= '0;
      head_mark_q <= '0;
      check_q     <= '0;
    end else begin
      valid_q <= (valid_q & ~update_select) | (update_q.set ? update_select : '0);
      due_q    <= ((due_q | scan_set) & ~update_select & ~hold_select)
                | (update_due ? update_select : '0) | (hold_due ? hold_select : '0);
      busy_q <= (busy_q | pick_select) & ~update_select & ~answer_select;
      passed_q <= (passed_q & ~update_select) | pass_select;
      head_mark_q <= (head_mark_q & ~update_select) | mark_select;
      check_q <= (check_q & ~update_select) | (update_q.set && update_q.head.check ? update_select : '0);
    end
  end

  // Keys need no reset, a key is read only while its slot is valid
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_key
    always_ff @(posedge clk) begin
      if (update_select[slot] && update_q.set) begin
        key_q[slot] <= update_q.head.key;
      end else if (hold_select[slot]) begin
        key_q[slot] <= answer_q.next_key;
      end
    end
  end

  // ===========================================================================
  // Scanner
  // ===========================================================================

  logic  [PHASE_W-1:0] phase_q;
  logic  [  LANES-1:0] lane_hit;
  rank_t [  LANES-1:0] lane_rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (phase_q == PHASE_W'(PHASES - 1)) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // Lane l covers slots l * PHASES to l * PHASES + PHASES - 1. Each lane
  // selects its key with a mux of constant indices, because an index
  // computed from phase_q would shift the whole key array per lane.
  time_t [LANES-1:0] lane_key;
  logic  [LANES-1:0] lane_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_key[lane]   = key_q[lane*PHASES];
      lane_valid[lane] = valid_q[lane*PHASES];
      for (int phase = 1; phase < PHASES; phase++) begin
        if (phase_q == PHASE_W'(phase)) begin
          lane_key[lane]   = key_q[lane*PHASES+phase];
          lane_valid[lane] = valid_q[lane*PHASES+phase];
        end
      end
      lane_hit[lane]  = lane_valid[lane] && time_reached(lookahead, lane_key[lane]);
      lane_rank[lane] = urgency(lane_key[lane], lookahead);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        scan_set[lane*PHASES+phase]   = lane_hit[lane] && (phase_q == PHASE_W'(phase));
        scan_visit[lane*PHASES+phase] = (phase_q == PHASE_W'(phase));
      end
    end
  end

  // Ranks need no reset either, a rank is read only for a candidate
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_rank
    always_ff @(posedge clk) begin
      if (update_select[slot] && update_q.set) begin
        rank_q[slot] <= update_rank;
      end else if (hold_select[slot]) begin
        rank_q[slot] <= hold_rank;
      end else if (scan_visit[slot]) begin
        rank_q[slot] <= lane_rank[slot/PHASES];
      end
    end
  end

  // ===========================================================================
  // Selector
  // ===========================================================================

  logic                   select_enable;
  logic                   check_turn_q;
  logic                   check_room;
  logic                   group_valid;
  logic                   pick_valid;
  logic  [    SLOT_W-1:0] pick_slot;
  logic                   slot_valid_q;
  logic  [    SLOT_W-1:0] slot_q;
  logic                   read_valid_q;
  logic  [    SLOT_W-1:0] read_slot_q;
  time_t                  read_key_q;
  logic                   read_passed_q;
  logic                   read_mark_q;

  logic  [ POP_CNT_W-1:0] pop_count;
  logic  [FIFO_CNT_W-1:0] check_count;
  logic  [FIFO_CNT_W-1:0] in_flight;

  // Pick only when the pop buffer can take every head already in the
  // pipeline, since a held head past its deadline is popped too
  assign in_flight = FIFO_CNT_W'(group_valid) + FIFO_CNT_W'(slot_valid_q)
                   + FIFO_CNT_W'(read_valid_q);
  assign select_enable = ((POP_CNT_W + 1)'(pop_count) + (POP_CNT_W + 1)'(in_flight)
                        < (POP_CNT_W + 1)'(POP_DEPTH));

  // A held head is picked only when the check FIFO has room for it and for
  // every head ahead of it. Stage 1 and stage 3 of the selector are two
  // cycles apart, so both see held heads in the same turn.
  assign check_room = (check_count + in_flight <= FIFO_CNT_W'(FIFO_DEPTH));
  assign check_open = check_turn_q && check_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_turn_q <= 1'b1;
    end else begin
      check_turn_q <= !check_turn_q;
    end
  end

  cht_calendar_selector #(
      .SLOTS(SLOTS),
      .RANKS(RANKS)
  ) u_selector (
      .clk        (clk),
      .rst_n      (rst_n),
      .candidate  (candidate),
      .rank       (rank_q),
      .enable     (select_enable),
      .group_valid(group_valid),
      .pick_valid (pick_valid),
      .pick_slot  (pick_slot),
      .pick_select(pick_select)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= pick_valid;
      read_valid_q <= slot_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    slot_q        <= pick_slot;
    read_slot_q   <= slot_q;
    read_key_q    <= key_q[slot_q];
    read_passed_q <= passed_q[slot_q];
    read_mark_q   <= head_mark_q[slot_q];
  end

  // ===========================================================================
  // Head records
  // ===========================================================================

  record_t update_record;
  record_t read_record;

  assign update_record = '{
          id: update_q.head.id,
          length: update_q.head.length,
          traffic_class: update_q.head.traffic_class,
          marked: update_q.head.marked,
          tag_present: update_q.head.tag_present,
          check: update_q.head.check,
          meter: update_q.head.meter,
          deadline: update_q.head.deadline
      };

  cht_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk          (clk),
      .read_enable  (slot_valid_q),
      .read_address (slot_q),
      .rdata        (read_record),
      .write_enable (update_valid_q && update_q.set),
      .write_address(update_slot),
      .wdata        (update_record)
  );

  // ===========================================================================
  // Routing to pop or head check
  // ===========================================================================

  cht_head_t           read_head;
  logic                check_route;
  logic                late;
  logic                key_late;
  logic                key_behind;
  logic                expired;
  time_t               check_time;
  logic                pop_push;
  logic                check_push;
  cht_cal_pop_t        pop_push_data;
  cht_head_check_req_t check_push_data;
  logic                pop_fifo_ready;
  logic                check_fifo_ready;

  assign read_head = '{
          id: read_record.id,
          key: read_key_q,
          length: read_record.length,
          traffic_class: read_record.traffic_class,
          marked: read_record.marked || read_mark_q,
          tag_present: read_record.tag_present,
          check: read_record.check,
          meter: read_record.meter,
          deadline: read_record.deadline
      };

  // Deadline and check-time compares run side by side, none after another
  assign check_route = read_head.check && !read_passed_q;
  assign late = time_reached(now, read_head.deadline);
  assign key_late = time_reached(read_key_q, read_head.deadline);
  assign key_behind = time_before(read_key_q, now);
  assign expired = read_head.check && (late || key_late);
  assign check_time = key_behind ? now : read_key_q;
  assign pop_push = read_valid_q && !(check_route && !expired);
  assign check_push = read_valid_q && check_route && !expired;

  assign pop_push_data = '{sq: sq_t'(read_slot_q), drop: expired, head: read_head};

  assign check_push_data = '{
          sq: sq_t'(read_slot_q),
          meter: read_head.meter,
          length: read_head.length,
          key: check_time
      };

  // ===========================================================================
  // Pop buffer
  // ===========================================================================

  // Picks come in round-robin order, not key order. The buffer offers its
  // earliest key first so that a burst of heads due together reaches the
  // age-ordered staging set in key order.
  cht_cal_pop_t                 pop_entry_q         [POP_DEPTH];
  logic         [POP_DEPTH-1:0] pop_full_q;
  logic         [POP_DEPTH-1:0] pop_free_first;
  logic         [POP_DEPTH-1:0] pop_earliest;
  logic         [POP_DEPTH-1:0] pop_choice;
  logic         [POP_DEPTH-1:0] pop_locked_select_q;
  logic                         pop_locked_q;
  logic                         pop_head_valid;
  logic                         pop_head_ready;
  cht_cal_pop_t                 pop_head;
  logic         [POP_DEPTH-1:0] pop_expired;
  logic                         staging_room;

  assign pop_fifo_ready = (pop_full_q != '1);

  always_comb begin
    logic lower_free;
    lower_free = 1'b0;
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      pop_free_first[entry] = !pop_full_q[entry] && !lower_free;
      lower_free = lower_free || !pop_full_q[entry];
    end
  end

  always_comb begin
    pop_count = '0;
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      pop_count = pop_count + POP_CNT_W'(pop_full_q[entry]);
    end
  end

  // Pairwise key order and age of the waiting pops, set when the younger one
  // is pushed, and a reached flag per pop. Keeping them in flip-flops leaves
  // the key compares out of the pop path, which already holds the staging
  // compare.
  logic [POP_DEPTH-1:0][POP_DEPTH-1:0] pop_before_q;
  logic [POP_DEPTH-1:0][POP_DEPTH-1:0] pop_older_q;
  logic [POP_DEPTH-1:0]                pop_reached_q;
  logic [POP_DEPTH-1:0]                push_before;

  always_comb begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      push_before[entry] = time_before(pop_push_data.head.key, pop_entry_q[entry].head.key);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      if (pop_push && pop_free_first[entry]) begin
        pop_reached_q[entry] <= time_reached(now, pop_push_data.head.key);
        for (int other = 0; other < POP_DEPTH; other++) begin
          pop_before_q[entry][other] <= push_before[other];
          pop_before_q[other][entry] <= !push_before[other];
          pop_older_q[entry][other]  <= 1'b0;
          pop_older_q[other][entry]  <= 1'b1;
        end
      end else if (time_reached(now, pop_entry_q[entry].head.key)) begin
        pop_reached_q[entry] <= 1'b1;
      end
    end
  end

  // Reached pops go first, oldest first, so that a burst of equal keys keeps
  // pick order and its mix of slots. The rest go by key, oldest first on a tie.
  always_comb begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      logic [POP_DEPTH-1:0] ahead;
      for (int other = 0; other < POP_DEPTH; other++) begin
        if (other == entry || !pop_full_q[other]) begin
          ahead[other] = 1'b0;
        end else if (pop_reached_q[other] && pop_reached_q[entry]) begin
          ahead[other] = pop_older_q[other][entry];
        end else if (pop_reached_q[other] || pop_reached_q[entry]) begin
          ahead[other] = pop_reached_q[other];
        end else begin
          ahead[other] = pop_before_q[other][entry];
        end
      end
      pop_earliest[entry] = pop_full_q[entry] && (ahead == '0);
    end
  end

  // A passed head turns into a drop once now reaches its deadline, even
  // while it is offered. The compares sit before the entry mux, so the pop
  // port sees one compare and not a compare behind the mux.
  always_comb begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      pop_expired[entry] = pop_entry_q[entry].drop || (pop_entry_q[entry].head.check
                         && time_reached(now, pop_entry_q[entry].head.deadline));
    end
  end

  // An offered pop stays offered until it is taken
  assign pop_choice = pop_locked_q ? pop_locked_select_q : pop_earliest;
  assign pop_head_valid = (pop_full_q != '0);

  always_comb begin
    pop_head = pop_entry_q[0];
    for (int entry = 1; entry < POP_DEPTH; entry++) begin
      if (pop_choice[entry]) begin
        pop_head = pop_entry_q[entry];
      end
    end
    pop_head.drop = (pop_choice & pop_expired) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_full_q          <= '0;
      pop_locked_q        <= 1'b0;
      pop_locked_select_q <= '0;
    end else begin
      pop_full_q <= (pop_full_q & ~(pop_head_ready ? pop_choice : '0))
                  | (pop_push ? pop_free_first : '0);
      pop_locked_q <= pop_valid && !pop_ready;
      pop_locked_select_q <= pop_choice;
    end
  end

  // Entries need no reset, one is read only while its full flag is set. A
  // deadline drop is kept once seen, so that a time load that moves now back
  // cannot take it from an offered pop.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      if (pop_push && pop_free_first[entry]) begin
        pop_entry_q[entry] <= pop_push_data;
      end else if (pop_expired[entry]) begin
        pop_entry_q[entry].drop <= 1'b1;
      end
    end
  end

  // Staging only grows through accepted pops, so a presented pop stays valid
  assign pop_valid      = pop_head_valid && (pop_head.drop || staging_room);
  assign pop_head_ready = pop_ready && (pop_head.drop || staging_room);
  assign pop            = pop_head;

  // ===========================================================================
  // Check FIFO
  // ===========================================================================

  cht_fifo #(
      .DEPTH (FIFO_DEPTH),
      .data_t(cht_head_check_req_t)
  ) u_check_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_push),
      .in_ready (check_fifo_ready),
      .in_data  (check_push_data),
      .out_valid(check_req_valid),
      .out_ready(check_req_ready),
      .out_data (check_req),
      .count    (check_count)
  );

  // ===========================================================================
  // Staging and release
  // ===========================================================================

  logic                                               stage_write;
  logic                                               stage_insert;
  cht_release_t                                       stage_entry;
  logic         [$clog2(CFG.staging_entries + 1)-1:0] stage_count;

  assign stage_write  = pop_head_valid && pop_ready;
  assign stage_insert = pop_valid && pop_ready && !pop.drop;
  assign stage_entry  = '{sq: pop.sq, head: pop.head};

  cht_calendar_staging #(
      .ENTRIES(CFG.staging_entries)
  ) u_staging (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .insert_write (stage_write),
      .insert_valid (stage_insert),
      .insert_entry (stage_entry),
      .room         (staging_room),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_entry(release_entry),
      .count        (stage_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if ((LOOKAHEAD & (LOOKAHEAD - 1)) != 0 || LOOKAHEAD < RANKS) begin : g_lookahead_check
    $error("cht_calendar: lookahead_cycles must be a power of two of at least 8");
  end

`ifndef SYNTHESIS
  // Queue manager's and meter's view of each slot
  logic [ SLOTS-1:0] occupied_q;
  logic [ SLOTS-1:0] pop_pending_q;
  logic [ SLOTS-1:0] check_pending_q;

  logic [SLOT_W-1:0] port_update_slot;
  logic [SLOT_W-1:0] port_pop_slot;
  logic [SLOT_W-1:0] port_check_slot;
  logic [SLOT_W-1:0] port_answer_slot;
  logic              pop_taken;
  logic              check_taken;

  assign port_update_slot = update.sq[SLOT_W-1:0];
  assign port_pop_slot    = pop.sq[SLOT_W-1:0];
  assign port_check_slot  = check_req.sq[SLOT_W-1:0];
  assign port_answer_slot = check_rsp.sq[SLOT_W-1:0];
  assign pop_taken        = pop_valid && pop_ready;
  assign check_taken      = check_req_valid && check_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q      <= '0;
      pop_pending_q   <= '0;
      check_pending_q <= '0;
    end else begin
      if (update_valid) begin
        occupied_q[port_update_slot]    <= update.set;
        pop_pending_q[port_update_slot] <= 1'b0;
      end
      if (pop_taken) begin
        pop_pending_q[port_pop_slot] <= 1'b1;
      end
      if (check_taken) begin
        check_pending_q[port_check_slot] <= 1'b1;
      end
      if (check_rsp_valid) begin
        check_pending_q[port_answer_slot] <= 1'b0;
      end
    end
  end

  a_update_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> 32'(update.sq) < SLOTS);

  a_answer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_rsp_valid |-> 32'(check_rsp.sq) < SLOTS);

  a_update_answers_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && occupied_q[port_update_slot] |-> pop_pending_q[port_update_slot]);

  a_pop_of_waiting_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_taken |-> occupied_q[port_pop_slot] && !pop_pending_q[port_pop_slot]
                  && !check_pending_q[port_pop_slot]);

  a_check_of_waiting_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_taken |-> occupied_q[port_check_slot] && !pop_pending_q[port_check_slot]
                    && !check_pending_q[port_check_slot]);

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_rsp_valid |-> check_pending_q[port_answer_slot]);

  a_update_not_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid_q && answer_valid_q |-> update_slot != answer_slot);

  a_pick_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_select & (busy_q | ~valid_q | ~due_q)) == '0);

  a_pop_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid |-> valid_q[port_pop_slot] && busy_q[port_pop_slot]);

  a_pop_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) pop_push |-> pop_fifo_ready);

  a_pop_choice_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) pop_head_valid |-> $onehot(
      pop_choice & pop_full_q
  ));

  a_check_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_push |-> check_fifo_ready);

  a_staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_count) <= CFG.staging_entries);

  a_release_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> time_reached(
      now, release_entry.head.key
  ));

  // Drop may rise on an offered pop, nothing else may change
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready |=> pop_valid && $stable(
      pop.sq
  ) && $stable(
      pop.head
  ) && (pop.drop || !$past(
      pop.drop
  )));

  a_pop_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && pop.head.check && !pop.drop |-> !time_reached(
      now, pop.head.deadline
  ));

  a_pop_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop.drop |-> pop.head.check);

  a_check_dated :
  assert property (@(posedge clk) disable iff (!rst_n) check_push |-> !time_before(
      check_push_data.key, now
  ) && !time_reached(
      check_push_data.key, read_head.deadline
  ) && !time_before(
      check_push_data.key, read_key_q
  ));

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_ready |=> release_valid && $stable(
      release_entry
  ));

  a_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_req_valid && !check_req_ready |=> check_req_valid && $stable(
      check_req
  ));
`endif

endmodule
