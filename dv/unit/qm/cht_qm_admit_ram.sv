// =============================================================================
// cht_qm_admit_ram.sv : flip-flop stand-in for the tiled 1R1W register file
// =============================================================================

// Replaces the macro tiles in the four-state netlist of buffer admission,
// whose occupancy RAM holds no value that the bench reads
module cht_ram_1r1w_tiles #(
    parameter  int DEPTH  = 4096,
    parameter  int WIDTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] rdata,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= wdata;
    end
    if (read_enable) begin
      rdata <= memory[read_address];
    end
  end

endmodule
