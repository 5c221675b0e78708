// =============================================================================
// cht_regs_bank_props.sv : old bank closed to APB while a swap is pending
// =============================================================================

module cht_regs_bank_props
  import cht_pkg::*;
#(
    parameter cht_cfg_t        CFG    = CHT_SMALL,
    parameter logic     [15:0] TABLES = 16'h0FFF,
    parameter logic     [15:0] BANKED = 16'h00D7
) (
    input logic clk,
    input logic rst_n,

    input logic                    req_sync,
    input logic [  APB_ADDR_W-1:0] req_addr,
    input logic [  APB_DATA_W-1:0] req_wdata,
    input logic                    req_write,
    input logic [APB_DATA_W/8-1:0] req_strb,

    input cht_tbl_rsp_t tbl_rsp,
    input cht_status_t  status_in,
    input logic         pending_clear
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  // Formal-only initial value, the solver starts every other register free
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Swap tracking abstraction
  // ===========================================================================
  // swap_pending rises with ctl.swap, as cht_regs_swap raises it, and falls
  // at any later cycle the solver picks.

  cht_ctl_t     ctl;
  cht_csr_t     csr;
  cht_tbl_req_t tbl_req;
  cht_status_t  status;
  logic         pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (ctl.swap) begin
      pending <= 1'b1;
    end else if (pending_clear) begin
      pending <= 1'b0;
    end
  end

  always_comb begin
    status              = status_in;
    status.swap_pending = pending || ctl.swap;
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  logic                  ack;
  logic                  core_alive;
  logic [APB_DATA_W-1:0] rsp_rdata;
  logic                  rsp_err;
  logic                  irq;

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

  // ===========================================================================
  // Properties
  // ===========================================================================
  // While a swap is pending the old bank is the shadow bank. No request to a
  // banked table may be placed and the old buffer thresholds keep their value.

  logic            old_bank;
  logic            banked_request;
  logic            issued;
  logic            checked;
  logic            request_last;
  logic            done_last;
  logic            pending_last;
  logic            bank_last;
  cht_buffer_csr_t shadow_last;

  assign old_bank       = !csr.active_bank;
  assign banked_request = tbl_req.valid && BANKED[tbl_req.table_id];
  assign issued         = tbl_req.valid && (!request_last || done_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked      <= 1'b0;
      request_last <= 1'b0;
      done_last    <= 1'b0;
      pending_last <= 1'b0;
      bank_last    <= 1'b0;
    end else begin
      checked      <= 1'b1;
      request_last <= tbl_req.valid;
      done_last    <= tbl_rsp.done;
      pending_last <= status.swap_pending;
      bank_last    <= csr.active_bank;
    end
  end

  always_ff @(posedge clk) begin
    shadow_last <= csr.buffer[!csr.active_bank];
  end

  // A swap right after a banked write that was held for a while, as when the
  // swap waited for it
  logic [1:0] write_held;
  logic [1:0] since_write_done;
  logic       write_done_recent;

  assign write_done_recent = since_write_done != 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_held       <= '0;
      since_write_done <= 2'd3;
    end else begin
      if (banked_request && tbl_req.write && !tbl_rsp.done) begin
        write_held <= (write_held == 2'd3) ? write_held : write_held + 2'd1;
      end else begin
        write_held <= '0;
      end
      if (banked_request && tbl_req.write && tbl_rsp.done && write_held == 2'd3) begin
        since_write_done <= '0;
      end else if (since_write_done != 2'd3) begin
        since_write_done <= since_write_done + 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!(status.swap_pending && banked_request && issued));
      if (checked && pending_last && status.swap_pending && bank_last == csr.active_bank) begin
        assert (csr.buffer[old_bank] == shadow_last);
      end
    end
  end

`ifdef ACROSS_SWAPS
  // A swap waits for the table operation, so a request on the table bus
  // names the shadow bank for as long as it is held
  always_comb begin
    if (rst_n) begin
      assert (!(banked_request && (status.swap_pending || tbl_req.bank == csr.active_bank)));
    end
  end
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      cover (ctl.swap && write_done_recent);
      cover (checked && !status.swap_pending && bank_last == csr.active_bank &&
             csr.buffer[old_bank] != shadow_last);
    end
  end

endmodule
