// =============================================================================
// cht_qm_txq_link.sv : transmission link RAM with append FIFO
// =============================================================================

module cht_qm_txq_link
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG          = CHT_LARGE,
    parameter int       APPEND_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Link writes from appends
    input  logic        append_valid,
    output logic        append_ready,
    input  desc_id_t    append_address,
    input  cht_tx_rec_t append_rec,

    // Successor lookup of a dequeued head
    input  logic        lookup_valid,
    input  desc_id_t    lookup_address,
    output logic        lookup_hit,
    output cht_tx_rec_t lookup_rec,

    // RAM data, one cycle after a lookup that missed
    output cht_tx_rec_t read_rec
);

  localparam int ADDR_W = $clog2(CFG.descriptors);
  localparam int LINK_W = $bits(cht_tx_rec_t);
  localparam int PTR_W = $clog2(APPEND_DEPTH);
  localparam int FILL_W = $clog2(APPEND_DEPTH + 1);

  // ===========================================================================
  // Append FIFO
  // ===========================================================================
  // An entry whose successor was forwarded to a dequeue is cleared in place
  // and later leaves the FIFO without a RAM write.

  desc_id_t                       entry_address[APPEND_DEPTH];
  cht_tx_rec_t                    entry_rec    [APPEND_DEPTH];
  logic        [APPEND_DEPTH-1:0] entry_live;
  logic        [       PTR_W-1:0] read_ptr;
  logic        [       PTR_W-1:0] write_ptr;
  logic        [      FILL_W-1:0] count;

  logic                           push;
  logic                           pop;
  logic                           ram_read;
  logic                           ram_write;
  logic        [APPEND_DEPTH-1:0] match;

  assign append_ready = (count != FILL_W'(APPEND_DEPTH));
  assign push         = append_valid && append_ready;

  // Forward lookup
  always_comb begin
    lookup_rec = '0;
    for (int index = 0; index < APPEND_DEPTH; index++) begin
      match[index] = entry_live[index] && (entry_address[index] == lookup_address);
      if (match[index]) begin
        lookup_rec = lookup_rec | entry_rec[index];
      end
    end
  end

  assign lookup_hit = lookup_valid && (match != '0);

  // RAM access: a dequeue read first, else the oldest live link write
  assign ram_read   = lookup_valid && (match == '0);
  assign pop        = (count != '0) && (!entry_live[read_ptr] || !ram_read);
  assign ram_write  = pop && entry_live[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      write_ptr  <= '0;
      count      <= '0;
      entry_live <= '0;
    end else begin
      if (lookup_hit) begin
        entry_live <= entry_live & ~match;
      end
      if (pop) begin
        entry_live[read_ptr] <= 1'b0;
        read_ptr             <= read_ptr + 1'b1;
      end
      if (push) begin
        entry_live[write_ptr] <= 1'b1;
        write_ptr             <= write_ptr + 1'b1;
      end
      count <= count + FILL_W'(push) - FILL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_address[write_ptr] <= append_address;
      entry_rec[write_ptr]     <= append_rec;
    end
  end

  // ===========================================================================
  // Link RAM
  // ===========================================================================

  logic [ADDR_W-1:0] ram_address;
  logic [LINK_W-1:0] ram_rdata;

  assign ram_address = ram_read ? lookup_address[ADDR_W-1:0] : entry_address[read_ptr][ADDR_W-1:0];

  cht_ram_1rw #(
      .DEPTH(CFG.descriptors),
      .WIDTH(LINK_W)
  ) u_ram (
      .clk    (clk),
      .enable (ram_read || ram_write),
      .write  (!ram_read),
      .address(ram_address),
      .wdata  (entry_rec[read_ptr]),
      .rdata  (ram_rdata)
  );

  assign read_rec = cht_tx_rec_t'(ram_rdata);

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_depth_power_of_two :
  assert property (@(posedge clk) APPEND_DEPTH == (1 << PTR_W));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FILL_W'(APPEND_DEPTH));

  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> $onehot0(match));

  a_lookup_not_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid && push |-> append_address != lookup_address);

  a_lookups_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |=> !lookup_valid);
`endif

endmodule
