// =============================================================================
// cht_regs.sv : register file with APB4 slave and clock crossing
// =============================================================================

module cht_regs
  import cht_pkg::*;
#(
    parameter cht_cfg_t    CFG    = CHT_LARGE,
    parameter logic [15:0] TABLES = 16'h0021,
    parameter logic [15:0] BANKED = 16'h00D7
) (
    // APB4, pclk domain
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Core, clk domain
    input  logic         clk,
    input  logic         rst_n,
    output cht_csr_t     csr,
    output cht_ctl_t     ctl,
    output cht_tbl_req_t tbl_req,
    input  cht_tbl_rsp_t tbl_rsp,
    input  cht_status_t  status,
    output logic         irq
);

  logic                    req;
  logic                    req_sync;
  logic [  APB_ADDR_W-1:0] req_addr;
  logic [  APB_DATA_W-1:0] req_wdata;
  logic                    req_write;
  logic [APB_DATA_W/8-1:0] req_strb;
  logic                    ack;
  logic                    ack_sync;
  logic                    core_alive;
  logic                    core_alive_sync;
  logic [  APB_DATA_W-1:0] rsp_rdata;
  logic                    rsp_err;

  // pprot carries no meaning for this block
  logic                    unused_pprot;
  assign unused_pprot = ^pprot;

  // ===========================================================================
  // APB side
  // ===========================================================================

  cht_regs_apb u_apb (
      .pclk           (pclk),
      .presetn        (presetn),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .req            (req),
      .req_addr       (req_addr),
      .req_wdata      (req_wdata),
      .req_write      (req_write),
      .req_strb       (req_strb),
      .ack_sync       (ack_sync),
      .core_alive_sync(core_alive_sync),
      .rsp_rdata      (rsp_rdata),
      .rsp_err        (rsp_err)
  );

  // ===========================================================================
  // Crossing
  // ===========================================================================

  cht_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req),
      .q    (req_sync)
  );

  cht_sync #(
      .WIDTH(2)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    ({core_alive, ack}),
      .q    ({core_alive_sync, ack_sync})
  );

  // ===========================================================================
  // Core side
  // ===========================================================================

  cht_regs_core #(
      .CFG   (CFG),
      .TABLES(TABLES),
      .BANKED(BANKED)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_sync  (req_sync),
      .req_addr  (req_addr),
      .req_wdata (req_wdata),
      .req_write (req_write),
      .req_strb  (req_strb),
      .ack       (ack),
      .core_alive(core_alive),
      .rsp_rdata (rsp_rdata),
      .rsp_err   (rsp_err),
      .csr       (csr),
      .ctl       (ctl),
      .tbl_req   (tbl_req),
      .tbl_rsp   (tbl_rsp),
      .status    (status),
      .irq       (irq)
  );

endmodule
