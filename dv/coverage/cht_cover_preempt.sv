// =============================================================================
// cht_cover_preempt.sv : frame preemption cover points at the top
// =============================================================================

module cht_cover_preempt #(
    parameter int PORTS = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             presetn,
    input logic [PORTS-1:0] hold_request,
    input logic [PORTS-1:0] express_valid,
    input logic [PORTS-1:0] express_ready,
    input logic [PORTS-1:0] preempt_valid,
    input logic [PORTS-1:0] preempt_ready,
    input logic [PORTS-1:0] preempt_last,
    input logic             dequeue_valid,
    input logic             dequeue_ready,
    input logic [      3:0] dequeue_port,
    input logic [      2:0] dequeue_class,
    input logic             dequeue_channel
);

  // Channel of the last dequeue of each class
  logic [PORTS*8-1:0] seen = '0;
  logic [PORTS*8-1:0] last_channel = '0;

  // A preemptable frame is open from its first accepted beat to its last
  logic [PORTS-1:0] open = '0;
  logic [PORTS-1:0] hold_q = '0;
  logic             rst_q = 1'b0;
  logic             presetn_q = 1'b0;
  logic             open_any_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q      <= rst_n;
    presetn_q  <= presetn;
    open_any_q <= rst_n && open != '0;
    if (!rst_n) begin
      seen   <= '0;
      open   <= '0;
      hold_q <= '0;
    end else begin
      hold_q <= hold_request;
      for (int port = 0; port < PORTS; port++) begin
        if (preempt_valid[port] && preempt_ready[port]) open[port] <= !preempt_last[port];
      end
      if (dequeue_valid && dequeue_ready) begin
        seen[32'(dequeue_port)*8+32'(dequeue_class)]         <= 1'b1;
        last_channel[32'(dequeue_port)*8+32'(dequeue_class)] <= dequeue_channel;
      end
    end
  end

  // Dequeues by channel, and a class that changed channel since its last one
  always_ff @(posedge clk) begin
    if (rst_n && dequeue_valid && dequeue_ready) begin : dequeue_taken
      int unsigned queue;
      queue = 32'(dequeue_port) * 8 + 32'(dequeue_class);
      c_top_preempt_dequeue_express : cover (!dequeue_channel);
      c_top_preempt_dequeue_preemptable : cover (dequeue_channel);
      c_top_preempt_held_dequeue : cover (dequeue_channel && hold_request[dequeue_port]);
      c_top_preempt_class_to_express : cover (
          seen[queue] && last_channel[queue] && !dequeue_channel);
      c_top_preempt_class_to_preemptable : cover (
          seen[queue] && !last_channel[queue] && dequeue_channel);
    end
  end

  // Preemptable frames, hold levels and pauses
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_top_preempt_frame_preemptable : cover ((preempt_valid & preempt_ready & preempt_last) != '0);
      c_top_preempt_hold_rise : cover ((hold_request & ~hold_q) != '0);
      c_top_preempt_hold_fall : cover ((~hold_request & hold_q) != '0);
      c_top_preempt_pause_express : cover (
          (open & preempt_valid & ~preempt_ready & express_valid & express_ready) != '0);
      c_top_preempt_pause_hold : cover ((open & preempt_valid & ~preempt_ready & hold_request) != '0);
    end
  end

  // Each reset alone with a preemptable frame open, on sampled values
  // because the resets are driven apart from the clock edges
  c_top_preempt_core_reset_open :
  cover property (@(posedge clk) rst_q && !rst_n && presetn && open_any_q);

  c_top_preempt_apb_reset_open :
  cover property (@(posedge clk) presetn_q && !presetn && rst_n && open != '0);

endmodule

bind cht_tm cht_cover_preempt #(
    .PORTS(CFG.ports)
) u_cover_preempt (
    .clk            (clk),
    .rst_n          (rst_n),
    .presetn        (presetn),
    .hold_request   (hold_request),
    .express_valid  (m_axis_tvalid),
    .express_ready  (m_axis_tready),
    .preempt_valid  (m_axis_pre_tvalid),
    .preempt_ready  (m_axis_pre_tready),
    .preempt_last   (m_axis_pre_tlast),
    .dequeue_valid  (dequeue_valid),
    .dequeue_ready  (dequeue_ready),
    .dequeue_port   (4'(dequeue.port)),
    .dequeue_class  (3'(dequeue.traffic_class)),
    .dequeue_channel(dequeue.channel)
);
