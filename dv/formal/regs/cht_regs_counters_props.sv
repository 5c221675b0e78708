// =============================================================================
// cht_regs_counters_props.sv : error counters step with both channels
// =============================================================================

module cht_regs_counters_props
  import cht_pkg::*;
#(
    parameter cht_cfg_t CFG = CHT_SMALL
) (
    input logic clk,
    input logic rst_n,

    input cht_status_t status
);

  localparam int KINDS = 3;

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
  // Design under proof
  // ===========================================================================
  // No register write loads a counter. The counter picked by a load is coded
  // inside the register file, so loads are left to the unit testbench.

  logic                                                drop_event_q;
  drop_reason_e                                        drop_reason_q;
  logic         [ CHANNELS-1:0][ CFG.ports-1:0]        fcs_error_q;
  logic         [ CHANNELS-1:0][ CFG.ports-1:0]        read_error_q;
  logic         [ CHANNELS-1:0][ CFG.ports-1:0]        length_error_q;
  logic         [NUM_DROP_REASONS-1:0][APB_DATA_W-1:0] drop_count;
  logic         [CFG.ports-1:0][APB_DATA_W-1:0]        fcs_count;
  logic         [CFG.ports-1:0][APB_DATA_W-1:0]        read_count;
  logic         [CFG.ports-1:0][APB_DATA_W-1:0]        length_count;

  cht_regs_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .status        (status),
      .load_valid    (1'b0),
      .load_group    (2'd0),
      .load_index    (4'd0),
      .load_value    ('0),
      .drop_event_q  (drop_event_q),
      .drop_reason_q (drop_reason_q),
      .fcs_error_q   (fcs_error_q),
      .read_error_q  (read_error_q),
      .length_error_q(length_error_q),
      .drop_count    (drop_count),
      .fcs_count     (fcs_count),
      .read_count    (read_count),
      .length_count  (length_count)
  );

  // ===========================================================================
  // Event totals
  // ===========================================================================
  // total holds the events of every cycle before the current one, and
  // total_last those of every cycle before the previous one. Each port's
  // events are those of both channels, so a cycle adds 0, 1 or 2.

  logic [KINDS-1:0][CFG.ports-1:0][           1:0] events;
  logic [KINDS-1:0][CFG.ports-1:0][APB_DATA_W-1:0] total;
  logic [KINDS-1:0][CFG.ports-1:0][APB_DATA_W-1:0] total_last;
  logic [KINDS-1:0][CFG.ports-1:0][APB_DATA_W-1:0] count;
  logic [KINDS-1:0][CFG.ports-1:0][APB_DATA_W-1:0] count_last;
  logic                                            checked;

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      events[0][p] = 2'(status.fcs_error[0][p]) + 2'(status.fcs_error[1][p]);
      events[1][p] = 2'(status.read_error[0][p]) + 2'(status.read_error[1][p]);
      events[2][p] = 2'(status.length_error[0][p]) + 2'(status.length_error[1][p]);
      count[0][p]  = fcs_count[p];
      count[1][p]  = read_count[p];
      count[2][p]  = length_count[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total      <= '0;
      total_last <= '0;
      checked    <= 1'b0;
    end else begin
      for (int k = 0; k < KINDS; k++) begin
        for (int p = 0; p < CFG.ports; p++) begin
          total[k][p] <= total[k][p] + APB_DATA_W'(events[k][p]);
        end
      end
      total_last <= total;
      checked    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    count_last <= count;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A counter holds at least the events of every cycle up to two before the
  // current one and at most those up to the current one, compared modulo
  // 2^32 so that the bound also holds across a wrap.

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        for (int p = 0; p < CFG.ports; p++) begin
          assert (APB_DATA_W'(count[k][p] - total_last[k][p]) <=
                  APB_DATA_W'(total[k][p] + APB_DATA_W'(events[k][p]) - total_last[k][p]));
        end
      end
    end
  end

  // The design counts an event exactly two cycles after it. The bound above
  // alone is not inductive, because a counter that lags by one event
  // satisfies it for as long as events keep coming, so this stronger
  // property is proved with it. A design with another latency within the
  // bound fails it and needs its own helper.
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < KINDS; k++) begin
        for (int p = 0; p < CFG.ports; p++) begin
          assert (count[k][p] == total_last[k][p]);
        end
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_comb begin
    if (rst_n && checked) begin
      cover (APB_DATA_W'(fcs_count[0] - count_last[0][0]) == 2);
      cover (APB_DATA_W'(read_count[CFG.ports-1] - count_last[1][CFG.ports-1]) == 2);
      cover (APB_DATA_W'(length_count[1] - count_last[2][1]) == 2 && length_count[1] == 6);
    end
  end

endmodule
