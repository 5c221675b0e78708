// =============================================================================
// cht_editor.sv : per-port egress editor
// =============================================================================

module cht_editor
  import cht_pkg::*;
  import cht_editor_pkg::*;
#(
    // The editor is the same in both builds
    /* verilator lint_off UNUSEDPARAM */
    parameter cht_cfg_t CFG   = CHT_LARGE,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      job_t = cht_job_t
) (
    input logic clk,
    input logic rst_n,

    input logic  [15:0] tag_ethertype,
    input time_t        now,

    // Jobs from the queue manager
    input  logic job_valid,
    output logic job_ready,
    // Port, handle, class and stream fields are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frame data from the packet buffer
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input  logic [AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic                   s_axis_tuser,

    // Frame data to the MAC
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic                   m_axis_tuser,

    output logic [3:0] mac_bytes,
    output logic       fcs_error,
    output logic       read_error,
    output logic       length_error
);

  localparam int JOB_DEPTH = 8;
  localparam int STATUS_DEPTH = 4;

  // ===========================================================================
  // Reset release
  // ===========================================================================
  // Both ready outputs are held low in reset and in the first cycle after it,
  // because the FIFO and skid ready terms come up high while rst_n is low.

  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // ===========================================================================
  // Job FIFO
  // ===========================================================================
  // The edit mode of each job is also queued apart for the FCS stage, which
  // starts a frame before the tag stage takes its job. It therefore never
  // holds more entries than the job FIFO.

  editor_job_t job_entry;
  logic        job_push;
  logic        job_fifo_ready;
  logic        queued_job_valid;
  logic        queued_job_ready;
  editor_job_t queued_job;
  logic        mode_fifo_ready;
  logic        rx_mode_valid;
  logic        rx_mode_ready;
  edit_mode_t  rx_mode;

  always_comb begin
    job_entry.mode          = job.edit_mode;
    job_entry.length        = job.length;
    job_entry.t1            = job.t1;
    job_entry.tag_present   = job.tag_present;
    job_entry.marked        = job.marked;
    job_entry.shaped        = job.shaped;
    job_entry.latency_class = job.latency_class;
  end

  cht_fifo #(
      .DEPTH (JOB_DEPTH),
      .data_t(editor_job_t)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_fifo_ready),
      .in_data  (job_entry),
      .out_valid(queued_job_valid),
      .out_ready(queued_job_ready),
      .out_data (queued_job),
      // Occupancy is not needed, ready already shows a full FIFO
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cht_fifo #(
      .DEPTH (JOB_DEPTH),
      .data_t(edit_mode_t)
  ) u_mode_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (mode_fifo_ready),
      .in_data  (job.edit_mode),
      .out_valid(rx_mode_valid),
      .out_ready(rx_mode_ready),
      .out_data (rx_mode),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign job_ready = job_fifo_ready && mode_fifo_ready && active;
  assign job_push  = job_valid && job_ready;

  // ===========================================================================
  // Input stream
  // ===========================================================================

  editor_axis_beat_t axis_beat;
  logic              skid_ready;
  logic              rx_in_valid;
  logic              rx_in_ready;
  editor_axis_beat_t rx_in_beat;

  assign axis_beat.data = s_axis_tdata;
  assign axis_beat.keep = s_axis_tkeep;
  assign axis_beat.last = s_axis_tlast;
  assign axis_beat.user = s_axis_tuser;
  assign axis_beat.ethertype = tag_ethertype;

  cht_skid #(
      .data_t(editor_axis_beat_t)
  ) u_input_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid && active),
      .in_ready (skid_ready),
      .in_data  (axis_beat),
      .out_valid(rx_in_valid),
      .out_ready(rx_in_ready),
      .out_data (rx_in_beat)
  );

  assign s_axis_tready = skid_ready && active;

  // ===========================================================================
  // FCS check and removal
  // ===========================================================================

  logic            rx_valid;
  logic            rx_ready;
  editor_rx_beat_t rx_beat;
  logic            status_push;
  logic            status_push_ready;
  editor_status_t  status_entry;
  logic            status_valid;
  logic            status_ready;
  editor_status_t  status;

  cht_editor_rx u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (rx_in_valid),
      .in_ready    (rx_in_ready),
      .in_beat     (rx_in_beat),
      .mode_valid  (rx_mode_valid),
      .mode_ready  (rx_mode_ready),
      .mode        (rx_mode),
      .out_valid   (rx_valid),
      .out_ready   (rx_ready),
      .out_beat    (rx_beat),
      .status_valid(status_push),
      .status_ready(status_push_ready),
      .status      (status_entry)
  );

  cht_fifo #(
      .DEPTH (STATUS_DEPTH),
      .data_t(editor_status_t)
  ) u_status_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_push),
      .in_ready (status_push_ready),
      .in_data  (status_entry),
      .out_valid(status_valid),
      .out_ready(status_ready),
      .out_data (status),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Tag edit
  // ===========================================================================

  logic              edit_valid;
  logic              edit_ready;
  editor_edit_beat_t edit_beat;

  cht_editor_tag u_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(queued_job_valid),
      .job_ready(queued_job_ready),
      .job      (queued_job),
      .in_valid (rx_valid),
      .in_ready (rx_ready),
      .in_beat  (rx_beat),
      .out_valid(edit_valid),
      .out_ready(edit_ready),
      .out_beat (edit_beat)
  );

  // ===========================================================================
  // New FCS and output stream
  // ===========================================================================

  cht_editor_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .in_valid     (edit_valid),
      .in_ready     (edit_ready),
      .in_beat      (edit_beat),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .mac_bytes    (mac_bytes),
      .fcs_error    (fcs_error),
      .read_error   (read_error),
      .length_error (length_error)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axis_tready && !job_ready && !m_axis_tvalid && mac_bytes == '0);

  a_input_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid |-> s_axis_tkeep != '0 &&
    ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0));

  a_input_only_last_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tlast |-> s_axis_tkeep == '1);

  a_mode_fifo_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_fifo_ready |-> mode_fifo_ready);

  a_mode_before_job :
  assert property (@(posedge clk) disable iff (!rst_n) rx_mode_valid |-> queued_job_valid);

  a_mac_bytes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mac_bytes <= 4'd8);

  // A report held when reset starts is dropped, never sent after it
  a_no_report_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> mac_bytes == '0);
`endif

endmodule
