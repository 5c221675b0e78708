// =============================================================================
// cht_qm_txq.sv : transmission queues, heads in flops, linked successors
// =============================================================================

module cht_qm_txq
  import cht_pkg::*;
#(
    parameter  cht_cfg_t CFG    = CHT_LARGE,
    localparam int       NUM_TQ = tx_queues(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Released frames from calendar staging
    input  logic        shaped_valid,
    output logic        shaped_ready,
    input  tq_t         shaped_tq,
    input  cht_tx_rec_t shaped_rec,

    // Unshaped enqueues
    input  logic        unshaped_valid,
    output logic        unshaped_ready,
    input  tq_t         unshaped_tq,
    input  cht_tx_rec_t unshaped_rec,

    // Queue heads
    output logic        [NUM_TQ-1:0] tq_nonempty,
    output cht_tx_rec_t [NUM_TQ-1:0] tq_head,

    // Dequeue and popped frame
    input  logic dequeue_valid,
    output logic dequeue_ready,
    input  tq_t  dequeue_tq,

    output logic        popped_valid,
    output tq_t         popped_tq,
    output cht_tx_rec_t popped_rec
);

  localparam int INDEX_W = $clog2(NUM_TQ);
  localparam int KINDS = 2;
  localparam int SHAPED = 0;
  localparam int UNSHAPED = 1;

  // ===========================================================================
  // Queue state
  // ===========================================================================

  logic        [NUM_TQ-1:0] head_valid;
  logic        [NUM_TQ-1:0] loading;
  logic        [NUM_TQ-1:0] chain_unshaped;
  cht_tx_rec_t [NUM_TQ-1:0] head_rec;
  desc_id_t    [NUM_TQ-1:0] tail_id;

  logic        [NUM_TQ-1:0] occupied;
  logic        [NUM_TQ-1:0] single;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      occupied[queue] = head_valid[queue] || loading[queue];
      single[queue]   = (head_rec[queue].id == tail_id[queue]);
    end
  end

  assign tq_nonempty = head_valid;
  assign tq_head     = head_rec;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic        [  KINDS-1:0]              append_valid;
  logic        [  KINDS-1:0]              append_ready;
  logic        [  KINDS-1:0]              append_fire;
  tq_t         [  KINDS-1:0]              append_tq;
  cht_tx_rec_t [  KINDS-1:0]              append_rec;
  logic        [  KINDS-1:0]              append_meets;
  logic        [  KINDS-1:0]              link_push;
  desc_id_t    [  KINDS-1:0]              link_address;

  logic                                   dequeue_fire;
  logic                                   dequeue_single;
  logic        [INDEX_W-1:0]              dequeue_index;
  logic        [  KINDS-1:0][INDEX_W-1:0] append_index;

  assign append_valid = {unshaped_valid, shaped_valid};
  assign append_tq    = {unshaped_tq, shaped_tq};
  assign append_rec   = {unshaped_rec, shaped_rec};
  assign shaped_ready   = append_ready[SHAPED];
  assign unshaped_ready = append_ready[UNSHAPED];

  assign dequeue_fire   = dequeue_valid && dequeue_ready;
  assign dequeue_index  = dequeue_tq[INDEX_W-1:0];
  assign dequeue_single = single[dequeue_index];

  // An append that meets the dequeue of a one-frame queue becomes the
  // successor directly, because the tail it would link from is leaving.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      append_index[kind] = append_tq[kind][INDEX_W-1:0];
      append_fire[kind] = append_valid[kind] && append_ready[kind];
      append_meets[kind] = append_fire[kind] && dequeue_fire && dequeue_single
                           && (append_tq[kind] == dequeue_tq);
      link_push[kind] = append_valid[kind] && occupied[append_index[kind]] && !append_meets[kind];
      link_address[kind] = tail_id[append_index[kind]];
    end
  end

  // ===========================================================================
  // Dequeue pipeline
  // ===========================================================================
  // pop: head taken, successor looked up in the append FIFO or read
  // fetch: RAM data arrives
  // load: successor written into the head flops

  typedef struct packed {
    tq_t         tq;
    cht_tx_rec_t rec;
    logic        successor;
    logic        direct;
    logic        unshaped;
    cht_tx_rec_t direct_rec;
  } pop_stage_t;

  typedef struct packed {
    tq_t         tq;
    logic        from_ram;
    logic        unshaped;
    cht_tx_rec_t rec;
  } fetch_stage_t;

  typedef struct packed {
    tq_t         tq;
    cht_tx_rec_t rec;
  } load_stage_t;

  logic                     pop_valid;
  pop_stage_t               pop;
  logic                     fetch_valid;
  fetch_stage_t             fetch;
  logic                     load_valid;
  load_stage_t              load;

  logic         [KINDS-1:0] lookup_valid;
  logic         [KINDS-1:0] lookup_hit;
  cht_tx_rec_t  [KINDS-1:0] lookup_rec;
  cht_tx_rec_t  [KINDS-1:0] read_rec;

  assign dequeue_ready = !pop_valid;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      lookup_valid[kind] = pop_valid && pop.successor && !pop.direct
                           && (pop.unshaped == (kind == UNSHAPED));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid   <= 1'b0;
      fetch_valid <= 1'b0;
      load_valid  <= 1'b0;
    end else begin
      pop_valid   <= dequeue_fire;
      fetch_valid <= pop_valid && pop.successor;
      load_valid  <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dequeue_fire) begin
      pop.tq         <= dequeue_tq;
      pop.rec        <= head_rec[dequeue_index];
      pop.successor  <= !dequeue_single || (append_meets != '0);
      pop.direct     <= (append_meets != '0);
      pop.unshaped   <= chain_unshaped[dequeue_index];
      pop.direct_rec <= append_meets[SHAPED] ? shaped_rec : unshaped_rec;
    end

    fetch.tq       <= pop.tq;
    fetch.unshaped <= pop.unshaped;
    fetch.from_ram <= !pop.direct && !lookup_hit[pop.unshaped];
    fetch.rec      <= pop.direct ? pop.direct_rec : lookup_rec[pop.unshaped];

    load.tq        <= fetch.tq;
    load.rec       <= fetch.from_ram ? read_rec[fetch.unshaped] : fetch.rec;
  end

  assign popped_valid = pop_valid;
  assign popped_tq    = pop.tq;
  assign popped_rec   = pop.rec;

  // ===========================================================================
  // Queue update
  // ===========================================================================

  logic [NUM_TQ-1:0] dequeue_hit;
  logic [NUM_TQ-1:0] shaped_hit;
  logic [NUM_TQ-1:0] unshaped_hit;
  logic [NUM_TQ-1:0] append_hit;
  logic [NUM_TQ-1:0] load_hit;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      dequeue_hit[queue]  = dequeue_fire && (dequeue_tq == tq_t'(queue));
      shaped_hit[queue]   = append_fire[SHAPED] && (shaped_tq == tq_t'(queue));
      unshaped_hit[queue] = append_fire[UNSHAPED] && (unshaped_tq == tq_t'(queue));
      append_hit[queue]   = shaped_hit[queue] || unshaped_hit[queue];
      load_hit[queue]     = load_valid && (load.tq == tq_t'(queue));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid     <= '0;
      loading        <= '0;
      chain_unshaped <= '0;
    end else begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        if (dequeue_hit[queue]) begin
          head_valid[queue] <= 1'b0;
          loading[queue]    <= !single[queue] || append_hit[queue];
        end else if (load_hit[queue]) begin
          head_valid[queue] <= 1'b1;
          loading[queue]    <= 1'b0;
        end else if (append_hit[queue] && !occupied[queue]) begin
          head_valid[queue]     <= 1'b1;
          chain_unshaped[queue] <= unshaped_hit[queue];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      if (load_hit[queue]) begin
        head_rec[queue] <= load.rec;
      end else if (append_hit[queue] && !occupied[queue]) begin
        head_rec[queue] <= shaped_hit[queue] ? shaped_rec : unshaped_rec;
      end
      if (append_hit[queue]) begin
        tail_id[queue] <= shaped_hit[queue] ? shaped_rec.id : unshaped_rec.id;
      end
    end
  end

  // ===========================================================================
  // Link RAMs
  // ===========================================================================

  for (genvar kind = 0; kind < KINDS; kind++) begin : g_link
    cht_qm_txq_link #(
        .CFG(CFG)
    ) u_link (
        .clk           (clk),
        .rst_n         (rst_n),
        .append_valid  (link_push[kind]),
        .append_ready  (append_ready[kind]),
        .append_address(link_address[kind]),
        .append_rec    (append_rec[kind]),
        .lookup_valid  (lookup_valid[kind]),
        .lookup_address(pop.rec.id),
        .lookup_hit    (lookup_hit[kind]),
        .lookup_rec    (lookup_rec[kind]),
        .read_rec      (read_rec[kind])
    );
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A shadow count per queue and a membership map of descriptors catch lost
  // and duplicated frames without depending on the link RAMs.

  localparam int ID_W = $clog2(CFG.descriptors);

  int unsigned              ghost_count    [         NUM_TQ];
  logic        [NUM_TQ-1:0] ghost_occupied;
  logic                     ghost_member   [CFG.descriptors];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        ghost_count[queue] <= 0;
      end
      for (int id = 0; id < CFG.descriptors; id++) begin
        ghost_member[id] <= 1'b0;
      end
    end else begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        ghost_count[queue] <= ghost_count[queue] + 32'(append_hit[queue]) - 32'(dequeue_hit[queue]);
      end
      if (dequeue_fire) begin
        ghost_member[head_rec[dequeue_index].id[ID_W-1:0]] <= 1'b0;
      end
      if (append_fire[SHAPED]) begin
        ghost_member[shaped_rec.id[ID_W-1:0]] <= 1'b1;
      end
      if (append_fire[UNSHAPED]) begin
        ghost_member[unshaped_rec.id[ID_W-1:0]] <= 1'b1;
      end
    end
  end

  // Each membership check reads one bit formed here. Verilator otherwise
  // folds the map read into the assertion and copies the whole map each time
  // step to sample it, and the public attribute keeps it from doing so.
  logic dequeue_single_expected /* verilator public_flat_rd */;
  logic popped_member           /* verilator public_flat_rd */;
  logic shaped_member           /* verilator public_flat_rd */;
  logic unshaped_member         /* verilator public_flat_rd */;

  always_comb begin
    for (int queue = 0; queue < NUM_TQ; queue++) begin
      ghost_occupied[queue] = (ghost_count[queue] != 0);
    end
    dequeue_single_expected = ghost_count[dequeue_index] == 1;
    popped_member           = ghost_member[head_rec[dequeue_index].id[ID_W-1:0]];
    shaped_member           = ghost_member[shaped_rec.id[ID_W-1:0]];
    unshaped_member         = ghost_member[unshaped_rec.id[ID_W-1:0]];
  end

  // Frame accounting
  a_occupied_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) occupied == ghost_occupied);

  a_single_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dequeue_fire |-> dequeue_single == dequeue_single_expected);

  a_popped_is_queued :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_fire |-> popped_member);

  a_shaped_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) append_fire[SHAPED] |-> !shaped_member);

  a_unshaped_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) append_fire[UNSHAPED] |-> !unshaped_member);

  a_distinct_appends :
  assert property (@(posedge clk) disable iff (!rst_n)
    append_fire == 2'b11 |-> shaped_rec.id != unshaped_rec.id);

  // One kind per queue
  a_kinds_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    append_fire == 2'b11 |-> shaped_tq != unshaped_tq);

  a_shaped_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
    append_fire[SHAPED] && occupied[append_index[SHAPED]] |-> !chain_unshaped[append_index[SHAPED]]);

  a_unshaped_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
    append_fire[UNSHAPED] && occupied[append_index[UNSHAPED]] |-> chain_unshaped[append_index[UNSHAPED]]);

  // Dequeue contract
  a_dequeue_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_fire |-> head_valid[dequeue_index]);

  a_dequeue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_valid |-> 32'(dequeue_tq) < NUM_TQ);

  a_dequeue_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_fire |=> !dequeue_ready);

  a_head_hidden :
  assert property (@(posedge clk) disable iff (!rst_n) dequeue_fire |=> !tq_nonempty[$past(
      dequeue_index
  )]);

  a_popped_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) popped_valid |=> !popped_valid);

  a_load_into_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid |-> loading[load.tq[INDEX_W-1:0]] && !head_valid[load.tq[INDEX_W-1:0]]);

  a_state_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (head_valid & loading) == '0);

  // Handshakes
  a_shaped_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    shaped_valid && !shaped_ready |=> shaped_valid
      && $stable(
      shaped_tq
  ) && $stable(
      shaped_rec
  ));

  a_unshaped_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    unshaped_valid && !unshaped_ready |=> unshaped_valid
      && $stable(
      unshaped_tq
  ) && $stable(
      unshaped_rec
  ));

  a_dequeue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dequeue_valid && !dequeue_ready |=> dequeue_valid && $stable(
      dequeue_tq
  ));

  a_appends_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!shaped_valid || 32'(shaped_tq) < NUM_TQ)
      && (!unshaped_valid || 32'(unshaped_tq) < NUM_TQ));
`endif

endmodule
