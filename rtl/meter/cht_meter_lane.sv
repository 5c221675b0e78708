// =============================================================================
// cht_meter_lane.sv : configuration, state and ring RAMs of one lane
// =============================================================================

module cht_meter_lane
  import cht_pkg::*;
  import cht_meter_pkg::*;
#(
    parameter  cht_cfg_t CFG        = CHT_LARGE,
    localparam int       ROWS       = CFG.meters / 2,
    localparam int       ROW_W      = $clog2(ROWS),
    localparam int       CFG_ADDR_W = ROW_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Clearing after reset, row r of the configuration and state RAMs in
    // cycle r
    input logic                  init_active,
    input logic [CFG_ADDR_W-1:0] init_row,

    // General part read at issue, window parts read four cycles later,
    // address {bank, row}
    input  logic                                general_read,
    input  logic               [CFG_ADDR_W-1:0] general_address,
    output cht_meter_general_t                  general_rdata,
    input  logic                                window_read,
    input  logic               [CFG_ADDR_W-1:0] window_address,
    output cht_meter_window_t  [   WINDOWS-1:0] window_rdata,

    // Configuration access of the table window
    input  logic                                table_enable,
    input  logic                                table_write,
    input  logic               [           1:0] table_part,
    input  logic               [CFG_ADDR_W-1:0] table_address,
    input  cht_meter_general_t                  table_general,
    input  cht_meter_pair_t                     table_pair,
    output cht_meter_general_t                  table_general_rdata,
    output cht_meter_pair_t                     table_pair01_rdata,
    output cht_meter_pair_t                     table_pair23_rdata,

    input  logic                         state_read,
    input  logic             [ROW_W-1:0] state_read_row,
    input  logic                         state_write,
    input  logic             [ROW_W-1:0] state_write_row,
    input  cht_meter_state_t             state_wdata,
    output cht_meter_state_t             state_rdata,

    // Ring requests one cycle before the access, a write of one sum to the
    // entries set in ring_write_entries
    input  logic                     ring_read,
    input  logic  [       ROW_W-1:0] ring_read_row,
    input  logic                     ring_write,
    input  logic  [       ROW_W-1:0] ring_write_row,
    input  logic  [RING_ENTRIES-1:0] ring_write_entries,
    input  sum_t                     ring_wdata,
    output ring_t                    ring_rdata
);

  // ===========================================================================
  // Configuration RAMs, one per table part
  // ===========================================================================
  // Every RAM of the lane is read in the cycle before its word is taken, so
  // none of them holds its read data.

  logic               [           2:0] cfg_enable;
  logic               [           2:0] cfg_write;
  logic               [CFG_ADDR_W-1:0] general_ram_address;
  logic               [CFG_ADDR_W-1:0] pair_ram_address;
  cht_meter_general_t                  general_wdata;
  cht_meter_pair_t                     pair_wdata;
  cht_meter_general_t                  general_ram_rdata;
  cht_meter_pair_t                     pair01_rdata;
  cht_meter_pair_t                     pair23_rdata;

  always_comb begin
    cfg_enable          = '0;
    cfg_write           = '0;
    general_ram_address = general_address;
    pair_ram_address    = window_address;
    general_wdata       = table_general;
    pair_wdata          = table_pair;
    if (init_active) begin
      cfg_enable          = 3'b111;
      cfg_write           = 3'b111;
      general_ram_address = init_row;
      pair_ram_address    = init_row;
      general_wdata       = '0;
      pair_wdata          = '0;
    end else if (table_enable) begin
      general_ram_address = table_address;
      pair_ram_address    = table_address;
      for (int part = 0; part < 3; part++) begin
        cfg_enable[part] = (table_part == 2'(part));
        cfg_write[part]  = table_write && (table_part == 2'(part));
      end
    end else begin
      cfg_enable = {window_read, window_read, general_read};
    end
  end

  cht_ram_1rw #(
      .DEPTH(CFG.meters),
      .WIDTH(GENERAL_W),
      .HOLD (1'b0)
  ) u_general (
      .clk    (clk),
      .enable (cfg_enable[0]),
      .write  (cfg_write[0]),
      .address(general_ram_address),
      .wdata  (general_wdata),
      .rdata  (general_ram_rdata)
  );

  cht_ram_1rw #(
      .DEPTH(CFG.meters),
      .WIDTH(PAIR_W),
      .HOLD (1'b0)
  ) u_pair01 (
      .clk    (clk),
      .enable (cfg_enable[1]),
      .write  (cfg_write[1]),
      .address(pair_ram_address),
      .wdata  (pair_wdata),
      .rdata  (pair01_rdata)
  );

  cht_ram_1rw #(
      .DEPTH(CFG.meters),
      .WIDTH(PAIR_W),
      .HOLD (1'b0)
  ) u_pair23 (
      .clk    (clk),
      .enable (cfg_enable[2]),
      .write  (cfg_write[2]),
      .address(pair_ram_address),
      .wdata  (pair_wdata),
      .rdata  (pair23_rdata)
  );

  assign general_rdata = general_ram_rdata;
  assign window_rdata[0] = pair01_rdata.window[0];
  assign window_rdata[1] = pair01_rdata.window[1];
  assign window_rdata[2] = pair23_rdata.window[0];
  assign window_rdata[3] = pair23_rdata.window[1];

  assign table_general_rdata = general_ram_rdata;
  assign table_pair01_rdata = pair01_rdata;
  assign table_pair23_rdata = pair23_rdata;

  // ===========================================================================
  // State RAM
  // ===========================================================================

  localparam cht_meter_state_t STATE_EMPTY = '{epoch: '0, k: K_EMPTY, granule: '0, sum: '0};

  logic                         state_enable;
  logic                         state_ram_write;
  logic             [ROW_W-1:0] state_address;
  cht_meter_state_t             state_ram_wdata;

  always_comb begin
    state_enable    = state_read || state_write;
    state_ram_write = state_write;
    state_address   = state_write ? state_write_row : state_read_row;
    state_ram_wdata = state_wdata;
    if (init_active) begin
      state_enable    = (init_row < CFG_ADDR_W'(ROWS));
      state_ram_write = 1'b1;
      state_address   = init_row[ROW_W-1:0];
      state_ram_wdata = STATE_EMPTY;
    end
  end

  cht_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(STATE_W),
      .HOLD (1'b0)
  ) u_state (
      .clk    (clk),
      .enable (state_enable),
      .write  (state_ram_write),
      .address(state_address),
      .wdata  (state_ram_wdata),
      .rdata  (state_rdata)
  );

  // ===========================================================================
  // Ring RAM
  // ===========================================================================
  // The ring is split into blocks one register-file macro deep, and each
  // block takes its ports from flip-flops of its own. A mask or data bit then
  // drives the pins of one macro row only, so the loads before placement stay
  // small. Each copy is gated by its own request, because synthesis merges
  // flip-flops with equal inputs. The ring is never cleared, because the
  // state word after reset holds kS = 31 and the first check of a meter
  // rewrites every entry.

  localparam int MACRO_ROWS = 128;
  localparam int BLOCK_ROWS = (ROWS < MACRO_ROWS) ? ROWS : MACRO_ROWS;
  localparam int BLOCKS = ROWS / BLOCK_ROWS;
  localparam int BLOCK_ADDR_W = (BLOCK_ROWS > 1) ? $clog2(BLOCK_ROWS) : 1;
  localparam int BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  logic  [ BLOCKS-1:0]                   block_read;
  logic  [ BLOCKS-1:0][BLOCK_ADDR_W-1:0] block_read_address;
  logic  [ BLOCKS-1:0]                   block_write;
  logic  [ BLOCKS-1:0][BLOCK_ADDR_W-1:0] block_write_address;
  logic  [ BLOCKS-1:0][RING_ENTRIES-1:0] block_entries;
  sum_t  [ BLOCKS-1:0]                   block_sum;
  ring_t [ BLOCKS-1:0]                   block_rdata;
  logic  [BLOCK_W-1:0]                   request_read_block_q;
  logic  [BLOCK_W-1:0]                   read_block;
  logic  [BLOCK_W-1:0]                   request_read_block;
  logic  [BLOCK_W-1:0]                   request_write_block;

  if (BLOCKS > 1) begin : g_block_select
    assign request_read_block  = ring_read_row[ROW_W-1:ROW_W-BLOCK_W];
    assign request_write_block = ring_write_row[ROW_W-1:ROW_W-BLOCK_W];
  end else begin : g_one_block
    assign request_read_block  = '0;
    assign request_write_block = '0;
  end

  // Block ports
  logic [BLOCKS-1:0] request_read;
  logic [BLOCKS-1:0] request_write;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      request_read[block]  = ring_read && (request_read_block == BLOCK_W'(block));
      request_write[block] = ring_write && (request_write_block == BLOCK_W'(block));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_read  <= '0;
      block_write <= '0;
    end else begin
      block_read  <= request_read;
      block_write <= request_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < BLOCKS; block++) begin
      block_read_address[block]  <= BLOCK_ADDR_W'(ring_read_row) & {BLOCK_ADDR_W{request_read[block]}};
      block_write_address[block] <= BLOCK_ADDR_W'(ring_write_row)
                                  & {BLOCK_ADDR_W{request_write[block]}};
      block_entries[block] <= ring_write_entries & {RING_ENTRIES{request_write[block]}};
      block_sum[block] <= ring_wdata & {SUM_W{request_write[block]}};
    end
  end

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    ring_t mask;
    ring_t wdata;

    for (genvar entry = 0; entry < RING_ENTRIES; entry++) begin : g_entry
      assign mask[entry]  = {SUM_W{block_entries[block][entry]}};
      assign wdata[entry] = block_sum[block];
    end

    cht_ram_1r1w_mask #(
        .DEPTH(BLOCK_ROWS),
        .WIDTH(RING_ENTRIES * SUM_W)
    ) u_ring (
        .clk          (clk),
        .read_enable  (block_read[block]),
        .read_address (block_read_address[block]),
        .rdata        (block_rdata[block]),
        .write_enable (block_write[block]),
        .write_address(block_write_address[block]),
        .write_mask   (mask),
        .wdata        (wdata)
    );
  end

  // Read block, two cycles after its request
  always_ff @(posedge clk) begin
    request_read_block_q <= request_read_block;
    read_block           <= request_read_block_q;
  end

  assign ring_rdata = block_rdata[read_block];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cfg_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((general_read || window_read) && (table_enable || init_active)));

  a_state_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state_read && state_write) && !(init_active && (state_read || state_write)));

  a_ring_idle_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && (ring_read || ring_write)));

  a_table_part_stored :
  assert property (@(posedge clk) disable iff (!rst_n) table_enable |-> table_part != 2'd3);
`endif

endmodule
