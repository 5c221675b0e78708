// =============================================================================
// cht_editor_tag_props.sv : tag stage frame-end state proof
// =============================================================================

module cht_editor_tag_props
  import cht_pkg::*;
  import cht_editor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        job_valid,
    input editor_job_t job,

    input logic            in_valid,
    input editor_rx_beat_t in_beat,

    input logic out_ready
);

  logic              job_ready;
  logic              in_ready;
  logic              out_valid;
  editor_edit_beat_t out_beat;

  cht_editor_tag u_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job      (job),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_beat (out_beat)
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
  // Properties
  // ===========================================================================

  logic frame_ended;

  assign frame_ended = u_tag.in_frame && u_tag.out_done && !u_tag.draining;

  always_comb begin
    assert (!(frame_ended && in_valid));
    assert (!(u_tag.in_frame && u_tag.out_done && u_tag.data_done));
  end

  // Reachability of the two halves, so that the proof is not vacuous
  always_comb begin
    cover (u_tag.in_frame && u_tag.out_done && in_valid);
    cover (u_tag.in_frame && u_tag.data_done && !u_tag.out_done && in_valid);
  end

endmodule
