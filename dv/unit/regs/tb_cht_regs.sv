// =============================================================================
// tb_cht_regs.sv : register file unit testbench top
// =============================================================================

`timescale 1ps / 1ps

module tb_cht_regs;

  import cht_pkg::*;
  import regs_env_pkg::*;

  localparam longint CYCLE_WATCHDOG = 4_000_000;

  int unsigned pclk_half_ps;
  int unsigned seed;
  string       test_name;
  longint      clk_cycles;

  logic        clk;
  logic        pclk;

  regs_tb_if bus (
      .clk (clk),
      .pclk(pclk)
  );

  cht_status_t                 dut_status;
  logic        [CFG.ports-1:0] gate_bank;

  // The swap tracker sits beside the register file, as at the top
  always_comb begin
    dut_status              = bus.status;
    dut_status.swap_pending = bus.swap_pending;
  end

  assign gate_bank = {CFG.ports{bus.gate_hold ^ bus.csr.active_bank}};

  cht_regs_swap #(
      .STAGES(4),
      .PORTS (CFG.ports)
  ) tracker (
      .clk         (clk),
      .rst_n       (bus.rst_n),
      .active_bank (bus.csr.active_bank),
      .swap        (bus.ctl.swap),
      .accept      (bus.accept),
      .pass_valid  (bus.pass_valid),
      .pass_bank   (bus.pass_bank),
      .drop_valid  (bus.drop_valid),
      .gate_bank   (gate_bank),
      .swap_pending(bus.swap_pending)
  );

  cht_regs #(
      .CFG(CFG)
  ) dut (
      .pclk   (pclk),
      .presetn(bus.presetn),
      .psel   (bus.psel),
      .penable(bus.penable),
      .pwrite (bus.pwrite),
      .paddr  (bus.paddr),
      .pwdata (bus.pwdata),
      .pstrb  (bus.pstrb),
      .pprot  (bus.pprot),
      .prdata (bus.prdata),
      .pready (bus.pready),
      .pslverr(bus.pslverr),
      .clk    (clk),
      .rst_n  (bus.rst_n),
      .csr    (bus.csr),
      .ctl    (bus.ctl),
      .tbl_req(bus.tbl_req),
      .tbl_rsp(bus.tbl_rsp),
      .status (dut_status),
      .irq    (bus.irq)
  );

  // ===========================================================================
  // Clocks and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  initial begin
    if (!$value$plusargs("pclk_ps=%d", pclk_half_ps)) pclk_half_ps = 7100;
    pclk_half_ps = pclk_half_ps / 2;
    pclk = 1'b0;
    #(377);
    forever #(pclk_half_ps) pclk = !pclk;
  end

  always @(posedge clk) begin
    clk_cycles++;
    if (clk_cycles > CYCLE_WATCHDOG) begin
      $display("TEST FAILED cycle watchdog after %0d clk cycles", clk_cycles);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    regs_env env;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));

    #1;
    env = new(bus, pclk_half_ps);
    env.run(test_name, seed);
    $finish;
  end

endmodule
