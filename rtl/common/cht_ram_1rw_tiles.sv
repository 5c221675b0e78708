// =============================================================================
// cht_ram_1rw_tiles.sv : single-port RAM tiled from ASAP7 one-port macros
// =============================================================================

module cht_ram_1rw_tiles #(
    parameter  int DEPTH          = 16384,
    parameter  int WIDTH          = 64,
    parameter  int PERIPHERY_BITS = 8192,
    parameter  bit HOLD           = 1'b1,
    localparam int ADDR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================
  // Each tile is charged its bits plus PERIPHERY_BITS for its periphery, and
  // the cheapest macro wins. This keeps deep RAMs off a wide read multiplexer.
  // A larger charge favours fewer, larger macros.

  localparam int KINDS = 6;
  localparam int KIND_DEPTH[KINDS] = '{2048, 256, 256, 256, 128, 64};
  localparam int KIND_WIDTH[KINDS] = '{39, 256, 128, 64, 64, 256};

  function automatic int tiles_of(int kind);
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) *
           ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]);
  endfunction

  function automatic int cost_of(int kind);
    return tiles_of(kind) * (KIND_DEPTH[kind] * KIND_WIDTH[kind] + PERIPHERY_BITS);
  endfunction

  function automatic int best_kind();
    int best;
    best = 0;
    for (int kind = 1; kind < KINDS; kind++) begin
      if (cost_of(kind) < cost_of(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int KIND = best_kind();
  localparam int TILE_DEPTH = KIND_DEPTH[KIND];
  localparam int TILE_WIDTH = KIND_WIDTH[KIND];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ===========================================================================
  // Tiles
  // ===========================================================================

  logic [COLUMNS*TILE_WIDTH-1:0]                         wide_wdata;
  logic [              ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] row_rdata;
  logic [             ROW_W-1:0]                         row;
  logic [             ROW_W-1:0]                         read_row;
  logic                                                  read_done;
  logic [             WIDTH-1:0]                         held_rdata;
  logic [             WIDTH-1:0]                         fresh_rdata;

  assign wide_wdata = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

  if (ROWS > 1) begin : g_row
    assign row = address[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign row = '0;
  end

  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_rows
    for (genvar column = 0; column < COLUMNS; column++) begin : g_columns
      cht_ram_macro_1rw #(
          .KIND(KIND)
      ) u_macro (
          .clk    (clk),
          .enable (enable && row == ROW_W'(row_index)),
          .write  (write),
          .address(TILE_ADDR_W'(address)),
          .wdata  (wide_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
          .rdata  (row_rdata[row_index][column*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // ===========================================================================
  // Read data hold
  // ===========================================================================
  // Macro outputs are not defined after a cycle without a read, so the last
  // read word is kept in a register to keep the wrapper's contract.

  always_ff @(posedge clk) begin
    read_done <= enable && !write;
    if (enable && !write) begin
      read_row <= row;
    end
    if (read_done) begin
      held_rdata <= fresh_rdata;
    end
  end

  assign fresh_rdata = row_rdata[read_row][WIDTH-1:0];

  if (HOLD) begin : g_hold
    assign rdata = read_done ? fresh_rdata : held_rdata;
  end else begin : g_fresh
    assign rdata = fresh_rdata;
  end

endmodule
