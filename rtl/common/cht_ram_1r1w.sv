// =============================================================================
// cht_ram_1r1w.sv : two-port register file wrapper, one read and one write
// =============================================================================

module cht_ram_1r1w #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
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

  // A read and a write of one address in one cycle return the old data, so
  // callers forward the write themselves. Read data holds until the next read.

`ifdef SYNTHESIS
  localparam int MACRO_LIMIT_BITS = 4096;

  if (DEPTH * WIDTH > MACRO_LIMIT_BITS) begin : g_macro
    cht_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .rdata        (rdata),
        .write_enable (write_enable),
        .write_address(write_address),
        .wdata        (wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= wdata;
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

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= wdata;
    end
    if (read_enable) begin
      rdata <= memory[read_address];
    end
  end

  a_read_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);
`endif

endmodule
