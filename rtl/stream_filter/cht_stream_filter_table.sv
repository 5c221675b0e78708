// =============================================================================
// cht_stream_filter_table.sv : two-bank stream table with lookup and bus access
// =============================================================================

module cht_stream_filter_table
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // Descriptor lookups, entry two cycles after the read
    output logic              lookup_slot,
    input  logic              lookup_read,
    input  logic              lookup_bank,
    input  stream_t           lookup_index,
    output cht_stream_entry_t lookup_entry,

    // APB table window
    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp
);

  localparam int DEPTH = CFG.streams;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ENTRY_W = $bits(cht_stream_entry_t);
  localparam int BANKS = 2;

  typedef enum logic {
    INIT_CLEAR,
    INIT_READY
  } init_state_e;

  typedef logic [ADDR_W-1:0] address_t;

  // ===========================================================================
  // Cycle parity and initialization
  // ===========================================================================

  init_state_e init_state;
  address_t    clear_index;
  logic        table_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state  <= INIT_CLEAR;
      clear_index <= '0;
      table_cycle <= 1'b0;
    end else begin
      table_cycle <= !table_cycle;
      if (init_state == INIT_CLEAR) begin
        clear_index <= clear_index + 1'b1;
        if (clear_index == address_t'(DEPTH - 1)) begin
          init_state <= INIT_READY;
        end
      end
    end
  end

  assign init_done   = (init_state == INIT_READY);
  assign lookup_slot = init_done && !table_cycle;

  // ===========================================================================
  // Table bus requests
  // ===========================================================================

  logic     table_take;
  logic     table_in_range;
  address_t table_address;

  // Taken operation, one flag per cycle after the take
  logic     table_read_valid;
  logic     table_answer_valid;
  logic     table_write;
  logic     table_bank;
  logic     table_hit;

  assign table_in_range = 32'(tbl_req.index) < DEPTH;
  assign table_address = address_t'(tbl_req.index);
  assign table_take     = table_cycle && init_done && tbl_req.valid
                       && (tbl_req.table_id == TBL_STREAM)
                       && !table_read_valid && !table_answer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_valid   <= 1'b0;
      table_answer_valid <= 1'b0;
    end else begin
      table_read_valid   <= table_take;
      table_answer_valid <= table_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_write <= tbl_req.write;
      table_bank  <= tbl_req.bank;
      table_hit   <= table_in_range;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic              [BANKS-1:0]              ram_enable;
  logic              [BANKS-1:0]              ram_write;
  address_t          [BANKS-1:0]              ram_address;
  logic              [BANKS-1:0][ENTRY_W-1:0] ram_wdata;
  logic              [BANKS-1:0][ENTRY_W-1:0] ram_rdata;
  logic              [BANKS-1:0]              ram_read_done;
  cht_stream_entry_t [BANKS-1:0]              bank_entry;

  // Clearing, lookups and the table bus never share a cycle
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      ram_enable[bank]  = 1'b0;
      ram_write[bank]   = 1'b0;
      ram_address[bank] = '0;
      ram_wdata[bank]   = '0;
      if (init_state == INIT_CLEAR) begin
        ram_enable[bank]  = 1'b1;
        ram_write[bank]   = 1'b1;
        ram_address[bank] = clear_index;
      end else if (lookup_read && lookup_bank == bank[0]) begin
        ram_enable[bank]  = 1'b1;
        ram_address[bank] = address_t'(lookup_index);
      end else if (table_take && table_in_range && tbl_req.bank == bank[0]) begin
        ram_enable[bank]  = 1'b1;
        ram_write[bank]   = tbl_req.write;
        ram_address[bank] = table_address;
        ram_wdata[bank]   = tbl_req.wdata[ENTRY_W-1:0];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cht_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk    (clk),
        .enable (ram_enable[bank]),
        .write  (ram_write[bank]),
        .address(ram_address[bank]),
        .wdata  (ram_wdata[bank]),
        .rdata  (ram_rdata[bank])
    );

    // Output register, the macro's read data goes to no logic
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_done[bank] <= 1'b0;
      end else begin
        ram_read_done[bank] <= ram_enable[bank] && !ram_write[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (ram_read_done[bank]) begin
        bank_entry[bank] <= ram_rdata[bank];
      end
    end
  end

  // ===========================================================================
  // Lookup result
  // ===========================================================================

  logic read_bank;
  logic entry_bank;

  always_ff @(posedge clk) begin
    read_bank  <= lookup_bank;
    entry_bank <= read_bank;
  end

  assign lookup_entry = bank_entry[entry_bank];

  // ===========================================================================
  // Table answer
  // ===========================================================================

  logic              answer_done;
  cht_stream_entry_t answer_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_done  <= 1'b0;
      answer_entry <= '0;
    end else begin
      answer_done  <= table_answer_valid;
      answer_entry <= '0;
      if (table_answer_valid && !table_write && table_hit) begin
        answer_entry <= bank_entry[table_bank];
      end
    end
  end

  always_comb begin
    tbl_rsp       = '0;
    tbl_rsp.done  = answer_done;
    tbl_rsp.rdata = TBL_DATA_W'(answer_entry);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> lookup_slot);

  a_lookup_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> 32'(lookup_index) < DEPTH);

  a_take_in_table_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) table_take |-> table_cycle && !lookup_read);

  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |=> !tbl_rsp.done);

  a_rdata_only_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_rsp.done |-> tbl_rsp.rdata == '0);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_read_valid || table_answer_valid |-> tbl_req.valid);
`endif

endmodule
