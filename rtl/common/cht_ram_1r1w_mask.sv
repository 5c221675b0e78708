// =============================================================================
// cht_ram_1r1w_mask.sv : two-port register file wrapper with bit write mask
// =============================================================================

module cht_ram_1r1w_mask #(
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

  // Read data is valid only in the cycle after the read, as at the macro
  // pins, so no hold register is spent on wide rows. A read and a write of
  // one address in one cycle return the old data.

`ifdef SYNTHESIS
  localparam int MACRO_LIMIT_BITS = 4096;

  if (DEPTH * WIDTH > MACRO_LIMIT_BITS) begin : g_macro
    cht_ram_1r1w_mask_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .rdata        (rdata),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_mask   (write_mask),
        .wdata        (wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= (memory[write_address] & ~write_mask) | (wdata & write_mask);
      end
      if (read_enable) begin
        rdata <= memory[read_address];
      end
    end
  end
`else
  localparam int WORDS = (WIDTH + 31) / 32;

  typedef logic [WIDTH-1:0] contents_t[DEPTH];

  // Every word starts at its own value, drawn from the run's reset seed
  // (+verilator+seed+N) and the instance path.
  function automatic contents_t start_contents();
    contents_t contents;
    int        seed = 0;
    string     scope = $sformatf("%m");

    void'($value$plusargs("verilator+seed+%d", seed));
    foreach (scope[i]) seed = seed * 31 + int'(scope[i]);
    foreach (contents[i]) begin
      for (int k = 0; k < WORDS; k++) begin
        contents[i] = WIDTH'({contents[i], $random(seed)});
      end
    end
    return contents;
  endfunction

  /* verilator lint_off PROCASSINIT */
  logic [WIDTH-1:0] memory[DEPTH] = start_contents();
  /* verilator lint_on PROCASSINIT */

  // The output is inverted after a cycle without a read, so a caller that
  // relies on a held word reads a wrong one in simulation.
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= (memory[write_address] & ~write_mask) | (wdata & write_mask);
    end
    if (read_enable) begin
      rdata <= memory[read_address];
    end else begin
      rdata <= ~rdata;
    end
  end

  a_read_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);
`endif

endmodule
