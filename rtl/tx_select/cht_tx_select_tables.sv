// =============================================================================
// cht_tx_select_tables.sv : shaper and gate tables, gate list RAM
// =============================================================================

module cht_tx_select_tables
  import cht_pkg::*;
  import cht_tx_select_pkg::*;
#(
    parameter  cht_cfg_t CFG         = CHT_LARGE,
    localparam int       PORTS       = CFG.ports,
    localparam int       NUM_TQ      = tx_queues(CFG),
    localparam int       LIST_DEPTH  = PORTS * 2 * GATE_ENTRIES,
    localparam int       LIST_ADDR_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic active_bank,
    input logic next_active_bank,

    // Table bus
    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp,

    // Configuration in use
    output shaper_entry_t  [NUM_TQ-1:0]            shaper,
    output gate_schedule_t [       1:0][PORTS-1:0] schedule,
    output gate_timing_t   [       1:0][PORTS-1:0] timing,

    // List fetches
    output logic                          fetch_slot,
    input  logic                          fetch_valid,
    input  logic        [LIST_ADDR_W-1:0] fetch_address,
    output gate_entry_t                   fetch_data
);

  localparam int PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int CLASS_INDEX_W = $clog2(NUM_TQ);
  localparam int DONE_STAGE = 3;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  // The shaper table is held as an active and a shadow copy rather than as
  // bank 0 and bank 1, and the two are exchanged at a swap. Selection, credits
  // and deficits then read flip-flops with no bank multiplexer in front.
  shaper_entry_t  [NUM_TQ-1:0]            shaper_active;
  shaper_entry_t  [NUM_TQ-1:0]            shaper_shadow;
  gate_schedule_t [       1:0][PORTS-1:0] schedule_bank;
  gate_timing_t   [       1:0][PORTS-1:0] timing_bank;

  assign shaper   = shaper_active;
  assign schedule = schedule_bank;
  assign timing   = timing_bank;

  // ===========================================================================
  // Request decode
  // ===========================================================================

  typedef enum logic [2:0] {
    TARGET_NONE,
    TARGET_SHAPER,
    TARGET_ENTRY,
    TARGET_SCHEDULE,
    TARGET_TIMING
  } target_e;

  logic          [              1:0] stage;
  logic                              phase;
  logic                              mine;
  logic                              taken;
  target_e                           target;
  logic          [CLASS_INDEX_W-1:0] class_index;
  logic          [ PORT_INDEX_W-1:0] port_index;
  logic          [              4:0] slot;
  logic                              write_q;
  logic          [   TBL_DATA_W-1:0] rdata_q;
  logic                              entry_wait;
  logic                              table_access;
  logic                              table_read_q;
  logic          [  LIST_ADDR_W-1:0] table_address;
  logic          [  LIST_ADDR_W-1:0] table_address_q;
  /* verilator lint_off UNUSEDSIGNAL */  // no field reaches bit 112
  logic          [   TBL_DATA_W-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              swap;
  logic                              active_write;
  logic                              shadow_write;
  shaper_entry_t                     shaper_wdata;

  logic                              ram_enable;
  logic                              ram_write;
  logic          [  LIST_ADDR_W-1:0] ram_address;
  gate_entry_t                       ram_wdata;

  assign mine = tbl_req.valid && (tbl_req.table_id == TBL_SHAPER || tbl_req.table_id == TBL_GATE);
  assign taken = mine && stage == '0;
  assign wdata = tbl_req.wdata;
  assign class_index = tbl_req.index[CLASS_INDEX_W-1:0];
  assign port_index = tbl_req.index[5+:PORT_INDEX_W];
  assign slot = tbl_req.index[4:0];

  always_comb begin
    target = TARGET_NONE;
    if (tbl_req.table_id == TBL_SHAPER) begin
      if (32'(tbl_req.index) < NUM_TQ) target = TARGET_SHAPER;
    end else if (32'(tbl_req.index) < PORTS * GATE_SLOTS) begin
      if (32'(slot) < GATE_ENTRIES) target = TARGET_ENTRY;
      else if (32'(slot) == GATE_SCHEDULE_SLOT) target = TARGET_SCHEDULE;
      else if (32'(slot) == GATE_TIMING_SLOT) target = TARGET_TIMING;
    end
  end

  // A single port has no port bits in the list address
  assign table_address = LIST_ADDR_W'({port_index, tbl_req.bank, slot[GATE_INDEX_W-1:0]});

  assign swap = next_active_bank != active_bank;
  assign active_write = taken && tbl_req.write && target == TARGET_SHAPER
      && tbl_req.bank == next_active_bank;
  assign shadow_write = taken && tbl_req.write && target == TARGET_SHAPER
      && tbl_req.bank != next_active_bank;

  always_comb begin
    shaper_wdata.algorithm   = wdata[1:0];
    shaper_wdata.preemptable = wdata[2];
    shaper_wdata.idle_slope  = wdata[32+:SLOPE_W];
    shaper_wdata.hi_credit   = wdata[64+:CREDIT_LIMIT_W];
    shaper_wdata.lo_credit   = wdata[80+:CREDIT_LIMIT_W];
    shaper_wdata.quantum     = wdata[96+:QUANTUM_W];
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  // The list RAM takes fetches when phase is 0 and table accesses when it
  // is 1, so the two never meet on the RAM.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage        <= '0;
      phase        <= 1'b0;
      entry_wait   <= 1'b0;
      table_read_q <= 1'b0;
    end else begin
      phase        <= !phase;
      table_read_q <= table_access && !ram_write;
      entry_wait   <= taken && target == TARGET_ENTRY && !phase;
      if (taken) begin
        stage <= 2'd1;
      end else if (stage == 2'(DONE_STAGE)) begin
        stage <= '0;
      end else if (stage != '0) begin
        stage <= stage + 1'b1;
      end
    end
  end

  assign fetch_slot   = !phase;
  assign table_access = (taken && target == TARGET_ENTRY && phase) || entry_wait;

  always_ff @(posedge clk) begin
    if (taken) begin
      write_q         <= tbl_req.write;
      table_address_q <= table_address;
    end
  end

  // ===========================================================================
  // Register writes and reads
  // ===========================================================================

  // Shaper copies
  // A write lands after the exchange, in the copy that holds its bank from
  // the next cycle on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_TQ; queue++) begin
        shaper_active[queue] <= '0;
        shaper_shadow[queue] <= '0;
      end
    end else begin
      if (swap) begin
        shaper_active <= shaper_shadow;
        shaper_shadow <= shaper_active;
      end
      if (active_write) shaper_active[class_index] <= shaper_wdata;
      if (shadow_write) shaper_shadow[class_index] <= shaper_wdata;
    end
  end

  // Gate schedule and timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        schedule_bank[bank] <= '0;
        for (int port = 0; port < PORTS; port++) begin
          timing_bank[bank][port].hold_mask    <= '1;
          timing_bank[bank][port].lead         <= '0;
          timing_bank[bank][port].ns_per_byte  <= default_ns_per_byte(CFG.line_rate_mbps);
          timing_bank[bank][port].bytes_per_ns <= default_bytes_per_ns(CFG.line_rate_mbps);
        end
      end
    end else if (taken && tbl_req.write) begin
      case (target)
        TARGET_SCHEDULE: begin
          schedule_bank[tbl_req.bank][port_index].base_time   <= wdata[0+:SYNC_W];
          schedule_bank[tbl_req.bank][port_index].cycle_time  <= wdata[64+:INTERVAL_W];
          schedule_bank[tbl_req.bank][port_index].last_entry  <= wdata[96+:GATE_INDEX_W];
          schedule_bank[tbl_req.bank][port_index].list_enable <= wdata[100];
        end
        TARGET_TIMING: begin
          timing_bank[tbl_req.bank][port_index].hold_mask    <= wdata[0+:MASK_W];
          timing_bank[tbl_req.bank][port_index].lead         <= wdata[32+:LEAD_W];
          timing_bank[tbl_req.bank][port_index].ns_per_byte  <= wdata[64+:NS_PER_BYTE_W];
          timing_bank[tbl_req.bank][port_index].bytes_per_ns <= wdata[96+:BYTES_PER_NS_W];
        end
        default: ;
      endcase
    end
  end

  shaper_entry_t  read_shaper;
  gate_schedule_t read_schedule;
  gate_timing_t   read_timing;
  gate_entry_t    list_rdata;

  assign read_shaper = (tbl_req.bank == active_bank) ? shaper_active[class_index]
                                                     : shaper_shadow[class_index];
  assign read_schedule = schedule_bank[tbl_req.bank][port_index];
  assign read_timing = timing_bank[tbl_req.bank][port_index];

  always_ff @(posedge clk) begin
    if (taken) begin
      rdata_q <= '0;
      case (target)
        TARGET_SHAPER: begin
          rdata_q[1:0]                <= read_shaper.algorithm;
          rdata_q[2]                  <= read_shaper.preemptable;
          rdata_q[32+:SLOPE_W]        <= read_shaper.idle_slope;
          rdata_q[64+:CREDIT_LIMIT_W] <= read_shaper.hi_credit;
          rdata_q[80+:CREDIT_LIMIT_W] <= read_shaper.lo_credit;
          rdata_q[96+:QUANTUM_W]      <= read_shaper.quantum;
        end
        TARGET_SCHEDULE: begin
          rdata_q[0+:SYNC_W]        <= read_schedule.base_time;
          rdata_q[64+:INTERVAL_W]   <= read_schedule.cycle_time;
          rdata_q[96+:GATE_INDEX_W] <= read_schedule.last_entry;
          rdata_q[100]              <= read_schedule.list_enable;
        end
        TARGET_TIMING: begin
          rdata_q[0+:MASK_W]          <= read_timing.hold_mask;
          rdata_q[32+:LEAD_W]         <= read_timing.lead;
          rdata_q[64+:NS_PER_BYTE_W]  <= read_timing.ns_per_byte;
          rdata_q[96+:BYTES_PER_NS_W] <= read_timing.bytes_per_ns;
        end
        default: ;
      endcase
    end else if (table_read_q) begin
      rdata_q                 <= '0;
      rdata_q[0+:MASK_W]      <= list_rdata.mask;
      rdata_q[MASK_W]         <= list_rdata.hold;
      rdata_q[32+:INTERVAL_W] <= list_rdata.interval;
    end
  end

  always_comb begin
    tbl_rsp      = '0;
    tbl_rsp.done = stage == 2'(DONE_STAGE);
    if (tbl_rsp.done && !write_q) tbl_rsp.rdata = rdata_q;
  end

  // ===========================================================================
  // List RAM
  // ===========================================================================

  always_comb begin
    ram_enable         = 1'b0;
    ram_write          = 1'b0;
    ram_address        = fetch_address;
    ram_wdata.mask     = wdata[0+:MASK_W];
    ram_wdata.hold     = wdata[MASK_W];
    ram_wdata.interval = wdata[32+:INTERVAL_W];
    if (table_access) begin
      ram_enable  = 1'b1;
      ram_write   = entry_wait ? write_q : tbl_req.write;
      ram_address = entry_wait ? table_address_q : table_address;
    end else if (fetch_slot && fetch_valid) begin
      ram_enable = 1'b1;
    end
  end

  cht_ram_1rw #(
      .DEPTH(LIST_DEPTH),
      .WIDTH($bits(gate_entry_t))
  ) u_list_ram (
      .clk    (clk),
      .enable (ram_enable),
      .write  (ram_write),
      .address(ram_address),
      .wdata  (ram_wdata),
      .rdata  (list_rdata)
  );

  assign fetch_data = list_rdata;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_fetch_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> fetch_slot);

  a_table_access_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) table_access |-> !fetch_slot);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) stage != '0 |-> tbl_req.valid && mine);

  a_done_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> ##3 tbl_rsp.done);

  logic                              active_write_q;
  logic          [CLASS_INDEX_W-1:0] written_class_q;
  shaper_entry_t                     written_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_write_q <= 1'b0;
    end else begin
      active_write_q <= active_write;
    end
  end

  always_ff @(posedge clk) begin
    written_class_q <= class_index;
    written_entry_q <= shaper_wdata;
  end

  a_shaper_write_applies :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_write_q |-> shaper[written_class_q] == written_entry_q);
`endif

endmodule
