// =============================================================================
// cht_ram_1r1w_mask_tiles.sv : masked register file tiled from ASAP7 macros
// =============================================================================

module cht_ram_1r1w_mask_tiles #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] rdata,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic [ WIDTH-1:0] wdata
);

  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ===========================================================================
  // Tiles
  // ===========================================================================

  logic [COLUMNS*TILE_WIDTH-1:0]                         wide_wdata;
  logic [COLUMNS*TILE_WIDTH-1:0]                         wide_mask;
  logic [              ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] row_rdata;
  logic [             ROW_W-1:0]                         read_row_select;
  logic [             ROW_W-1:0]                         write_row_select;
  logic [             ROW_W-1:0]                         read_row;
  logic [       TILE_ADDR_W-1:0]                         tile_read_address;
  logic [       TILE_ADDR_W-1:0]                         tile_write_address;

  assign tile_read_address = TILE_ADDR_W'(read_address[ADDR_W-1:0]);
  assign tile_write_address = TILE_ADDR_W'(write_address[ADDR_W-1:0]);

  assign wide_wdata = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};
  assign wide_mask = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, write_mask};

  if (ROWS > 1) begin : g_row
    assign read_row_select  = read_address[ADDR_W-1:TILE_ADDR_W];
    assign write_row_select = write_address[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign read_row_select  = '0;
    assign write_row_select = '0;
  end

  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_rows
    for (genvar column = 0; column < COLUMNS; column++) begin : g_columns
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_enable && read_row_select == ROW_W'(row_index)),
          .raddr_in (tile_read_address),
          .rdata_out(row_rdata[row_index][column*TILE_WIDTH+:TILE_WIDTH]),
          .wen_in   (write_enable && write_row_select == ROW_W'(row_index)),
          .waddr_in (tile_write_address),
          .wdata_in (wide_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in (wide_mask[column*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // ===========================================================================
  // Read row
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row <= read_row_select;
    end
  end

  assign rdata = row_rdata[read_row][WIDTH-1:0];

endmodule
