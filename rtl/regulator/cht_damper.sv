// =============================================================================
// cht_damper.sv : damper time from the delay tag
// =============================================================================

module cht_damper
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    input  logic phase,
    output logic init_done,

    // Lookup, in phase 1
    input logic  lookup_valid,
    input logic  lookup_bank,
    // Port numbers above CFG.ports - 1 are refused by the filter
    /* verilator lint_off UNUSEDSIGNAL */
    input port_t lookup_egress_port,
    input port_t lookup_ingress_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input lc_t   lookup_latency_class,
    input logic  lookup_tag_present,
    input time_t lookup_tag_delay,
    input time_t lookup_rx_time,
    input time_t lookup_proc_time,

    // Result, five cycles after the lookup
    output logic [DURATION_W-1:0] offset,
    output logic                  late,

    input  cht_tbl_req_t tbl_req,
    output cht_tbl_rsp_t tbl_rsp
);

  localparam int PORT_BITS = $clog2(CFG.ports);
  localparam int DELTAS = CFG.ports * NUM_LC;
  localparam int DELTA_ADDR_W = $clog2(DELTAS);
  localparam int LINK_ADDR_W = (CFG.ports > 1) ? PORT_BITS : 1;
  localparam int LINK_BASE = MAX_PORTS * NUM_LC;

  typedef logic [DURATION_W-1:0] duration_t;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  logic [DELTA_ADDR_W:0] clear_index;
  logic                  clearing;

  assign clearing = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_index <= '0;
      init_done   <= 1'b0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      init_done   <= (32'(clear_index) == DELTAS - 1);
    end
  end

  // ===========================================================================
  // Table requests
  // ===========================================================================
  // Requests are taken in phase 0 only, lookups read in phase 1.

  logic                    table_take;
  logic                    table_busy;
  logic                    table_step;
  logic                    table_write;
  logic                    table_is_delta;
  logic                    table_is_link;
  logic                    table_bank;
  logic                    table_hit_delta;
  logic                    table_hit_link;
  logic [DELTA_ADDR_W-1:0] table_delta_index;
  logic [ LINK_ADDR_W-1:0] table_link_index;

  assign table_take = tbl_req.valid && tbl_req.table_id == TBL_DAMPER && init_done && !phase
                   && !table_busy;
  assign table_is_delta = 32'(tbl_req.index) < DELTAS;
  assign table_is_link = (32'(tbl_req.index) >= LINK_BASE)
                      && (32'(tbl_req.index) < LINK_BASE + CFG.ports);
  assign table_delta_index = tbl_req.index[DELTA_ADDR_W-1:0];
  assign table_link_index = LINK_ADDR_W'(tbl_req.index - TBL_INDEX_W'(LINK_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_step <= 1'b0;
    end else begin
      table_busy <= table_take || (table_busy && !table_step);
      table_step <= table_busy && !table_step;
    end
  end

  always_ff @(posedge clk) begin
    if (table_take) begin
      table_write     <= tbl_req.write;
      table_bank      <= tbl_req.bank;
      table_hit_delta <= table_is_delta;
      table_hit_link  <= table_is_link;
    end
  end

  // ===========================================================================
  // Delta and link delay memories, two banks each
  // ===========================================================================

  logic      [             1:0] delta_enable;
  logic      [             1:0] delta_write;
  logic      [DELTA_ADDR_W-1:0] delta_address;
  duration_t                    delta_wdata;
  duration_t [             1:0] delta_rdata;

  logic      [             1:0] link_enable;
  logic      [             1:0] link_write;
  logic      [ LINK_ADDR_W-1:0] link_address;
  duration_t                    link_wdata;
  duration_t [             1:0] link_rdata;

  always_comb begin
    delta_enable  = '0;
    delta_write   = '0;
    delta_address = {lookup_egress_port[PORT_BITS-1:0], lookup_latency_class};
    delta_wdata   = '0;
    link_enable   = '0;
    link_write    = '0;
    link_address  = LINK_ADDR_W'(lookup_ingress_port);
    link_wdata    = '0;

    if (clearing) begin
      delta_enable  = 2'b11;
      delta_write   = 2'b11;
      delta_address = clear_index[DELTA_ADDR_W-1:0];
      link_enable   = {2{32'(clear_index) < CFG.ports}};
      link_write    = 2'b11;
      link_address  = LINK_ADDR_W'(clear_index);
    end else if (phase) begin
      delta_enable[lookup_bank] = lookup_valid;
      link_enable[lookup_bank]  = lookup_valid;
    end else if (table_take) begin
      delta_enable[tbl_req.bank] = table_is_delta;
      delta_write                = {2{tbl_req.write}};
      delta_address              = table_delta_index;
      delta_wdata                = tbl_req.wdata[DURATION_W-1:0];
      link_enable[tbl_req.bank]  = table_is_link;
      link_write                 = {2{tbl_req.write}};
      link_address               = table_link_index;
      link_wdata                 = tbl_req.wdata[DURATION_W-1:0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    cht_ram_1rw #(
        .DEPTH(DELTAS),
        .WIDTH(DURATION_W)
    ) u_delta (
        .clk    (clk),
        .enable (delta_enable[bank]),
        .write  (delta_write[bank]),
        .address(delta_address),
        .wdata  (delta_wdata),
        .rdata  (delta_rdata[bank])
    );

    cht_ram_1rw #(
        .DEPTH(CFG.ports),
        .WIDTH(DURATION_W)
    ) u_link (
        .clk    (clk),
        .enable (link_enable[bank]),
        .write  (link_write[bank]),
        .address(link_address),
        .wdata  (link_wdata),
        .rdata  (link_rdata[bank])
    );
  end

  // Table answer, from the RAM output register of the chosen bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (table_busy && !table_step) begin
        tbl_rsp.done <= 1'b1;
        if (!table_write && table_hit_delta) begin
          tbl_rsp.rdata[DURATION_W-1:0] <= delta_rdata[table_bank];
        end
        if (!table_write && table_hit_link) begin
          tbl_rsp.rdata[DURATION_W-1:0] <= link_rdata[table_bank];
        end
      end
    end
  end

  // ===========================================================================
  // Age pipeline
  // ===========================================================================

  // Lookup stage: local part of the age and the tag
  logic  read_bank;
  time_t read_local_age;
  time_t read_tag;

  always_ff @(posedge clk) begin
    read_bank      <= lookup_bank;
    read_local_age <= lookup_proc_time - lookup_rx_time;
    read_tag       <= lookup_tag_present ? lookup_tag_delay : '0;
  end

  // RAM outputs registered before any arithmetic
  duration_t held_delta;
  duration_t held_link;
  time_t     held_local_age;
  time_t     held_tag;

  always_ff @(posedge clk) begin
    held_delta     <= delta_rdata[read_bank];
    held_link      <= link_rdata[read_bank];
    held_local_age <= read_local_age;
    held_tag       <= read_tag;
  end

  // Tag plus link delay, saturating
  logic      [TIME_W:0] tag_sum;
  time_t                upstream_age;
  time_t                sum_local_age;
  duration_t            sum_delta;

  assign tag_sum = {1'b0, held_tag} + (TIME_W + 1)'(held_link);

  always_ff @(posedge clk) begin
    upstream_age  <= tag_sum[TIME_W] ? '1 : tag_sum[TIME_W-1:0];
    sum_local_age <= held_local_age;
    sum_delta     <= held_delta;
  end

  // Age A, saturating
  logic      [TIME_W:0] age_sum;
  time_t                age;
  duration_t            age_delta;

  assign age_sum = {1'b0, upstream_age} + {1'b0, sum_local_age};

  always_ff @(posedge clk) begin
    age       <= age_sum[TIME_W] ? '1 : age_sum[TIME_W-1:0];
    age_delta <= sum_delta;
  end

  // Late when A >= delta, otherwise the hold is delta - A
  logic [TIME_W:0] late_diff;

  assign late_diff = {1'b0, age} - (TIME_W + 1)'(age_delta);

  always_ff @(posedge clk) begin
    late   <= !late_diff[TIME_W];
    offset <= age_delta - age[DURATION_W-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_in_phase_1 :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> phase);

  a_table_take_in_phase_0 :
  assert property (@(posedge clk) disable iff (!rst_n) table_take |-> !phase);

  a_done_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp.done |-> table_busy);
`endif

endmodule
