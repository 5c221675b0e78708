// =============================================================================
// cht_regs_apb.sv : APB4 slave and pclk half of the handshake
// =============================================================================

module cht_regs_apb
  import cht_pkg::*;
(
    input logic pclk,
    input logic presetn,

    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Request toward the core, payload held while req is high
    output logic                    req,
    output logic [  APB_ADDR_W-1:0] req_addr,
    output logic [  APB_DATA_W-1:0] req_wdata,
    output logic                    req_write,
    output logic [APB_DATA_W/8-1:0] req_strb,

    // Answer from the core, synchronized control bits
    input logic                  ack_sync,
    input logic                  core_alive_sync,
    input logic [APB_DATA_W-1:0] rsp_rdata,
    input logic                  rsp_err
);

  typedef enum logic {
    ST_IDLE,
    ST_WAIT_ACK
  } state_e;

  state_e       state;
  logic   [1:0] settle;
  logic         access;
  logic         start;
  logic         finish_core;
  logic         finish_error;

  // ===========================================================================
  // Transfer control
  // ===========================================================================

  // The synchronizers restart from 0 at presetn, so no decision is taken
  // until they have refilled. A transfer right after an APB reset would
  // otherwise see the core as absent and fail.
  assign access = psel && penable && !pready && settle[1];

  // A new request waits until the previous acknowledge has dropped
  assign start = (state == ST_IDLE) && access && core_alive_sync && !ack_sync;
  assign finish_core = (state == ST_WAIT_ACK) && ack_sync;
  assign finish_error = !core_alive_sync && !finish_core &&
                        (((state == ST_IDLE) && access) || (state == ST_WAIT_ACK));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      settle <= '0;
    end else begin
      settle <= {settle[0], 1'b1};
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state   <= ST_IDLE;
      req     <= 1'b0;
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;

      if (start) begin
        state <= ST_WAIT_ACK;
        req   <= 1'b1;
      end

      if (finish_core) begin
        state   <= ST_IDLE;
        req     <= 1'b0;
        pready  <= 1'b1;
        pslverr <= rsp_err;
        prdata  <= rsp_rdata;
      end else if (finish_error) begin
        state   <= ST_IDLE;
        req     <= 1'b0;
        pready  <= 1'b1;
        pslverr <= 1'b1;
        prdata  <= '0;
      end
    end
  end

  // Payload keeps its value through presetn, so a request the core samples
  // while the APB side is being reset still carries one whole access.
  always_ff @(posedge pclk) begin
    if (start) begin
      req_addr  <= paddr;
      req_wdata <= pwdata;
      req_write <= pwrite;
      req_strb  <= pstrb;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn) req && $past(
      req
  ) |-> $stable(
      req_addr
  ) && $stable(
      req_wdata
  ) && $stable(
      req_write
  ) && $stable(
      req_strb
  ));

  a_req_only_waiting :
  assert property (@(posedge pclk) disable iff (!presetn) req == (state == ST_WAIT_ACK));

  a_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);

  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);

  a_error_reads_zero :
  assert property (@(posedge pclk) disable iff (!presetn) pready && pslverr |-> prdata == '0);
`endif

endmodule
