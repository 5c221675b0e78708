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

    // Clearing after reset, row r of every RAM in cycle r
    input logic                  init_active,
    input logic [CFG_ADDR_W-1:0] init_row,

    // Configuration read of an issued operation, address {bank, row}
    input  logic                            cfg_read,
    input  logic           [CFG_ADDR_W-1:0] cfg_address,
    output cht_meter_cfg_t                  cfg_rdata,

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

    // Ring write of one sum to the entries set in ring_write_entries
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
  logic               [CFG_ADDR_W-1:0] cfg_ram_address;
  cht_meter_general_t                  general_wdata;
  cht_meter_pair_t                     pair_wdata;
  cht_meter_general_t                  general_rdata;
  cht_meter_pair_t                     pair01_rdata;
  cht_meter_pair_t                     pair23_rdata;

  always_comb begin
    cfg_enable      = '0;
    cfg_write       = '0;
    cfg_ram_address = cfg_address;
    general_wdata   = table_general;
    pair_wdata      = table_pair;
    if (init_active) begin
      cfg_enable      = 3'b111;
      cfg_write       = 3'b111;
      cfg_ram_address = init_row;
      general_wdata   = '0;
      pair_wdata      = '0;
    end else if (table_enable) begin
      cfg_ram_address = table_address;
      for (int part = 0; part < 3; part++) begin
        cfg_enable[part] = (table_part == 2'(part));
        cfg_write[part]  = table_write && (table_part == 2'(part));
      end
    end else if (cfg_read) begin
      cfg_enable = 3'b111;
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
      .address(cfg_ram_address),
      .wdata  (general_wdata),
      .rdata  (general_rdata)
  );

  cht_ram_1rw #(
      .DEPTH(CFG.meters),
      .WIDTH(PAIR_W),
      .HOLD (1'b0)
  ) u_pair01 (
      .clk    (clk),
      .enable (cfg_enable[1]),
      .write  (cfg_write[1]),
      .address(cfg_ram_address),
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
      .address(cfg_ram_address),
      .wdata  (pair_wdata),
      .rdata  (pair23_rdata)
  );

  assign cfg_rdata.general   = general_rdata;
  assign cfg_rdata.window[0] = pair01_rdata.window[0];
  assign cfg_rdata.window[1] = pair01_rdata.window[1];
  assign cfg_rdata.window[2] = pair23_rdata.window[0];
  assign cfg_rdata.window[3] = pair23_rdata.window[1];

  assign table_general_rdata = general_rdata;
  assign table_pair01_rdata  = pair01_rdata;
  assign table_pair23_rdata  = pair23_rdata;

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

  logic                     ring_ram_write;
  logic  [       ROW_W-1:0] ring_write_address;
  logic  [RING_ENTRIES-1:0] ring_entries;
  sum_t                     ring_sum;
  ring_t                    ring_mask;
  ring_t                    ring_ram_wdata;

  always_comb begin
    ring_ram_write     = ring_write;
    ring_write_address = ring_write_row;
    ring_entries       = ring_write_entries;
    ring_sum           = ring_wdata;
    if (init_active) begin
      ring_ram_write     = (init_row < CFG_ADDR_W'(ROWS));
      ring_write_address = init_row[ROW_W-1:0];
      ring_entries       = '1;
      ring_sum           = '0;
    end
    for (int j = 0; j < RING_ENTRIES; j++) begin
      ring_mask[j]      = {SUM_W{ring_entries[j]}};
      ring_ram_wdata[j] = ring_sum;
    end
  end

  cht_ram_1r1w_mask #(
      .DEPTH(ROWS),
      .WIDTH(RING_ENTRIES * SUM_W)
  ) u_ring (
      .clk          (clk),
      .read_enable  (ring_read),
      .read_address (ring_read_row),
      .rdata        (ring_rdata),
      .write_enable (ring_ram_write),
      .write_address(ring_write_address),
      .write_mask   (ring_mask),
      .wdata        (ring_ram_wdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cfg_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_read && (table_enable || init_active)));

  a_state_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state_read && state_write) && !(init_active && (state_read || state_write)));

  a_ring_idle_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && (ring_read || ring_write)));

  a_table_part_stored :
  assert property (@(posedge clk) disable iff (!rst_n) table_enable |-> table_part != 2'd3);
`endif

endmodule
