// =============================================================================
// cht_cover_units.sv : cover points of the descriptor pipeline units
// =============================================================================

// =============================================================================
// Stream filter
// =============================================================================

module cht_cover_filter_units (
    input logic       clk,
    input logic       rst_n,
    input logic       discard_fire,
    input logic [3:0] reason
);

  always_ff @(posedge clk) begin
    if (rst_n && discard_fire) begin
      c_filter_drop_malformed : cover (reason == 4'd1);
      c_filter_drop_stream : cover (reason == 4'd2);
      c_filter_drop_priority : cover (reason == 4'd3);
      c_filter_drop_oversize : cover (reason == 4'd4);
      c_filter_drop_class_map : cover (reason == 4'd5);
    end
  end

endmodule

bind cht_stream_filter cht_cover_filter_units u_cover_units (
    .clk         (clk),
    .rst_n       (rst_n),
    .discard_fire(discard_valid && discard_ready),
    .reason      (discard.reason)
);

// =============================================================================
// Meter engine
// =============================================================================

module cht_cover_meter_units (
    input logic       clk,
    input logic       rst_n,
    input logic       discard_fire,
    input logic [3:0] reason,
    input logic       check_answer,
    input logic       check_pass,
    input logic       check_mark,
    input logic       sweep_steals
);

  always_ff @(posedge clk) begin
    if (rst_n && discard_fire) begin
      c_meter_drop_meter : cover (reason == 4'd6);
    end
    if (rst_n && check_answer) begin
      c_meter_head_answer_hold : cover (!check_pass);
      c_meter_head_answer_mark : cover (check_pass && check_mark);
    end

    // Sweeper wins the issue cycle
    if (rst_n) begin
      c_meter_sweep_steals_slot : cover (sweep_steals);
    end
  end

endmodule

// Samples the sweeper grant inside the unit, because no port shows an issue
// cycle taken from a waiting enqueue check.
bind cht_meter cht_cover_meter_units u_cover_units (
    .clk         (clk),
    .rst_n       (rst_n),
    .discard_fire(discard_valid && discard_ready),
    .reason      (discard.reason),
    .check_answer(check_rsp_valid),
    .check_pass  (check_rsp.pass),
    .check_mark  (check_rsp.mark),
    .sweep_steals(init_done && sweep_urgent && enqueue_here)
);

module cht_cover_meter_checks (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   evaluate,
    input logic                                   check,
    input logic                                   sweep,
    input logic                                   restart,
    input logic                                   first_use,
    input logic                                   epoch_changed,
    input logic                                   lag_negative,
    input logic                                   lag_zero,
    input logic                                   lag_small,
    input logic                                   lag_wraps,
    input logic                                   sweep_moves,
    input logic                                   result,
    input logic                                   result_check,
    input logic                                   head,
    input logic                                   frames,
    input logic                             [1:0] verdict,
    input cht_meter_pkg::cht_meter_window_t [3:0] windows_read,
    input logic                             [3:0] index,
    input logic                                   sum_wraps
);

  logic                                   time_load;
  logic                                   pass;
  logic                                   mark;
  logic                                   drop;
  cht_meter_pkg::cht_meter_window_t [3:0] windows;
  cht_meter_pkg::cht_meter_window_t [3:0] windows_delay[4];

  // The window part is read in stage 5 and not carried, and the pipeline
  // never stalls, so it is delayed here to the verdict of stage 9
  always_ff @(posedge clk) begin
    windows_delay[0] <= windows_read;
    for (int d = 1; d < 4; d++) windows_delay[d] <= windows_delay[d-1];
  end
  assign windows = windows_delay[3];

  assign time_load = !first_use && epoch_changed;
  assign pass      = verdict == 2'd0;
  assign mark      = verdict == 2'd1;
  assign drop      = verdict[1];

  always_ff @(posedge clk) begin
    // Lag of a check
    if (rst_n && evaluate && check) begin
      c_meter_lag_zero : cover (!restart && lag_zero);
      c_meter_lag_within_ring : cover (!restart && !lag_negative && !lag_zero && lag_small);
      c_meter_lag_negative : cover (!restart && lag_negative);
      c_meter_lag_granule_wrap : cover (!restart && !lag_negative && !lag_zero && lag_wraps);

      // Restarts
      c_meter_restart_first_use : cover (first_use);
      c_meter_restart_granule_change : cover (restart && !first_use && !time_load);
      c_meter_restart_time_load : cover (!first_use && time_load);
    end

    // Sweeper visits that rewrite G
    if (rst_n && evaluate && sweep) begin
      c_meter_sweep_moves_lag : cover (sweep_moves && !restart);
      c_meter_sweep_moves_restart : cover (restart && !first_use);
    end

    // Verdicts by kind and unit of the sums
    if (rst_n && result && result_check && !head) begin
      c_meter_enqueue_pass_bytes : cover (!frames && pass);
      c_meter_enqueue_mark_bytes : cover (!frames && mark);
      c_meter_enqueue_drop_bytes : cover (!frames && drop);
      c_meter_enqueue_pass_frames : cover (frames && pass);
      c_meter_enqueue_mark_frames : cover (frames && mark);
      c_meter_enqueue_drop_frames : cover (frames && drop);
    end
    if (rst_n && result && result_check && head) begin
      c_meter_head_pass_bytes : cover (!frames && pass);
      c_meter_head_mark_bytes : cover (!frames && mark);
      c_meter_head_hold_bytes : cover (!frames && drop);
      c_meter_head_pass_frames : cover (frames && pass);
      c_meter_head_mark_frames : cover (frames && mark);
      c_meter_head_hold_frames : cover (frames && drop);
    end

    // Admit table programs over threshold
    if (rst_n && result && result_check) begin : program_over
      logic [3:0] enable;
      logic [3:0] jumping;
      logic [3:0] near_zero;
      for (int w = 0; w < 4; w++) begin
        enable[w]    = windows[w].enable;
        jumping[w]   = windows[w].jumping;
        near_zero[w] = windows[w].near_offset == '0;
      end
      c_meter_leaky_bucket_over : cover (
          $countones(enable) == 1 && ((enable & ~jumping & near_zero & index) != '0));
      c_meter_jumping_window_over : cover (
          $countones(enable) == 1 && ((enable & jumping & index) != '0));
      c_meter_multi_window_over : cover ($countones(enable) > 1 && ((enable & index) != '0));
      c_meter_multi_window_both_over : cover (
          $countones(enable) > 1 && $countones(enable & index) > 1);

      // Running sum passing 2^44
      c_meter_sum_wrap : cover (!drop && sum_wraps);
    end
  end

endmodule

// Lag, restart, sum unit and window program are internal to the check
// pipeline, so they are sampled there. The lag is taken where the evaluation
// granule is chosen, the rest where the verdict leaves.
bind cht_meter_datapath cht_cover_meter_checks u_cover_units (
    .clk          (clk),
    .rst_n        (rst_n),
    .evaluate     (valid[4]),
    .check        (stage[4].is_check),
    .sweep        (stage[4].op.kind == cht_meter_pkg::KIND_SWEEP),
    .restart      (k_changed),
    .first_use    (stage[4].last_k == cht_meter_pkg::K_EMPTY),
    .epoch_changed(stage[4].last_epoch != stage[4].op.epoch),
    .lag_negative (lag_negative),
    .lag_zero     (lag_zero),
    .lag_small    (lag_small),
    .lag_wraps    ((stage[4].granule & field_mask) < stage[4].last_granule),
    .sweep_moves  (sweep_moves),
    .result       (valid[9]),
    .result_check (stage[9].is_check),
    .head         (stage[9].op.kind == cht_meter_pkg::KIND_HEAD),
    .frames       (stage[9].general.frames),
    .verdict      (stage[9].verdict),
    .windows_read (window),
    .index        (stage[9].index),
    .sum_wraps    (stage[9].sum_plus < stage[9].sum_in)
);

// =============================================================================
// Regulator stage
// =============================================================================

module cht_cover_regulator_units (
    input logic       clk,
    input logic       rst_n,
    input logic       discard_fire,
    input logic [3:0] reason,
    input logic       out_fire,
    input logic       shaped,
    input logic       at_arrival
);

  always_ff @(posedge clk) begin
    if (rst_n && discard_fire) begin
      c_regulator_drop_nonconforming : cover (reason == 4'd7);
      c_regulator_drop_residence : cover (reason == 4'd8);
    end
    if (rst_n && out_fire && shaped) begin
      c_regulator_eligible_at_arrival : cover (at_arrival);
      c_regulator_eligible_later : cover (!at_arrival);
    end
  end

endmodule

bind cht_regulator cht_cover_regulator_units u_cover_units (
    .clk         (clk),
    .rst_n       (rst_n),
    .discard_fire(discard_valid && discard_ready),
    .reason      (discard.reason),
    .out_fire    (out_valid && out_ready),
    .shaped      (out.shaped),
    .at_arrival  (out.eligibility == out.desc.proc_time)
);

module cht_cover_regulator_state (
    input logic clk,
    input logic rst_n,
    input logic frame,
    input logic sweep,
    input logic passes,
    input logic regulated,
    input logic damped,
    input logic damper_wait,
    input logic by_bucket,
    input logic by_group,
    input logic group_ties_damper,
    input logic bet_expired,
    input logic ge_expired,
    input logic bet_refill
);

  always_ff @(posedge clk) begin
    if (rst_n && frame && passes) begin
      c_regulator_eligible_by_bucket : cover (by_bucket);
      c_regulator_eligible_by_group : cover (by_group && !group_ties_damper);
      c_regulator_eligible_by_damper : cover (damped && damper_wait && !by_bucket && !by_group);
      c_regulator_damped_regulated_passes : cover (damped && regulated);
      c_regulator_bucket_full : cover (regulated && bet_refill);
    end
    if (rst_n && sweep) begin
      c_regulator_sweep_rewrites_bucket : cover (bet_expired);
      c_regulator_sweep_rewrites_group : cover (ge_expired);
    end
  end

endmodule

// Samples the state block, because only it knows which term set the
// eligibility time and which stored times the sweep rewrote.
bind cht_regulator_state cht_cover_regulator_state u_cover_units (
    .clk              (clk),
    .rst_n            (rst_n),
    .frame            (decide_op == OP_FRAME),
    .sweep            (decide_op == OP_SWEEP),
    .passes           (frame_passes),
    .regulated        (decide_regulated),
    .damped           (decide_damped),
    .damper_wait      (decide_offset != '0),
    .by_bucket        (pick_set),
    .by_group         (pick_ge),
    .group_ties_damper(ge_offset == damper_offset),
    .bet_expired      (bet_expired),
    .ge_expired       (ge_expired),
    .bet_refill       (!below_bft)
);

module cht_cover_damper (
    input logic clk,
    input logic rst_n,
    input logic lookup,
    input logic tag_saturates,
    input logic age_saturates,
    input logic late
);

  // Lookup to result pipeline
  logic [5:1] lookup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= {lookup_q[4:1], lookup};
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && lookup_q[5]) begin
      c_damper_late : cover (late);
      c_damper_in_time : cover (!late);
    end
    if (rst_n && lookup_q[3]) begin
      c_damper_tag_saturated : cover (tag_saturates);
    end
    if (rst_n && lookup_q[4]) begin
      c_damper_age_saturated : cover (age_saturates);
    end
  end

endmodule

// Samples the saturating sums inside the damper, which reach no port.
bind cht_damper cht_cover_damper u_cover_units (
    .clk          (clk),
    .rst_n        (rst_n),
    .lookup       (lookup_valid),
    .tag_saturates(tag_sum[$bits(tag_sum)-1]),
    .age_saturates(age_sum[$bits(age_sum)-1]),
    .late         (late)
);

// =============================================================================
// Calendar
// =============================================================================

module cht_cover_calendar_units #(
    parameter int SLOTS   = 1024,
    parameter int STAGING = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                 31:0] now,
    input logic [                 31:0] lookahead,
    input logic                         update_set,
    input logic [                 31:0] update_key,
    input logic                         pop_fire,
    input logic                         pop_drop,
    input logic                         release_fire,
    input logic [                 31:0] release_sq,
    input logic [                 31:0] release_key,
    input logic                         check_dated_now,
    input logic                         expired_key_before,
    input logic [$clog2(STAGING+1)-1:0] stage_count,
    input logic                         pop_waiting,
    input logic [            SLOTS-1:0] candidates
);

  logic [31:0] last_key;
  logic [31:0] last_sq;
  logic        released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else if (release_fire) begin
      released <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (release_fire) begin
      last_key <= release_key;
      last_sq  <= release_sq;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && update_set) begin
      c_calendar_update_due_at_once : cover (
          $signed(lookahead - update_key) >= 0 && $signed(now - update_key) < 0);
      c_calendar_update_key_reached : cover ($signed(now - update_key) >= 0);
    end
    if (rst_n) begin
      c_calendar_many_due : cover ($countones(candidates) >= 16);
      c_calendar_staging_full : cover (32'(stage_count) == STAGING && pop_waiting);
      c_calendar_check_dated_now : cover (check_dated_now);
      c_calendar_expired_key_before : cover (expired_key_before);
    end
    if (rst_n && release_fire && released) begin
      c_calendar_coincident_release : cover (release_key == last_key && release_sq != last_sq);
      c_calendar_release_key_wrap : cover (last_key[31] && !release_key[31]);
    end
    if (rst_n && pop_fire) begin
      c_calendar_pop_expired : cover (pop_drop);
    end
  end

endmodule

// Staging fill, due candidates and the deadline test of the routing stage
// are internal, so those points sample the unit's own signals.
bind cht_calendar cht_cover_calendar_units #(
    .SLOTS  (SLOTS),
    .STAGING(CFG.staging_entries)
) u_cover_units (
    .clk                (clk),
    .rst_n              (rst_n),
    .now                (now),
    .lookahead          (lookahead[0]),
    .update_set         (update_valid && update.set),
    .update_key         (update.head.key),
    .pop_fire           (pop_valid && pop_ready),
    .pop_drop           (pop.drop),
    .release_fire       (release_valid && release_ready),
    .release_sq         (32'(release_entry.sq)),
    .release_key        (release_entry.head.key),
    .check_dated_now    (check_push && key_behind),
    .expired_key_before (read_valid_q && check_route && late && !key_late),
    .stage_count        (stage_count),
    .pop_waiting        (pop_head_valid),
    .candidates         (slot_valid & slot_due & ~slot_busy)
);

// =============================================================================
// Queue manager
// =============================================================================

module cht_cover_qm_units (
    input logic       clk,
    input logic       rst_n,
    input logic       discard_fire,
    input logic [3:0] reason
);

  always_ff @(posedge clk) begin
    if (rst_n && discard_fire) begin
      c_qm_drop_share : cover (reason == 4'd9);
      c_qm_drop_buffer : cover (reason == 4'd10);
      c_qm_drop_head_expiry : cover (reason == 4'd11);
    end
  end

endmodule

bind cht_qm cht_cover_qm_units u_cover_units (
    .clk         (clk),
    .rst_n       (rst_n),
    .discard_fire(discard_valid && discard_ready),
    .reason      (discard.reason)
);

module cht_cover_admission (
    input logic       clk,
    input logic       rst_n,
    input logic       decision,
    input logic       admit,
    input logic [1:0] pool,
    input logic [3:0] reason,
    input logic       marked,
    input logic       rule_admits,
    input logic       free_available
);

  always_ff @(posedge clk) begin
    if (rst_n && decision) begin
      c_admit_class_reserve : cover (admit && pool == 2'd0);
      c_admit_port_reserve : cover (admit && pool == 2'd1);
      c_admit_shared : cover (admit && pool == 2'd2 && !marked);
      c_admit_marked_shared : cover (admit && marked);
      c_refuse_marked : cover (!admit && marked && reason == 4'd10);
      c_refuse_share : cover (!admit && reason == 4'd9);
      c_refuse_buffer : cover (!admit && !marked && reason == 4'd10);
      c_refuse_free_list_empty : cover (rule_admits && !free_available && reason == 4'd10);
    end
  end

endmodule

// Samples the admission block, because the pool of a decision reaches no
// port of the queue manager.
bind cht_qm_admit cht_cover_admission u_cover_units (
    .clk           (clk),
    .rst_n         (rst_n),
    .decision      (decision_valid),
    .admit         (decision_admit),
    .pool          (decision_pool),
    .reason        (decision_reason),
    .marked        (decision_enq.marked),
    .rule_admits   (!stage2_share_fail && (stage2_class_ok || stage2_port_ok || shared_ok)),
    .free_available(free_available)
);

// =============================================================================
// Top level
// =============================================================================

module cht_cover_top_discards (
    input logic       clk,
    input logic       rst_n,
    input logic       discard_fire,
    input logic [3:0] reason
);

  // Named by build, because the data of both builds are merged by name and
  // each reason must be seen in each build.
  always_ff @(posedge clk) begin
    if (rst_n && discard_fire) begin
`ifdef CHT_BUILD_SMALL
      c_top_drop_malformed_small : cover (reason == 4'd1);
      c_top_drop_stream_small : cover (reason == 4'd2);
      c_top_drop_priority_small : cover (reason == 4'd3);
      c_top_drop_oversize_small : cover (reason == 4'd4);
      c_top_drop_class_map_small : cover (reason == 4'd5);
      c_top_drop_meter_small : cover (reason == 4'd6);
      c_top_drop_nonconforming_small : cover (reason == 4'd7);
      c_top_drop_residence_small : cover (reason == 4'd8);
      c_top_drop_share_small : cover (reason == 4'd9);
      c_top_drop_buffer_small : cover (reason == 4'd10);
      c_top_drop_head_expiry_small : cover (reason == 4'd11);
`else
      c_top_drop_malformed_large : cover (reason == 4'd1);
      c_top_drop_stream_large : cover (reason == 4'd2);
      c_top_drop_priority_large : cover (reason == 4'd3);
      c_top_drop_oversize_large : cover (reason == 4'd4);
      c_top_drop_class_map_large : cover (reason == 4'd5);
      c_top_drop_meter_large : cover (reason == 4'd6);
      c_top_drop_nonconforming_large : cover (reason == 4'd7);
      c_top_drop_residence_large : cover (reason == 4'd8);
      c_top_drop_share_large : cover (reason == 4'd9);
      c_top_drop_buffer_large : cover (reason == 4'd10);
      c_top_drop_head_expiry_large : cover (reason == 4'd11);
`endif
    end
  end

endmodule

bind cht_tm cht_cover_top_discards u_cover_units (
    .clk         (clk),
    .rst_n       (rst_n),
    .discard_fire(discard_valid && discard_ready),
    .reason      (discard.reason)
);
