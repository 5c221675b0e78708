// =============================================================================
// cht_ram_1rw.sv : single-port RAM wrapper, one read or write per cycle
// =============================================================================

module cht_ram_1rw #(
    parameter  int DEPTH          = 1024,
    parameter  int WIDTH          = 32,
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

  // Read data appears one cycle after the read and holds until the next read.
  // With HOLD at 0 it is valid only in the cycle after the read, which saves
  // the hold register of a macro-based RAM whose reader takes it at once.

`ifdef SYNTHESIS
  localparam int MACRO_LIMIT_BITS = 4096;

  if (DEPTH * WIDTH > MACRO_LIMIT_BITS) begin : g_macro
    cht_ram_1rw_tiles #(
        .DEPTH         (DEPTH),
        .WIDTH         (WIDTH),
        .PERIPHERY_BITS(PERIPHERY_BITS),
        .HOLD          (HOLD)
    ) u_tiles (
        .clk    (clk),
        .enable (enable),
        .write  (write),
        .address(address),
        .wdata  (wdata),
        .rdata  (rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= wdata;
      end
      if (enable && !write) begin
        rdata <= memory[address];
      end
    end
  end
`else
  localparam int WORDS = (WIDTH + 31) / 32;

  typedef logic [WIDTH-1:0] contents_t[DEPTH];

  // Every word starts at its own value, drawn from the run's reset seed
  // (+verilator+seed+N) and the instance path. Verilator's random reset alone
  // gives every element of an array one shared value, which hides a read of a
  // word that was never written.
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

  // Without HOLD the output is inverted after a cycle without a read, so a
  // reader that relies on a held word reads a wrong one in simulation
  always_ff @(posedge clk) begin
    if (enable && write) begin
      memory[address] <= wdata;
    end
    if (enable && !write) begin
      rdata <= memory[address];
    end else if (!HOLD) begin
      rdata <= ~rdata;
    end
  end

  a_address_in_range :
  assert property (@(posedge clk) enable |-> 32'(address) < DEPTH);
`endif

endmodule
