// =============================================================================
// cht_calendar.sv : eligibility calendar of shaper-queue heads
// =============================================================================

module cht_calendar
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic                             clk,
    input logic                             rst_n,
    input time_t                            now,
    input time_t [calendar_groups(CFG)-1:0] lookahead,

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
  // Slot groups of the selector, each in its own module
  localparam int MEMBERS = CALENDAR_MEMBERS;
  localparam int MEMBER_W = $clog2(MEMBERS);
  localparam int GROUPS = calendar_groups(CFG);
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  // Two pops more than the check FIFO, so that the heads in flight leave
  // room for the pop that waits for the queue manager and the next one
  localparam int POP_DEPTH = 6;
  localparam int POP_CNT_W = $clog2(POP_DEPTH + 1);
  localparam int LOOKAHEAD = CFG.lookahead_cycles;
  localparam int RANKS = 8;
  localparam int RANK_W = $clog2(RANKS);

  typedef logic [RANK_W-1:0] rank_t;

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
  // Slot groups
  // ===========================================================================

  logic  [SLOT_W-1:0] update_slot;
  logic  [SLOT_W-1:0] answer_slot;
  logic  [ SLOTS-1:0] update_select;
  logic  [ SLOTS-1:0] answer_select;
  logic  [ SLOTS-1:0] pick_select;
  logic  [ SLOTS-1:0] candidate;
  rank_t [ SLOTS-1:0] slot_rank;
  logic  [ SLOTS-1:0] slot_valid;
  logic  [ SLOTS-1:0] slot_due;
  logic  [ SLOTS-1:0] slot_busy;
  logic  [GROUPS-1:0] check_open_q;

  assign update_slot   = update_q.sq[SLOT_W-1:0];
  assign answer_slot   = answer_q.sq[SLOT_W-1:0];

  assign update_select = update_valid_q ? (SLOTS'(1) << update_slot) : '0;
  assign answer_select = answer_valid_q ? (SLOTS'(1) << answer_slot) : '0;

  // Scan phase, one copy per slot group
  logic [GROUPS-1:0][PHASE_W-1:0] phase_q;

  // Each copy counts by itself, so that no net drives the phase pins of more
  // than one group. The copies are kept because synthesis would merge
  // flip-flops that share their next state.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (phase_q[group] == PHASE_W'(PHASES - 1)) begin
          phase_q[group] <= '0;
        end else begin
          phase_q[group] <= phase_q[group] + 1'b1;
        end
      end
    end
  end

  time_t [GROUPS-1:0] group_read_key;
  logic  [GROUPS-1:0] group_read_passed;
  logic  [GROUPS-1:0] group_read_mark;
  logic  [SLOT_W-1:0] slot_q;

  // The bypass is formed in every group from the group's own look-ahead
  // copy, so that one net drives the rank and due flags of 32 slots only.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic  update_due;
    logic  hold_due;
    rank_t update_rank;
    rank_t hold_rank;

    // Bypass: a key already inside the look-ahead is due at once
    assign update_due = update_q.set && time_reached(lookahead[group], update_q.head.key);
    assign hold_due   = time_reached(lookahead[group], answer_q.next_key);

    cht_calendar_rank #(
        .LOOKAHEAD(LOOKAHEAD),
        .RANKS    (RANKS)
    ) u_update_rank (
        .key  (update_q.head.key),
        .ahead(lookahead[group]),
        .rank (update_rank)
    );

    cht_calendar_rank #(
        .LOOKAHEAD(LOOKAHEAD),
        .RANKS    (RANKS)
    ) u_hold_rank (
        .key  (answer_q.next_key),
        .ahead(lookahead[group]),
        .rank (hold_rank)
    );

    cht_calendar_group #(
        .MEMBERS  (MEMBERS),
        .PHASES   (PHASES),
        .LOOKAHEAD(LOOKAHEAD),
        .RANKS    (RANKS)
    ) u_group (
        .clk          (clk),
        .rst_n        (rst_n),
        .lookahead    (lookahead[group]),
        .phase        (phase_q[group]),
        .update_select(update_select[group*MEMBERS+:MEMBERS]),
        .update_set   (update_q.set),
        .update_due   (update_due),
        .update_check (update_q.head.check),
        .update_key   (update_q.head.key),
        .update_rank  (update_rank),
        .answer_select(answer_select[group*MEMBERS+:MEMBERS]),
        .answer_pass  (answer_q.pass),
        .answer_mark  (answer_q.mark),
        .hold_due     (hold_due),
        .hold_key     (answer_q.next_key),
        .hold_rank    (hold_rank),
        .check_open   (check_open_q[group]),
        .pick_select  (pick_select[group*MEMBERS+:MEMBERS]),
        .candidate    (candidate[group*MEMBERS+:MEMBERS]),
        .rank         (slot_rank[group*MEMBERS+:MEMBERS]),
        .valid        (slot_valid[group*MEMBERS+:MEMBERS]),
        .due          (slot_due[group*MEMBERS+:MEMBERS]),
        .busy         (slot_busy[group*MEMBERS+:MEMBERS]),
        .read_member  (slot_q[MEMBER_W-1:0]),
        .read_key     (group_read_key[group]),
        .read_passed  (group_read_passed[group]),
        .read_mark    (group_read_mark[group])
    );
  end

  // ===========================================================================
  // Selector
  // ===========================================================================

  logic                   select_enable;
  logic                   group_valid;
  logic                   group_valid_next;
  logic                   pick_valid;
  logic  [    SLOT_W-1:0] pick_slot;
  logic                   slot_valid_q;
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

  cht_calendar_selector #(
      .SLOTS(SLOTS),
      .RANKS(RANKS)
  ) u_selector (
      .clk             (clk),
      .rst_n           (rst_n),
      .candidate       (candidate),
      .rank            (slot_rank),
      .enable          (select_enable),
      .group_valid     (group_valid),
      .group_valid_next(group_valid_next),
      .pick_valid      (pick_valid),
      .pick_slot       (pick_slot),
      .pick_select     (pick_select)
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

  // Each group reads its member of the picked slot, and the group of the
  // slot takes the read
  logic [GROUP_W-1:0] slot_group;

  assign slot_group = GROUP_W'(slot_q >> MEMBER_W);

  always_ff @(posedge clk) begin
    slot_q        <= pick_slot;
    read_slot_q   <= slot_q;
    read_key_q    <= group_read_key[slot_group];
    read_passed_q <= group_read_passed[slot_group];
    read_mark_q   <= group_read_mark[slot_group];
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

  // A passed head turns into a drop in the cycle after now reaches its
  // deadline, even while it is offered. The drop is taken from the entry
  // register and not from the compare, because now is an input port and the
  // compare would put a port-to-port path onto pop_valid and pop.
  always_comb begin
    for (int entry = 0; entry < POP_DEPTH; entry++) begin
      pop_expired[entry] = pop_entry_q[entry].head.check &&
          time_reached(now, pop_entry_q[entry].head.deadline);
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
  // Check gate
  // ===========================================================================

  logic                  check_turn_q;
  logic [FIFO_CNT_W-1:0] check_count_next;
  logic [FIFO_CNT_W-1:0] in_flight_next;
  logic                  check_open_next;

  // A held head is picked only when the check FIFO has room for it and for
  // every head ahead of it. Stage 1 and stage 3 of the selector are two
  // cycles apart, so both see held heads in the same turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_turn_q <= 1'b1;
    end else begin
      check_turn_q <= !check_turn_q;
    end
  end

  // The gate is formed one cycle early from the next values of the turn, the
  // check count and the pipeline flags, and every slot group takes its own
  // copy, so that no net drives the held heads of all groups. The copies are
  // kept because synthesis would merge flip-flops that share their next
  // state. Each copy is a block of its own, because the keep attribute of
  // one block for all copies was lost when its flip-flop was split by bit.
  assign check_count_next = check_count + FIFO_CNT_W'(check_push && check_fifo_ready)
                          - FIFO_CNT_W'(check_req_valid && check_req_ready);
  assign in_flight_next = FIFO_CNT_W'(group_valid_next) + FIFO_CNT_W'(pick_valid)
                        + FIFO_CNT_W'(slot_valid_q);
  assign check_open_next = !check_turn_q
                         && (check_count_next + in_flight_next <= FIFO_CNT_W'(FIFO_DEPTH));

  for (genvar group = 0; group < GROUPS; group++) begin : g_check_open
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_open_q[group] <= 1'b1;
      end else begin
        check_open_q[group] <= check_open_next;
      end
    end
  end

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

  if (SLOTS % MEMBERS != 0) begin : g_group_check
    $error("cht_calendar: shaper queues must fill whole groups of 32 slots");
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

  a_phase_copies :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q == {GROUPS{phase_q[0]}});

  // Check gate as it was formed from the current registers
  logic check_room;
  logic check_open;

  assign check_room = (check_count + in_flight <= FIFO_CNT_W'(FIFO_DEPTH));
  assign check_open = check_turn_q && check_room;

  a_check_open_copies :
  assert property (@(posedge clk) disable iff (!rst_n) check_open_q == {GROUPS{check_open}});

  a_pick_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_select & (slot_busy | ~slot_valid | ~slot_due)) == '0);

  a_pop_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid |-> slot_valid[port_pop_slot] && slot_busy[port_pop_slot]);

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

  // The drop follows now one cycle late
  a_pop_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && pop.head.check && !pop.drop |-> !time_reached(
      $past(now), pop.head.deadline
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
