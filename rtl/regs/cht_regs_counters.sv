// =============================================================================
// cht_regs_counters.sv : drop and per-port error event counters
// =============================================================================

module cht_regs_counters
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Events from the core, of which only the event fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cht_status_t status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Load from a register write
    input logic                  load_valid,
    input logic [           1:0] load_group,
    input logic [           3:0] load_index,
    input logic [APB_DATA_W-1:0] load_value,

    // Registered events, for the interrupt flags
    output logic                                       drop_event_q,
    output drop_reason_e                               drop_reason_q,
    output logic         [CHANNELS-1:0][CFG.ports-1:0] fcs_error_q,
    output logic         [CHANNELS-1:0][CFG.ports-1:0] read_error_q,
    output logic         [CHANNELS-1:0][CFG.ports-1:0] length_error_q,

    // Counter values
    output logic [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] drop_count,
    output logic [       CFG.ports-1:0][APB_DATA_W-1:0] fcs_count,
    output logic [       CFG.ports-1:0][APB_DATA_W-1:0] read_count,
    output logic [       CFG.ports-1:0][APB_DATA_W-1:0] length_count
);

  localparam logic [1:0] GROUP_DROP = 2'd0;
  localparam logic [1:0] GROUP_FCS = 2'd1;
  localparam logic [1:0] GROUP_READ = 2'd2;
  localparam logic [1:0] GROUP_LENGTH = 2'd3;

  // ===========================================================================
  // Event capture
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_event_q   <= 1'b0;
      drop_reason_q  <= DROP_NONE;
      fcs_error_q    <= '0;
      read_error_q   <= '0;
      length_error_q <= '0;
    end else begin
      drop_event_q   <= status.drop_event;
      drop_reason_q  <= status.drop_reason;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        fcs_error_q[channel]    <= status.fcs_error[channel][CFG.ports-1:0];
        read_error_q[channel]   <= status.read_error[channel][CFG.ports-1:0];
        length_error_q[channel] <= status.length_error[channel][CFG.ports-1:0];
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  // A load and events in one cycle give the loaded value plus the events.

  for (genvar reason = 0; reason < NUM_DROP_REASONS; reason++) begin : g_drop
    logic load;
    logic count;

    assign load  = load_valid && load_group == GROUP_DROP && load_index == 4'(reason);
    assign count = drop_event_q && drop_reason_q == drop_reason_e'(reason);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_count[reason] <= '0;
      end else if (load || count) begin
        drop_count[reason] <= (load ? load_value : drop_count[reason]) + APB_DATA_W'(count);
      end
    end
  end

  for (genvar port = 0; port < CFG.ports; port++) begin : g_port
    logic                  load_fcs;
    logic                  load_read;
    logic                  load_length;
    logic [APB_DATA_W-1:0] fcs_events;
    logic [APB_DATA_W-1:0] read_events;
    logic [APB_DATA_W-1:0] length_events;

    assign load_fcs    = load_valid && load_group == GROUP_FCS && load_index == 4'(port);
    assign load_read   = load_valid && load_group == GROUP_READ && load_index == 4'(port);
    assign load_length = load_valid && load_group == GROUP_LENGTH && load_index == 4'(port);

    // Both channels of the port, so up to two events per cycle
    assign fcs_events    = APB_DATA_W'(fcs_error_q[0][port]) + APB_DATA_W'(fcs_error_q[1][port]);
    assign read_events   = APB_DATA_W'(read_error_q[0][port]) + APB_DATA_W'(read_error_q[1][port]);
    assign length_events = APB_DATA_W'(length_error_q[0][port])
                         + APB_DATA_W'(length_error_q[1][port]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fcs_count[port]    <= '0;
        read_count[port]   <= '0;
        length_count[port] <= '0;
      end else begin
        if (load_fcs || fcs_events != '0) begin
          fcs_count[port] <= (load_fcs ? load_value : fcs_count[port]) + fcs_events;
        end
        if (load_read || read_events != '0) begin
          read_count[port] <= (load_read ? load_value : read_count[port]) + read_events;
        end
        if (load_length || length_events != '0) begin
          length_count[port] <= (load_length ? load_value : length_count[port]) + length_events;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_load_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid |-> (load_group == GROUP_DROP) ? 32'(load_index) < NUM_DROP_REASONS
                                              : 32'(load_index) < CFG.ports);
`endif

endmodule
