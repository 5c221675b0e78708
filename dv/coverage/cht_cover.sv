// =============================================================================
// cht_cover.sv : test plan cover points, bound into the RTL
// =============================================================================

// =============================================================================
// Calendar
// =============================================================================

module cht_cover_calendar #(
    parameter int SLOTS  = 1024,
    parameter int TIME_W = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [       TIME_W-1:0] now,
    input logic [        SLOTS-1:0] valid,
    input logic [        SLOTS-1:0] update_select,
    input logic [        SLOTS-1:0] hold_select,
    input logic                     read_valid,
    input logic [$clog2(SLOTS)-1:0] read_slot,
    input logic                     check_route,
    input logic                     expired
);

  logic [TIME_W-1:0] now_q = '0;
  logic [ SLOTS-1:0] held_q = '0;
  logic              time_wrapped;

  always_ff @(posedge clk) begin
    now_q  <= now;
    held_q <= rst_n ? ((held_q | hold_select) & ~update_select) : '0;
  end

  // A wrap is a step forward that clears the top bit, not a time load
  assign time_wrapped = now_q[TIME_W-1] && !now[TIME_W-1] && (TIME_W'(now - now_q) < TIME_W'(1024));

  always_ff @(posedge clk) begin
    if (rst_n && time_wrapped) begin
      c_time_wrap_waiting : cover (|valid);
    end
    if (rst_n && read_valid && check_route && held_q[read_slot]) begin
      c_held_head_rechecked : cover (!expired);
      c_held_head_expired : cover (expired);
    end
  end

endmodule

bind cht_calendar cht_cover_calendar #(
    .SLOTS (SLOTS),
    .TIME_W($bits(now))
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .now          (now),
    .valid        (slot_valid),
    .update_select(update_select),
    .hold_select  (answer_q.pass ? '0 : answer_select),
    .read_valid   (read_valid_q),
    .read_slot    (read_slot_q),
    .check_route  (check_route),
    .expired      (expired)
);

// =============================================================================
// Meter
// =============================================================================

module cht_cover_meter (
    input logic clk,
    input logic rst_n,
    input logic check,
    input logic lag_past_ring
);

  always_ff @(posedge clk) begin
    if (rst_n && check) begin
      c_meter_lag_past_ring : cover (lag_past_ring);
    end
  end

endmodule

// A check that finds its ring behind by 32 granules or more
bind cht_meter_datapath cht_cover_meter u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .check        (valid[4] && stage[4].is_check),
    .lag_past_ring(!k_changed && !lag_negative && !lag_zero && !lag_small)
);

// =============================================================================
// Queue manager
// =============================================================================

module cht_cover_shaper (
    input logic clk,
    input logic rst_n,
    input logic meet_tail,
    input logic meet_link
);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_meet_one_element : cover (meet_tail);
      c_meet_link_forward : cover (meet_link);
    end
  end

endmodule

// The pop finds its head as the tail it read, but an enqueue to the same
// queue moved the tail or writes the head's link entry in the same cycle
bind cht_qm_shaper cht_cover_shaper u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .meet_tail(pop1_valid && enqueue2_valid && (enqueue2_sq == sq_index_t'(pop1.sq))
               && (tail_rdata == pop1.head.id)),
    .meet_link(pop1_valid && enqueue2_link
               && (enqueue2_link_address == link_address_t'(pop1.head.id)))
);

module cht_cover_admit (
    input logic clk,
    input logic rst_n,
    input logic decision,
    input logic admit,
    input logic share_fail,
    input logic minimum,
    input logic shared_empty
);

  always_ff @(posedge clk) begin
    if (rst_n && decision && shared_empty) begin
      c_exhaustion_minimum_admit : cover (admit && minimum);
      c_exhaustion_drop : cover (!admit && !share_fail);
    end
  end

endmodule

bind cht_qm_admit cht_cover_admit u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .decision    (stage2_valid),
    .admit       (decision_admit),
    .share_fail  (stage2_share_fail),
    .minimum     (stage2_class_ok || stage2_port_ok),
    .shared_empty(stage2_shared_free == '0)
);

// =============================================================================
// Regulator
// =============================================================================

module cht_cover_regulator (
    input logic clk,
    input logic rst_n,
    input logic late_valid
);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_late_tag : cover (late_valid);
    end
  end

endmodule

bind cht_regulator cht_cover_regulator u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .late_valid(late_valid)
);

// =============================================================================
// Top level
// =============================================================================

module cht_cover_top (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic swap,
    input logic shaped_waiting,
    input logic waiting,
    input logic late_valid
);

  // Initialized so that the first edge after power-up is not taken for a reset
  logic rst_q = 1'b0;
  logic presetn_q = 1'b0;
  logic waiting_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    presetn_q <= presetn;
    waiting_q <= rst_n && waiting;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_swap_frames_waiting : cover (swap && shaped_waiting);
      c_late_tag_counted : cover (late_valid);
    end
  end

  // Reset edges on sampled values, because the resets are driven apart from
  // the clock edges
  c_core_reset_traffic :
  cover property (@(posedge clk) rst_q && !rst_n && waiting_q);

  c_apb_reset_traffic :
  cover property (@(posedge clk) presetn_q && !presetn && waiting_q);

endmodule

bind cht_tm cht_cover_top u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .swap          (ctl.swap),
    .shaped_waiting(|u_calendar.slot_valid),
    .waiting       ((|u_calendar.slot_valid) || (|tq_nonempty)),
    .late_valid    (late_valid)
);
