// =============================================================================
// cht_qm_free_list.sv : descriptor free list with prefetch buffer
// =============================================================================

module cht_qm_free_list
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    output logic   init_done,
    output count_t free_count,

    // Allocation, phase 0
    input  logic     alloc,
    output desc_id_t alloc_id,

    // Free, phase 1
    input logic     free_valid,
    input desc_id_t free_id
);

  localparam int DEPTH = CFG.descriptors;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PREFETCH = 4;
  localparam int PF_PTR_W = 2;
  localparam int PF_COUNT_W = 3;

  // ===========================================================================
  // State
  // ===========================================================================

  logic                  building;
  logic [    ADDR_W-1:0] read_ptr;
  logic [    ADDR_W-1:0] write_ptr;
  logic [      ADDR_W:0] ram_count;
  logic                  refill_pending;

  logic [    ADDR_W-1:0] prefetch       [PREFETCH];
  logic [  PF_PTR_W-1:0] pf_read;
  logic [  PF_PTR_W-1:0] pf_write;
  logic [PF_COUNT_W-1:0] pf_count;

  logic                  ram_enable;
  logic                  ram_write;
  logic [    ADDR_W-1:0] ram_address;
  logic [    ADDR_W-1:0] ram_wdata;
  logic [    ADDR_W-1:0] ram_rdata;

  logic                  refill_issue;
  logic                  bypass;
  logic                  ram_free;
  logic                  build_write;

  // ===========================================================================
  // Access schedule
  // ===========================================================================

  assign build_write = building;
  assign refill_issue = !building && !phase && (ram_count != '0) &&
                        (pf_count < PF_COUNT_W'(PREFETCH));

  // A free goes straight to the prefetch buffer when nothing older waits in
  // the RAM. A refill returning in the same cycle is pushed first.
  assign bypass   = free_valid && (ram_count == '0) &&
                    (pf_count + PF_COUNT_W'(refill_pending) < PF_COUNT_W'(PREFETCH));
  assign ram_free = free_valid && !bypass;

  always_comb begin
    ram_enable  = 1'b0;
    ram_write   = 1'b0;
    ram_address = write_ptr;
    ram_wdata   = free_id[ADDR_W-1:0];
    if (build_write) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_wdata  = write_ptr;
    end else if (refill_issue) begin
      ram_enable  = 1'b1;
      ram_address = read_ptr;
    end else if (ram_free) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
    end
  end

  cht_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .enable (ram_enable),
      .write  (ram_write),
      .address(ram_address),
      .wdata  (ram_wdata),
      .rdata  (ram_rdata)
  );

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building       <= 1'b1;
      read_ptr       <= '0;
      write_ptr      <= '0;
      ram_count      <= '0;
      refill_pending <= 1'b0;
      free_count     <= '0;
      init_done      <= 1'b0;
    end else begin
      if (build_write && write_ptr == ADDR_W'(DEPTH - 1)) begin
        building <= 1'b0;
      end
      if (build_write || ram_free) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (refill_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
      ram_count <= ram_count + (ADDR_W + 1)'(build_write || ram_free) - (ADDR_W + 1)'(refill_issue);
      refill_pending <= refill_issue;
      free_count <= free_count + COUNT_W'(build_write || free_valid) - COUNT_W'(alloc);
      if (!building && pf_count == PF_COUNT_W'(PREFETCH)) begin
        init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Prefetch buffer
  // ===========================================================================

  logic [PF_COUNT_W-1:0] pf_push_count;

  assign pf_push_count = PF_COUNT_W'(refill_pending) + PF_COUNT_W'(bypass);
  assign alloc_id      = desc_id_t'(prefetch[pf_read]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_read  <= '0;
      pf_write <= '0;
      pf_count <= '0;
    end else begin
      pf_read  <= pf_read + PF_PTR_W'(alloc);
      pf_write <= pf_write + PF_PTR_W'(pf_push_count);
      pf_count <= pf_count + pf_push_count - PF_COUNT_W'(alloc);
    end
  end

  always_ff @(posedge clk) begin
    if (refill_pending) begin
      prefetch[pf_write] <= ram_rdata;
    end
    if (bypass) begin
      prefetch[pf_write+PF_PTR_W'(refill_pending)] <= free_id[ADDR_W-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

  a_alloc_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc || (!phase && init_done && pf_count != '0));

  a_free_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || (phase && init_done));

  a_free_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || 32'(free_id) < DEPTH);

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_count == COUNT_W'(ram_count) + COUNT_W'(pf_count) + COUNT_W'(refill_pending));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_count <= COUNT_W'(DEPTH) && pf_count <= PF_COUNT_W'(PREFETCH));

  // An allocation never has to wait for a refill
  a_prefetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(init_done && !phase && free_count != '0) || pf_count != '0);
`endif

endmodule
