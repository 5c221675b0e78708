// =============================================================================
// cht_qm_txq_sva.sv : transmission queue order assertions for simulation
// =============================================================================

module cht_qm_txq_sva
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    input logic        shaped_valid,
    input logic        shaped_ready,
    input tq_t         shaped_tq,
    input cht_tx_rec_t shaped_rec,

    input logic        unshaped_valid,
    input logic        unshaped_ready,
    input tq_t         unshaped_tq,
    input cht_tx_rec_t unshaped_rec,

    input logic [tx_queues(CFG)-1:0] tq_nonempty,

    input logic dequeue_valid,
    input logic dequeue_ready,
    input tq_t  dequeue_tq,

    input logic        popped_valid,
    input tq_t         popped_tq,
    input cht_tx_rec_t popped_rec
);

  localparam int NUM_TQ = tx_queues(CFG);
  localparam int RELOAD_CYCLES = 4;

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Frames per queue counted to the dequeue and to the pop, and one frame
  // followed from its append to its pop. The next append after the followed
  // frame has been popped is followed in turn, a shaped one first.

  logic                          shaped_fire;
  logic                          unshaped_fire;
  logic                          dequeue_fire;
  count_t                        held           [NUM_TQ];
  count_t                        waiting        [NUM_TQ];
  logic        [NUM_TQ-1:0][2:0] settled;
  logic                          tracked_valid;
  logic                          tracked_queued;
  tq_t                           tracked_tq;
  cht_tx_rec_t                   tracked_rec;
  count_t                        tracked_ahead;
  logic                          tracked_append;
  tq_t                           append_tq;
  cht_tx_rec_t                   append_rec;

  assign shaped_fire    = shaped_valid && shaped_ready;
  assign unshaped_fire  = unshaped_valid && unshaped_ready;
  assign dequeue_fire   = dequeue_valid && dequeue_ready;
  assign tracked_append = (shaped_fire || unshaped_fire) && !tracked_queued;
  assign append_tq      = shaped_fire ? shaped_tq : unshaped_tq;
  assign append_rec     = shaped_fire ? shaped_rec : unshaped_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        held[queue]    <= '0;
        waiting[queue] <= '0;
      end
      settled        <= '0;
      tracked_valid  <= 1'b0;
      tracked_queued <= 1'b0;
      tracked_ahead  <= '0;
    end else begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        logic appended;
        appended = (shaped_fire && shaped_tq == tq_t'(queue)) ||
            (unshaped_fire && unshaped_tq == tq_t'(queue));
        held[queue] <= held[queue] + count_t'(appended) -
            count_t'(dequeue_fire && dequeue_tq == tq_t'(queue));
        waiting[queue] <= waiting[queue] + count_t'(appended) -
            count_t'(popped_valid && popped_tq == tq_t'(queue));
        if (dequeue_fire && dequeue_tq == tq_t'(queue)) begin
          settled[queue] <= '0;
        end else if (settled[queue] != 3'(RELOAD_CYCLES)) begin
          settled[queue] <= settled[queue] + 1'b1;
        end
      end

      if (tracked_append) begin
        tracked_valid  <= 1'b1;
        tracked_queued <= 1'b1;
        tracked_ahead  <= waiting[append_tq] - count_t'(popped_valid && popped_tq == append_tq);
      end else if (popped_valid && tracked_queued && popped_tq == tracked_tq) begin
        if (popped_rec.id == tracked_rec.id) begin
          tracked_queued <= 1'b0;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_append) begin
      tracked_tq  <= append_tq;
      tracked_rec <= append_rec;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_pop_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    popped_valid && tracked_valid && popped_rec.id == tracked_rec.id |->
      tracked_queued && popped_tq == tracked_tq && popped_rec == tracked_rec);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    popped_valid && tracked_queued && popped_tq == tracked_tq |->
      (popped_rec.id == tracked_rec.id) == (tracked_ahead == '0));

  for (genvar queue = 0; queue < NUM_TQ; queue++) begin : g_queue
    a_head_is_queued :
    assert property (@(posedge clk) disable iff (!rst_n) tq_nonempty[queue] |-> held[queue] != '0);

    a_head_reloads :
    assert property (@(posedge clk) disable iff (!rst_n)
      held[queue] != '0 && settled[queue] == 3'(RELOAD_CYCLES) |-> tq_nonempty[queue]);
  end

endmodule

bind cht_qm_txq cht_qm_txq_sva #(
    .CFG(CFG)
) u_order_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .shaped_valid  (shaped_valid),
    .shaped_ready  (shaped_ready),
    .shaped_tq     (shaped_tq),
    .shaped_rec    (shaped_rec),
    .unshaped_valid(unshaped_valid),
    .unshaped_ready(unshaped_ready),
    .unshaped_tq   (unshaped_tq),
    .unshaped_rec  (unshaped_rec),
    .tq_nonempty   (tq_nonempty),
    .dequeue_valid (dequeue_valid),
    .dequeue_ready (dequeue_ready),
    .dequeue_tq    (dequeue_tq),
    .popped_valid  (popped_valid),
    .popped_tq     (popped_tq),
    .popped_rec    (popped_rec)
);
