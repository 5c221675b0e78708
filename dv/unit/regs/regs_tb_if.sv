// =============================================================================
// regs_tb_if.sv : register file testbench signal bundle
// =============================================================================

interface regs_tb_if
  import cht_pkg::*;
(
    input logic clk,
    input logic pclk
);

  logic                            rst_n;
  logic                            presetn;

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic         [  APB_ADDR_W-1:0] paddr;
  logic         [  APB_DATA_W-1:0] pwdata;
  logic         [APB_DATA_W/8-1:0] pstrb;
  logic         [             2:0] pprot;
  logic         [  APB_DATA_W-1:0] prdata;
  logic                            pready;
  logic                            pslverr;

  cht_csr_t                        csr;
  cht_ctl_t                        ctl;
  cht_tbl_req_t                    tbl_req;
  cht_tbl_rsp_t                    tbl_rsp;
  cht_status_t                     status;
  logic                            irq;

  // Swap tracking: pipeline events and gate banks driven by the testbench
  logic                            accept;
  logic         [             3:0] pass_valid;
  logic         [             3:0] pass_bank;
  logic         [             3:0] drop_valid;
  logic                            gate_hold;
  logic                            swap_pending;

endinterface
