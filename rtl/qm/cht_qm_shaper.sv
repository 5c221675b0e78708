// =============================================================================
// cht_qm_shaper.sv : shaper queue lists, tails and calendar updates
// =============================================================================

module cht_qm_shaper
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    // Enqueue lookup and commit, phase 0
    input logic      enqueue_lookup,
    input sq_t       enqueue_sq,
    input logic      enqueue_valid,
    input cht_head_t enqueue_head,

    // Pop accepted in phase 1
    input logic         pop_valid,
    input cht_cal_pop_t pop,

    output logic            update_valid,
    output cht_cal_update_t update,

    // Expired head to free, phase 0
    output logic     expire_valid,
    output desc_id_t expire_id
);

  localparam int NUM_SQ = shaper_queues(CFG);
  localparam int SQ_BITS = $clog2(NUM_SQ);
  localparam int DEPTH = CFG.descriptors;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int HEAD_W = $bits(cht_head_t);

  typedef logic [SQ_BITS-1:0] sq_index_t;
  typedef logic [ADDR_W-1:0] link_address_t;

  logic          [NUM_SQ-1:0] nonempty;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic                       tail_read_enable;
  sq_index_t                  tail_read_address;
  desc_id_t                   tail_rdata;
  logic                       tail_write_enable;
  sq_index_t                  tail_write_address;
  desc_id_t                   tail_wdata;

  logic                       link_enable;
  logic                       link_write;
  link_address_t              link_address;
  cht_head_t                  link_wdata;
  cht_head_t                  link_rdata;

  cht_ram_1r1w #(
      .DEPTH(NUM_SQ),
      .WIDTH(DESC_W)
  ) u_tail (
      .clk          (clk),
      .read_enable  (tail_read_enable),
      .read_address (tail_read_address),
      .rdata        (tail_rdata),
      .write_enable (tail_write_enable),
      .write_address(tail_write_address),
      .wdata        (tail_wdata)
  );

  cht_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(HEAD_W)
  ) u_link (
      .clk    (clk),
      .enable (link_enable),
      .write  (link_write),
      .address(link_address),
      .wdata  (link_wdata),
      .rdata  (link_rdata)
  );

  // ===========================================================================
  // Enqueue
  // ===========================================================================

  logic          enqueue1_valid;
  sq_index_t     enqueue1_sq;
  cht_head_t     enqueue1_head;
  logic          enqueue1_empty;

  logic          enqueue2_valid;
  sq_index_t     enqueue2_sq;
  desc_id_t      enqueue2_tail;
  logic          enqueue2_link;
  link_address_t enqueue2_link_address;
  cht_head_t     enqueue2_link_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue1_valid <= 1'b0;
      enqueue2_valid <= 1'b0;
      enqueue2_link  <= 1'b0;
    end else begin
      enqueue1_valid <= enqueue_valid;
      enqueue2_valid <= enqueue1_valid;
      enqueue2_link  <= enqueue1_valid && !enqueue1_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_valid) begin
      enqueue1_sq   <= sq_index_t'(enqueue_sq);
      enqueue1_head <= enqueue_head;
    end
    if (enqueue1_valid) begin
      enqueue2_sq           <= enqueue1_sq;
      enqueue2_tail         <= enqueue1_head.id;
      enqueue2_link_address <= link_address_t'(tail_rdata);
      enqueue2_link_data    <= enqueue1_head;
    end
  end

  assign enqueue1_empty = !nonempty[enqueue1_sq];

  // ===========================================================================
  // Pop
  // ===========================================================================

  logic         pop1_valid;
  cht_cal_pop_t pop1;
  desc_id_t     pop1_tail;
  cht_head_t    pop1_successor;
  logic         pop1_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop1_valid <= 1'b0;
    end else begin
      pop1_valid <= pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pop1 <= pop;
    end
  end

  // An enqueue that committed in the pop's read cycle moved the tail and may
  // still be writing the head's link entry, so both are forwarded here.
  always_comb begin
    pop1_tail = tail_rdata;
    if (enqueue2_valid && enqueue2_sq == sq_index_t'(pop1.sq)) begin
      pop1_tail = enqueue2_tail;
    end
    pop1_successor = link_rdata;
    if (enqueue2_link && enqueue2_link_address == link_address_t'(pop1.head.id)) begin
      pop1_successor = enqueue2_link_data;
    end
    pop1_last = pop1_tail == pop1.head.id;
  end

  assign expire_valid = pop1_valid && pop1.drop;
  assign expire_id    = pop1.head.id;

  // ===========================================================================
  // RAM ports
  // ===========================================================================

  always_comb begin
    tail_read_enable  = 1'b0;
    tail_read_address = sq_index_t'(enqueue_sq);
    if (enqueue_lookup) begin
      tail_read_enable = 1'b1;
    end else if (pop_valid) begin
      tail_read_enable  = 1'b1;
      tail_read_address = sq_index_t'(pop.sq);
    end
    tail_write_enable  = enqueue1_valid;
    tail_write_address = enqueue1_sq;
    tail_wdata         = enqueue1_head.id;
  end

  always_comb begin
    link_enable  = 1'b0;
    link_write   = 1'b0;
    link_address = link_address_t'(pop.head.id);
    link_wdata   = enqueue2_link_data;
    if (enqueue2_link) begin
      link_enable  = 1'b1;
      link_write   = 1'b1;
      link_address = enqueue2_link_address;
    end else if (pop_valid) begin
      link_enable = 1'b1;
    end
  end

  // ===========================================================================
  // Flags and calendar updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty <= '0;
    end else begin
      if (enqueue1_valid) begin
        nonempty[enqueue1_sq] <= 1'b1;
      end
      if (pop1_valid && pop1_last) begin
        nonempty[sq_index_t'(pop1.sq)] <= 1'b0;
      end
    end
  end

  always_comb begin
    update_valid = 1'b0;
    update       = '0;
    if (pop1_valid) begin
      update_valid = 1'b1;
      update.sq    = pop1.sq;
      update.set   = !pop1_last;
      update.head  = pop1_last ? '0 : pop1_successor;
    end else if (enqueue1_valid && enqueue1_empty) begin
      update_valid = 1'b1;
      update.sq    = sq_t'(enqueue1_sq);
      update.set   = 1'b1;
      update.head  = enqueue1_head;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(enqueue_lookup || enqueue_valid) || !phase);

  a_commit_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n) !enqueue_valid || enqueue_lookup);

  a_sq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !enqueue_lookup || 32'(enqueue_sq) < NUM_SQ);

  a_pop_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || phase);

  a_one_update_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop1_valid && enqueue1_valid));

  // Shadow queues built from the enqueue commits and pops alone
  count_t                     shadow_count    [NUM_SQ];
  desc_id_t                   shadow_head     [NUM_SQ];
  desc_id_t                   shadow_tail     [NUM_SQ];
  desc_id_t                   shadow_next     [ DEPTH];
  cht_head_t                  shadow_record   [ DEPTH];
  logic          [NUM_SQ-1:0] shadow_nonempty;
  logic                       shadow_pop;
  sq_index_t                  shadow_pop_sq;
  link_address_t              shadow_pop_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_SQ; queue++) begin
        shadow_count[queue] <= '0;
      end
      shadow_nonempty <= '0;
      shadow_pop      <= 1'b0;
    end else begin
      shadow_pop <= pop_valid;
      if (enqueue1_valid) begin
        shadow_record[link_address_t'(enqueue1_head.id)] <= enqueue1_head;
        if (shadow_count[enqueue1_sq] == '0) begin
          shadow_head[enqueue1_sq] <= enqueue1_head.id;
        end else begin
          shadow_next[link_address_t'(shadow_tail[enqueue1_sq])] <= enqueue1_head.id;
        end
        shadow_tail[enqueue1_sq]     <= enqueue1_head.id;
        shadow_count[enqueue1_sq]    <= shadow_count[enqueue1_sq] + 1'b1;
        shadow_nonempty[enqueue1_sq] <= 1'b1;
      end
      if (shadow_pop) begin
        shadow_count[shadow_pop_sq] <= shadow_count[shadow_pop_sq] - 1'b1;
        shadow_head[shadow_pop_sq]  <= shadow_next[shadow_pop_id];
        if (shadow_count[shadow_pop_sq] == COUNT_W'(1)) begin
          shadow_nonempty[shadow_pop_sq] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      shadow_pop_sq <= sq_index_t'(pop.sq);
      shadow_pop_id <= link_address_t'(pop.head.id);
    end
  end

  // Each check reads one bit formed here. Verilator otherwise folds the
  // array reads into the assertions and copies every shadow array each time
  // step to sample it, and the public attribute keeps it from doing so.
  logic pop_head_matches      /* verilator public_flat_rd */;
  logic answered_queue_longer /* verilator public_flat_rd */;
  logic successor_matches     /* verilator public_flat_rd */;
  logic enqueued_queue_empty  /* verilator public_flat_rd */;

  always_comb begin
    pop_head_matches = shadow_count[sq_index_t'(pop.sq)] != '0 &&
        pop.head.id == shadow_head[sq_index_t'(pop.sq)];
    answered_queue_longer = shadow_count[shadow_pop_sq] > COUNT_W'(1);
    successor_matches = update.head == shadow_record[link_address_t'(shadow_next[shadow_pop_id])];
    enqueued_queue_empty = shadow_count[enqueue1_sq] == '0;
  end

  a_pop_head_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || pop_head_matches);

  a_pop_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    !shadow_pop || (update_valid && sq_index_t'(update.sq) == shadow_pop_sq));

  a_pop_tail_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    !shadow_pop || (update.set == answered_queue_longer));

  a_pop_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(shadow_pop && update.set) || successor_matches);

  a_enqueue_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(enqueue1_valid && !pop1_valid) || (update_valid == enqueued_queue_empty));

  a_flag_matches_queue :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty == shadow_nonempty);
`endif

endmodule
