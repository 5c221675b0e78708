// =============================================================================
// cht_stats_lane.sv : one-port counter RAM with read-modify-write pipeline
// =============================================================================

module cht_stats_lane #(
    parameter  int                  ENTRIES = 1024,
    parameter  int                  WIDTH   = 32,
    parameter  int                  FIELDS  = 1,
    parameter  logic [FIELDS*8-1:0] FIELD_W = 8'd32,
    localparam int                  INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic               clear_valid,
    input logic [INDEX_W-1:0] clear_index,

    // Lane command: 0 none, 1 add, 2 read, 3 load
    input logic [        1:0] cmd_kind,
    input logic [INDEX_W-1:0] cmd_index,
    input logic [  WIDTH-1:0] cmd_data,

    // Read or load finished, value valid for a read
    output logic             read_valid,
    output logic [WIDTH-1:0] read_value
);

  localparam logic [1:0] CMD_NONE = 2'd0;
  localparam logic [1:0] CMD_ADD = 2'd1;
  localparam logic [1:0] CMD_READ = 2'd2;
  localparam logic [1:0] CMD_LOAD = 2'd3;

  // Field masks, one word per field from the least significant bit up
  function automatic logic [FIELDS-1:0][WIDTH-1:0] lane_field_masks();
    logic [FIELDS-1:0][WIDTH-1:0] masks;
    int                           lsb;
    masks = '0;
    lsb   = 0;
    for (int field = 0; field < FIELDS; field++) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (bit_index >= lsb && bit_index < lsb + int'(FIELD_W[field*8+:8])) begin
          masks[field][bit_index] = 1'b1;
        end
      end
      lsb += int'(FIELD_W[field*8+:8]);
    end
    return masks;
  endfunction

  localparam logic [FIELDS-1:0][WIDTH-1:0] FIELD_MASK = lane_field_masks();

  // Counters sit side by side in one word, so each is added on its own
  function automatic logic [WIDTH-1:0] lane_field_add(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic [WIDTH-1:0] sum;
    sum = '0;
    for (int field = 0; field < FIELDS; field++) begin
      sum = sum | (((a & FIELD_MASK[field]) + (b & FIELD_MASK[field])) & FIELD_MASK[field]);
    end
    return sum;
  endfunction

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  // The command is registered first, because its address fans out to every
  // macro of the RAM. Then s0 reads the RAM, s1 registers its output, s2
  // forwards and adds, and s3 writes. The RAM has one port, so the caller
  // never issues a read three cycles after a write. The writes that the s2
  // read missed are kept for forwarding.

  logic [        1:0] kind0;
  logic [INDEX_W-1:0] index0;
  logic [  WIDTH-1:0] data0;
  logic [        1:0] kind1;
  logic [INDEX_W-1:0] index1;
  logic [  WIDTH-1:0] data1;
  logic [        1:0] kind2;
  logic [INDEX_W-1:0] index2;
  logic [  WIDTH-1:0] data2;
  logic [  WIDTH-1:0] ram_data2;
  logic [        2:0] forward2;
  logic               write3;
  logic [INDEX_W-1:0] index3;
  logic [  WIDTH-1:0] value3;
  logic               history1_valid;
  logic [INDEX_W-1:0] history1_index;
  logic [  WIDTH-1:0] history1_value;
  logic [  WIDTH-1:0] history2_value;

  logic               ram_read;
  logic [  WIDTH-1:0] ram_rdata;
  logic [  WIDTH-1:0] base2;
  logic [  WIDTH-1:0] result2;
  logic               writes2;
  logic [        2:0] forward1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind0          <= CMD_NONE;
      kind1          <= CMD_NONE;
      kind2          <= CMD_NONE;
      write3         <= 1'b0;
      history1_valid <= 1'b0;
    end else begin
      kind0          <= cmd_kind;
      kind1          <= kind0;
      kind2          <= kind1;
      write3         <= writes2 || clear_valid;
      history1_valid <= write3;
    end
  end

  // Clearing takes the write stage, which is free until initialization ends,
  // so the RAM write port is driven from flip-flops alone
  always_ff @(posedge clk) begin
    index0         <= cmd_index;
    data0          <= cmd_data;
    index1         <= index0;
    data1          <= data0;
    index2         <= index1;
    data2          <= data1;
    ram_data2      <= ram_rdata;
    forward2       <= forward1;
    index3         <= clear_valid ? clear_index : index2;
    value3         <= clear_valid ? '0 : result2;
    history1_index <= index3;
    history1_value <= value3;
    history2_value <= history1_value;
  end

  // ===========================================================================
  // Forwarding and update
  // ===========================================================================

  // Matches are found one stage early, so s2 holds only a mux and the adds
  always_comb begin
    forward1[0] = (kind2 == CMD_ADD || kind2 == CMD_LOAD) && index2 == index1;
    forward1[1] = write3 && index3 == index1;
    forward1[2] = history1_valid && history1_index == index1;
  end

  always_comb begin
    if (forward2[0]) begin
      base2 = value3;
    end else if (forward2[1]) begin
      base2 = history1_value;
    end else if (forward2[2]) begin
      base2 = history2_value;
    end else begin
      base2 = ram_data2;
    end
  end

  assign writes2    = (kind2 == CMD_ADD) || (kind2 == CMD_LOAD);
  assign result2    = (kind2 == CMD_LOAD) ? data2 : lane_field_add(base2, data2);
  assign read_valid = (kind2 == CMD_READ) || (kind2 == CMD_LOAD);
  assign read_value = base2;

  // ===========================================================================
  // RAM
  // ===========================================================================

  // Counter RAMs are charged more per macro than the default, so that they
  // take few, deep macros and leave wide channels for the power grid
  localparam int PERIPHERY_BITS = 32768;

  assign ram_read = (kind0 == CMD_ADD) || (kind0 == CMD_READ);

  cht_ram_1rw #(
      .DEPTH         (ENTRIES),
      .WIDTH         (WIDTH),
      .PERIPHERY_BITS(PERIPHERY_BITS)
  ) u_ram (
      .clk    (clk),
      .enable (ram_read || write3),
      .write  (write3),
      .address(write3 ? index3 : index0),
      .wdata  (value3),
      .rdata  (ram_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !writes2);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && write3));

  a_command_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_kind != CMD_NONE |-> 32'(cmd_index) < ENTRIES);
`endif

endmodule
