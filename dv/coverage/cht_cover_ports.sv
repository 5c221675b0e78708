// =============================================================================
// cht_cover_ports.sv : selection, editor, register and statistics cover points
// =============================================================================

// =============================================================================
// Transmission selection
// =============================================================================

module cht_cover_tx_select #(
    parameter int PORTS    = 16,
    parameter int CHANNELS = 2,
    parameter int ENTRY_W  = 75
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       enable,
    input logic                       active_bank,
    input logic [        PORTS*8-1:0] tq_nonempty,
    input logic [ PORTS*CHANNELS-1:0] port_allow,
    input logic                       dequeue_valid,
    input logic                       dequeue_ready,
    input logic [                3:0] dequeue_port,
    input logic [                2:0] dequeue_class,
    input logic                       table_valid,
    input logic [                3:0] table_id,
    input logic [PORTS*8*ENTRY_W-1:0] shaper,
    input logic [          PORTS-1:0] port_has_class,
    input logic [          PORTS-1:0] port_open
);

  localparam logic [3:0] TBL_GATE = 4'd4;
  localparam logic [3:0] TBL_SHAPER = 4'd7;

  logic             bank_q = 1'b0;
  logic [PORTS-1:0] express_allow;
  logic [PORTS-1:0] preempt_allow;

  // Allow of each channel
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      express_allow[port] = port_allow[port*CHANNELS];
      preempt_allow[port] = port_allow[port*CHANNELS+CHANNELS-1];
    end
  end

  always_ff @(posedge clk) bank_q <= active_bank;

  // The shaper entry of the dequeued class is read only on a dequeue, and the
  // ports only when one is held back, to keep the per-clock cost low
  always_ff @(posedge clk) begin
    if (rst_n && dequeue_valid && dequeue_ready) begin : dequeue_taken
      logic [1:0] algorithm;
      algorithm = shaper[(32'(dequeue_port)*8+32'(dequeue_class))*ENTRY_W+ENTRY_W-2+:2];
      c_tx_select_strict_dequeue : cover (algorithm == 2'd0 || algorithm == 2'd3);
      c_tx_select_cbs_dequeue : cover (algorithm == 2'd1);
      c_tx_select_drr_dequeue : cover (algorithm == 2'd2);
    end

    // Port held back
    if (rst_n && enable) begin
      c_tx_select_byte_limit : cover ((port_has_class & ~port_open) != '0);
    end
    if (rst_n && enable && !(&express_allow)) begin : port_blocked
      logic [PORTS-1:0] port_traffic;
      for (int port = 0; port < PORTS; port++) begin
        port_traffic[port] = tq_nonempty[port*8+:8] != '0;
      end
      c_tx_select_port_stalled : cover ((port_traffic & ~express_allow) != '0);
    end

    // Preemptable class waiting on a channel without room
    if (rst_n && enable && !(&preempt_allow)) begin : preemptable_blocked
      logic preempt_traffic;
      preempt_traffic = 1'b0;
      for (int queue = 0; queue < PORTS * 8; queue++) begin
        if (!preempt_allow[queue/8] && tq_nonempty[queue] && shaper[queue*ENTRY_W+ENTRY_W-3]) begin
          preempt_traffic = 1'b1;
        end
      end
      c_tx_select_preemptable_stalled : cover (preempt_traffic);
    end

    if (rst_n && dequeue_valid) begin
      c_tx_select_request_waits : cover (!dequeue_ready);
    end

    // Table request in flight across a swap
    if (rst_n && table_valid) begin
      c_tx_select_table_meets_swap : cover (
          (table_id == TBL_GATE || table_id == TBL_SHAPER) && active_bank != bank_q);
    end
  end

endmodule

// The algorithm comes from the shaper table and the byte limit from the
// outstanding count, neither of which reaches a port of the unit
bind cht_tx_select cht_cover_tx_select #(
    .PORTS   (CFG.ports),
    .CHANNELS(CHANNELS),
    .ENTRY_W ($bits(shaper) / (CFG.ports * 8))
) u_cover_ports (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .active_bank   (csr.active_bank),
    .tq_nonempty   (tq_nonempty),
    .port_allow    (port_allow),
    .dequeue_valid (dequeue_valid),
    .dequeue_ready (dequeue_ready),
    .dequeue_port  (4'(dequeue.port)),
    .dequeue_class (dequeue.traffic_class),
    .table_valid   (tbl_req.valid),
    .table_id      (tbl_req.table_id),
    .shaper        (shaper),
    .port_has_class(port_has_class),
    .port_open     (port_open)
);

module cht_cover_tx_shaper #(
    parameter int PORTS    = 16,
    parameter int CHANNELS = 2,
    parameter int ENTRY_W  = 75
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [ PORTS*8*ENTRY_W-1:0] shaper,
    input logic [         PORTS*8-1:0] backlogged,
    input logic [         PORTS*8-1:0] below_high,
    input logic [         PORTS*8-1:0] charge_hit,
    input logic                        charge_valid,
    input logic [ $clog2(PORTS*8)-1:0] charge_queue,
    input logic                        under_floor,
    input logic                        visit_valid,
    input logic [ $clog2(PORTS*8)-1:0] visit_queue,
    input logic                        visit_channel,
    input logic [PORTS*CHANNELS*3-1:0] pointer
);

  logic [PORTS*8-1:0] at_high;

  assign at_high = backlogged & ~below_high & ~charge_hit;

  // The algorithm field is read only for the queues that the compare picks
  always_ff @(posedge clk) begin
    if (rst_n && at_high != '0) begin : credit_held
      logic cbs_at_high;
      cbs_at_high = 1'b0;
      for (int queue = 0; queue < PORTS * 8; queue++) begin
        if (at_high[queue] && shaper[queue*ENTRY_W+ENTRY_W-2+:2] == 2'd1) cbs_at_high = 1'b1;
      end

      // Credit held at hi_credit while backlogged
      c_tx_select_cbs_hi_credit : cover (cbs_at_high);
    end

    // Charge cut at -lo_credit
    if (rst_n && charge_valid && under_floor) begin
      c_tx_select_cbs_lo_credit : cover (
          shaper[32'(charge_queue)*ENTRY_W+ENTRY_W-2+:2] == 2'd1);
    end

    // A visit whose class is at or below its channel's pointer has gone round
    // past class 7
    if (rst_n && visit_valid) begin : drr_visit
      int pointer_index;
      pointer_index = 32'(visit_queue >> 3) * CHANNELS + 32'(visit_channel);
      c_tx_select_drr_pointer_wrap : cover (visit_queue[2:0] <= pointer[pointer_index*3+:3]);
      c_tx_select_drr_pointer_wrap_preemptable : cover (
          visit_channel && visit_queue[2:0] <= pointer[pointer_index*3+:3]);
    end
  end

endmodule

// Credits and deficits never leave the shaper, so the limits are sampled on
// its internal compares. Each port has its own, and a DRR pointer per channel.
bind cht_tx_select_shaper cht_cover_tx_shaper #(
    .PORTS   (1),
    .CHANNELS(CHANNELS),
    .ENTRY_W ($bits(shaper) / NUM_TC)
) u_cover_ports (
    .clk          (clk),
    .rst_n        (rst_n),
    .shaper       (shaper),
    .backlogged   (backlogged),
    .below_high   (below_high),
    .charge_hit   (charge_hit),
    .charge_valid (charge_valid),
    .charge_queue (charge_class),
    .under_floor  (above_floor[$bits(above_floor)-1]),
    .visit_valid  (visit_valid),
    .visit_queue  (visit_class),
    .visit_channel(visit_channel),
    .pointer      (pointer)
);

module cht_cover_tx_gate #(
    parameter int PORTS  = 16,
    parameter int VIEW_W = 25
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [PORTS*VIEW_W-1:0] view,
    input logic [     PORTS*8-1:0] fits,
    input logic [     PORTS*8-1:0] tq_nonempty
);

  logic [PORTS*8-1:0] nonempty_q = '0;

  always_ff @(posedge clk) nonempty_q <= tq_nonempty;

  // View fields from the top: running, mask, hold mask, next mask. The ports
  // are visited only while a queue holds a frame or fits its window.
  always_ff @(posedge clk) begin
    if (rst_n && (tq_nonempty | fits) != '0) begin : gate_view
      logic run_open;
      logic run_closed;
      logic run_guard;
      logic hold_closed;
      run_open    = 1'b0;
      run_closed  = 1'b0;
      run_guard   = 1'b0;
      hold_closed = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        logic       running;
        logic [7:0] mask;
        logic [7:0] hold;
        logic [7:0] queued;
        running = view[port*VIEW_W+VIEW_W-1];
        mask    = view[port*VIEW_W+VIEW_W-9+:8];
        hold    = view[port*VIEW_W+VIEW_W-17+:8];
        queued  = tq_nonempty[port*8+:8];
        if (running) begin
          run_open   |= (mask & fits[port*8+:8]) != '0;
          run_closed |= (~mask & queued) != '0;
          run_guard  |= (mask & queued & nonempty_q[port*8+:8] & ~fits[port*8+:8]) != '0;
        end else begin
          hold_closed |= (~hold & queued) != '0;
        end
      end
      c_tx_select_gate_open : cover (run_open);
      c_tx_select_gate_closed : cover (run_closed);
      c_tx_select_guard_band : cover (run_guard);
      c_tx_select_hold_closed : cover (hold_closed);
    end
  end

endmodule

// The gate view and the guard band check are internal to the gate of each
// port, and only their product reaches the selection
bind cht_tx_select_gate cht_cover_tx_gate #(
    .PORTS (1),
    .VIEW_W($bits(final_view))
) u_cover_ports (
    .clk        (clk),
    .rst_n      (rst_n),
    .view       (final_view),
    .fits       (fits),
    .tq_nonempty(tq_nonempty)
);

// =============================================================================
// Editor
// =============================================================================

module cht_cover_editor (
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input logic       job_ready,
    input logic [1:0] job_mode,
    input logic       job_tagged,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tlast,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic       m_axis_tlast,
    input logic       m_axis_tuser,
    input logic       fcs_error,
    input logic       read_error,
    input logic       length_error
);

  logic job_taken;
  logic input_beat;
  logic output_beat;
  logic input_last_q = 1'b0;
  logic output_last_q = 1'b0;

  assign job_taken   = job_valid && job_ready;
  assign input_beat  = s_axis_tvalid && s_axis_tready;
  assign output_beat = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    input_last_q  <= rst_n && input_beat && s_axis_tlast;
    output_last_q <= rst_n && output_beat && m_axis_tlast;
  end

  // Cover points, evaluated only on a job, a beat or an error
  always_ff @(posedge clk) begin
    if (rst_n && job_taken) begin
      c_editor_transparent : cover (job_mode == 2'd0);
      c_editor_mode_three : cover (job_mode == 2'd3);
      c_editor_insert_untagged : cover (job_mode == 2'd1 && !job_tagged);
      c_editor_update_tagged : cover (job_mode == 2'd1 && job_tagged);
      c_editor_strip_tagged : cover (job_mode == 2'd2 && job_tagged);
      c_editor_strip_untagged : cover (job_mode == 2'd2 && !job_tagged);
    end

    // Frame errors
    if (rst_n && (fcs_error || read_error || length_error)) begin
      c_editor_fcs_error : cover (fcs_error);
      c_editor_read_error : cover (read_error);
      c_editor_length_error : cover (length_error);
    end

    // Next frame in the cycle after a last beat
    if (rst_n && output_beat) begin
      c_editor_abort : cover (m_axis_tlast && m_axis_tuser);
      c_editor_back_to_back_output : cover (output_last_q);
    end
    if (rst_n && input_beat) begin
      c_editor_back_to_back_input : cover (input_last_q);
    end
  end

endmodule

bind cht_editor cht_cover_editor u_cover_ports (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_mode     (job.edit_mode),
    .job_tagged   (job.tag_present),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .fcs_error    (fcs_error),
    .read_error   (read_error),
    .length_error (length_error)
);

// =============================================================================
// Register file, APB side
// =============================================================================

module cht_cover_regs_apb #(
    parameter int          PORTS  = 16,
    parameter logic [15:0] TABLES = 16'h0021
) (
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        rst_n,
    input logic        init_done
);

  // Register map of the specification, word addresses only
  function automatic logic mapped(logic [15:0] address);
    if (address <= 16'h0034) return address != 16'h001C;
    if (address >= 16'h0040 && address <= 16'h0058) return 1'b1;
    if (address >= 16'h0060 && address <= 16'h0068) return 1'b1;
    if (address >= 16'h0080 && address <= 16'h009C) return 1'b1;
    if (address >= 16'h0100 && address < 16'h0130) return 1'b1;
    if (address >= 16'h0200 && address < 16'h0200 + 16'(16 * PORTS)) return address[3:2] != 2'd3;
    if (address >= 16'h1000 && address < 16'h1000 + 16'(32 * PORTS)) return address[4:2] <= 3'd5;
    if (address >= 16'h2000 && address < 16'h2020) return 1'b1;
    if (address >= 16'h2040 && address < 16'h2040 + 16'(4 * PORTS)) return 1'b1;
    return address == 16'h2080 || address == 16'h2084;
  endfunction

  function automatic logic read_only(logic [15:0] address);
    return address <= 16'h0014 || (address >= 16'h0040 && address <= 16'h0058)
        || address == 16'h009C;
  endfunction

  function automatic logic threshold(logic [15:0] address);
    return (address >= 16'h2000 && address < 16'h2020)
        || (address >= 16'h2040 && address < 16'h2040 + 16'(4 * PORTS))
        || address == 16'h2080 || address == 16'h2084;
  endfunction

  function automatic logic bad_value(logic [15:0] address, logic [31:0] data);
    if (address == 16'h0024) return data[15:0] == '0;
    if (address == 16'h0080) return !TABLES[data[3:0]];
    if (address >= 16'h1000 && address < 16'h1000 + 16'(32 * PORTS) && address[4:2] == 3'd0)
      return data[1:0] == 2'd3;
    return 1'b0;
  endfunction

  // Core state seen on pclk, as the core clock is unrelated
  logic rst_q1 = 1'b0;
  logic rst_q2 = 1'b0;
  logic presetn_q1 = 1'b0;
  logic presetn_q2 = 1'b0;
  logic access_q = 1'b0;
  logic down_seen = 1'b0;

  logic core_down;
  logic access;
  logic access_start;
  logic error;

  assign core_down    = !rst_n || !init_done;
  assign access       = psel && penable;
  assign access_start = access && !access_q;
  assign error        = access && pready && pslverr;

  always_ff @(posedge pclk) begin
    rst_q1     <= rst_n;
    rst_q2     <= rst_q1;
    presetn_q1 <= presetn;
    presetn_q2 <= presetn_q1;
    access_q   <= presetn && access && !pready;
    down_seen  <= (psel && !penable) ? core_down : (down_seen || core_down);
  end

  // Causes of PSLVERR, decoded only on an error response
  always_ff @(posedge pclk) begin
    if (presetn && error) begin : error_response
      logic core_error;
      logic clean;
      logic full_write;
      core_error = !down_seen && !core_down;
      clean      = core_error && paddr[1:0] == 2'b00 && mapped(paddr);
      full_write = pwrite && pstrb == 4'hF;
      c_regs_error_core_down : cover (down_seen || core_down);
      c_regs_error_misaligned : cover (core_error && paddr[1:0] != 2'b00);
      c_regs_error_unmapped : cover (core_error && paddr[1:0] == 2'b00 && !mapped(paddr));
      c_regs_error_partial_write : cover (clean && pwrite && pstrb != 4'hF);
      c_regs_error_read_only : cover (clean && full_write && read_only(paddr));
      c_regs_error_bad_value : cover (clean && full_write && bad_value(paddr, pwdata));
      c_regs_error_not_idle : cover (clean && full_write && paddr == 16'h0030 && pwdata[0]);
      c_regs_error_swap_command : cover (
          clean && full_write && paddr == 16'h0030 && pwdata[2] && !pwdata[0]);
      c_regs_error_swap_threshold : cover (clean && (!pwrite || pstrb == 4'hF) && threshold(paddr));
      c_regs_error_swap_table : cover (clean && full_write && paddr == 16'h0098);
    end
  end

  // Reset edges keep their sampled values, because the resets are driven
  // apart from the clock edges
  // Access phase starting just after a reset, within two pclk edges of it
  c_regs_access_after_core_reset :
  cover property (@(posedge pclk) disable iff (!presetn)
    access_start && rst_n && !(rst_q1 && rst_q2));

  c_regs_access_after_apb_reset :
  cover property (@(posedge pclk) access_start && presetn && !(presetn_q1 && presetn_q2));

  // Each reset alone during a transfer
  c_regs_core_reset_in_transfer :
  cover property (@(posedge pclk) presetn && psel && rst_q1 && !rst_n);

  c_regs_apb_reset_in_transfer :
  cover property (@(posedge pclk) rst_n && psel && presetn_q1 && !presetn);

endmodule

bind cht_regs cht_cover_regs_apb #(
    .PORTS (CFG.ports),
    .TABLES(TABLES)
) u_cover_apb (
    .pclk     (pclk),
    .presetn  (presetn),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .pslverr  (pslverr),
    .rst_n    (rst_n),
    .init_done(status.init_done)
);

// =============================================================================
// Register file, core side
// =============================================================================

module cht_cover_regs_core #(
    parameter logic [15:0] BANKED = 16'h00D7
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic        swap,
    input logic        swap_pending,
    input logic        table_valid,
    input logic [ 3:0] table_id
);

  logic pending_q = 1'b0;

  always_ff @(posedge clk) pending_q <= rst_n && swap_pending;

  // Swap phases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_regs_swap_flip : cover (swap);
      c_regs_swap_done : cover (pending_q && !swap_pending);
    end

    // A swap write held by a table operation, sampled across the clocks
    if (rst_n && table_valid) begin
      c_regs_swap_waits_table : cover (psel && pwrite && paddr == 16'h0030 && pwdata[2]);
      c_regs_table_in_swap : cover (swap_pending && !BANKED[table_id]);
    end
  end

endmodule

bind cht_regs cht_cover_regs_core #(
    .BANKED(BANKED)
) u_cover_core (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .swap        (ctl.swap),
    .swap_pending(status.swap_pending),
    .table_valid (tbl_req.valid),
    .table_id    (tbl_req.table_id)
);

// =============================================================================
// Statistics
// =============================================================================

module cht_cover_stats #(
    parameter int STREAMS = 4096,
    parameter int INDEX_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               admit_valid,
    input logic               admitted,
    input logic               admit_stream_valid,
    input logic [       11:0] admit_stream,
    input logic               admit_shaped,
    input logic               admit_marked,
    input logic [        9:0] admit_sq,
    input logic               drop_valid,
    input logic               drop_stream_valid,
    input logic [       11:0] drop_stream,
    input logic               release_valid,
    input logic [        9:0] release_sq,
    input logic               late_valid,
    input logic [        9:0] late_sq,
    input logic               recheck_valid,
    input logic [        9:0] recheck_sq,
    input logic               job_valid,
    input logic [        3:0] job_port,
    input logic [        2:0] job_class,
    input logic               table_valid,
    input logic               table_write,
    input logic [        3:0] table_id,
    input logic [INDEX_W-1:0] table_index
);

  logic admit_count;
  logic enqueue_count;
  logic drop_count;

  assign admit_count = admit_valid && admitted && admit_stream_valid && 32'(admit_stream) < STREAMS;
  assign enqueue_count = admit_valid && admitted && admit_shaped;
  assign drop_count = drop_valid && drop_stream_valid && 32'(drop_stream) < STREAMS;

  always_ff @(posedge clk) begin
    // Counter updates
    if (rst_n) begin
      c_stats_admitted : cover (admit_count);
      c_stats_marked : cover (admit_count && admit_marked);
      c_stats_dropped : cover (drop_count);
      c_stats_enqueued : cover (enqueue_count);
      c_stats_released : cover (release_valid);
      c_stats_late : cover (late_valid);
      c_stats_recheck : cover (recheck_valid);
      c_stats_dequeued : cover (job_valid);
    end

    // Read window open on the entry that counts
    if (rst_n && table_valid && !table_write) begin
      c_stats_read_meets_admit : cover (
          table_id == 4'd8
          && ((admit_count && 32'(admit_stream) == 32'(table_index))
              || (drop_count && 32'(drop_stream) == 32'(table_index))));
      c_stats_read_meets_sq : cover (
          table_id == 4'd9
          && ((enqueue_count && 32'(admit_sq) == 32'(table_index))
              || (release_valid && 32'(release_sq) == 32'(table_index))
              || (late_valid && 32'(late_sq) == 32'(table_index))
              || (recheck_valid && 32'(recheck_sq) == 32'(table_index))));
      c_stats_read_meets_tq : cover (
          table_id == 4'd10 && job_valid
          && 32'(job_port) * 8 + 32'(job_class) == 32'(table_index));
    end
  end

endmodule

bind cht_stats cht_cover_stats #(
    .STREAMS(CFG.streams),
    .INDEX_W($bits(tbl_req.index))
) u_cover_ports (
    .clk               (clk),
    .rst_n             (rst_n),
    .admit_valid       (admit_valid),
    .admitted          (admit.admitted),
    .admit_stream_valid(admit.stream_valid),
    .admit_stream      (12'(admit.stream)),
    .admit_shaped      (admit.shaped),
    .admit_marked      (admit.marked),
    .admit_sq          (10'(admit.sq)),
    .drop_valid        (drop_valid),
    .drop_stream_valid (drop.stream_valid),
    .drop_stream       (12'(drop.stream)),
    .release_valid     (release_valid),
    .release_sq        (10'(release_sq)),
    .late_valid        (late_valid),
    .late_sq           (10'(late_sq)),
    .recheck_valid     (recheck_valid),
    .recheck_sq        (10'(recheck_sq)),
    .job_valid         (job_valid),
    .job_port          (4'(job.port)),
    .job_class         (3'(job.traffic_class)),
    .table_valid       (tbl_req.valid),
    .table_write       (tbl_req.write),
    .table_id          (tbl_req.table_id),
    .table_index       (tbl_req.index)
);

// =============================================================================
// Top level
// =============================================================================

module cht_cover_ports_top (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic frames_queued,
    input logic descriptor_taken,
    input logic swap,
    input logic swap_pending
);

  logic rst_q = 1'b0;
  logic presetn_q = 1'b0;
  logic queued_q = 1'b0;
  logic pending_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    presetn_q <= presetn;
    queued_q  <= rst_n && frames_queued;
    pending_q <= rst_n && swap_pending;
  end

  // Swap phases with frames queued for transmission
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_top_swap_flip_queued : cover (swap && frames_queued);
      c_top_swap_pending_intake : cover (swap_pending && descriptor_taken);
      c_top_swap_done_queued : cover (pending_q && !swap_pending && frames_queued);
    end
  end

  // One reset while the other stays high, on sampled values because the
  // resets are driven apart from the clock edges
  c_top_core_reset_alone :
  cover property (@(posedge clk) rst_q && !rst_n && presetn && queued_q);

  c_top_apb_reset_alone :
  cover property (@(posedge clk) presetn_q && !presetn && rst_n && frames_queued);

endmodule

bind cht_tm cht_cover_ports_top u_cover_ports (
    .clk             (clk),
    .rst_n           (rst_n),
    .presetn         (presetn),
    .frames_queued   (|tq_nonempty),
    .descriptor_taken(desc_valid && desc_ready),
    .swap            (ctl.swap),
    .swap_pending    (status.swap_pending)
);
