// =============================================================================
// cht_qm_shaper_sva.sv : shaper queue order assertions for simulation
// =============================================================================

module cht_qm_shaper_sva
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic      enqueue_valid,
    input sq_t       enqueue_sq,
    input cht_head_t enqueue_head,

    input logic         pop_valid,
    input cht_cal_pop_t pop,

    input logic            update_valid,
    input cht_cal_update_t update
);

  localparam int NUM_SQ = shaper_queues(CFG);

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Queue lengths for every queue, and one descriptor followed from enqueue
  // to pop. The next enqueue after a pop of the followed descriptor is
  // followed in turn, so that a run checks many of them.

  count_t    queue_count     [NUM_SQ];
  logic      tracked_valid;
  logic      tracked_queued;
  desc_id_t  tracked_id;
  sq_t       tracked_sq;
  cht_head_t tracked_head;
  count_t    tracked_ahead;
  logic      popped;
  sq_t       popped_sq;
  logic      enqueued;
  logic      enqueued_empty;
  logic      tracked_enqueue;

  assign tracked_enqueue = enqueue_valid && !tracked_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_SQ; queue++) begin
        queue_count[queue] <= '0;
      end
      tracked_valid  <= 1'b0;
      tracked_queued <= 1'b0;
      tracked_ahead  <= '0;
      popped         <= 1'b0;
      enqueued       <= 1'b0;
    end else begin
      popped   <= pop_valid;
      enqueued <= enqueue_valid;
      if (enqueue_valid) begin
        queue_count[enqueue_sq] <= queue_count[enqueue_sq] + 1'b1;
      end
      if (pop_valid) begin
        queue_count[pop.sq] <= queue_count[pop.sq] - 1'b1;
      end

      if (tracked_enqueue) begin
        tracked_valid  <= 1'b1;
        tracked_queued <= 1'b1;
        tracked_ahead  <= queue_count[enqueue_sq];
      end else if (pop_valid && tracked_queued && pop.sq == tracked_sq) begin
        if (pop.head.id == tracked_id) begin
          tracked_queued <= 1'b0;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_enqueue) begin
      tracked_id   <= enqueue_head.id;
      tracked_sq   <= enqueue_sq;
      tracked_head <= enqueue_head;
    end
    if (pop_valid) begin
      popped_sq <= pop.sq;
    end
    if (enqueue_valid) begin
      enqueued_empty <= queue_count[enqueue_sq] == '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && tracked_valid && pop.head.id == tracked_id |->
      tracked_queued && pop.sq == tracked_sq && pop.head == tracked_head);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && tracked_queued && pop.sq == tracked_sq |->
      (pop.head.id == tracked_id) == (tracked_ahead == '0));

  a_pop_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid |=> update_valid && update.sq == popped_sq &&
      update.set == (queue_count[popped_sq] != '0));

  a_enqueue_to_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    enqueue_valid && queue_count[enqueue_sq] == '0 |=>
      update_valid && update.sq == $past(
      enqueue_sq
  ) && update.set && update.head == $past(
      enqueue_head
  ));

  a_update_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid |-> popped || (enqueued && enqueued_empty));

endmodule

bind cht_qm_shaper cht_qm_shaper_sva #(
    .CFG(CFG)
) u_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .enqueue_valid(enqueue_valid),
    .enqueue_sq   (enqueue_sq),
    .enqueue_head (enqueue_head),
    .pop_valid    (pop_valid),
    .pop          (pop),
    .update_valid (update_valid),
    .update       (update)
);
