// =============================================================================
// cht_ram_macro_1rw.sv : one ASAP7 one-port macro chosen by kind
// =============================================================================

module cht_ram_macro_1rw #(
    parameter int KIND = 0,
    localparam int DEPTH = (KIND == 0) ? 2048 : (KIND == 4) ? 128 : (KIND == 5) ? 64 : 256,
    localparam int WIDTH  = (KIND == 0) ? 39 : (KIND == 1) ? 256 : (KIND == 2) ? 128 :
                          (KIND == 5) ? 256 : 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  case (KIND)
    0: begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    1: begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    2: begin : g_256x128
      fakeram_256x128 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    3: begin : g_256x64
      fakeram_256x64 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(address),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endcase

endmodule
