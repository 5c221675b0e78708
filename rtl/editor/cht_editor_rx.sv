// =============================================================================
// cht_editor_rx.sv : received FCS check and removal
// =============================================================================

module cht_editor_rx
  import cht_pkg::*;
  import cht_editor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              in_valid,
    output logic              in_ready,
    input  editor_axis_beat_t in_beat,

    // Edit mode of each frame, in frame order
    input  logic       mode_valid,
    output logic       mode_ready,
    input  edit_mode_t mode,

    output logic            out_valid,
    input  logic            out_ready,
    output editor_rx_beat_t out_beat,

    output logic           status_valid,
    input  logic           status_ready,
    output editor_status_t status
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                           hold_valid;
  editor_rx_beat_t                hold;

  logic                           frame_start;
  logic            [         1:0] frame_mode;
  logic            [        15:0] frame_ethertype;
  logic            [        31:0] crc_state;
  byte_count_t                    byte_count;
  logic                           read_error_seen;

  // ===========================================================================
  // Incoming beat
  // ===========================================================================

  beat_count_t                    in_count;
  logic            [         1:0] beat_mode;
  logic            [        15:0] beat_ethertype;
  logic                           strips_fcs;
  logic            [        31:0] crc_start;
  logic            [        31:0] crc_next;
  logic            [RX_COUNT_W:0] count_sum;
  byte_count_t                    count_next;
  logic                           read_error_next;
  beat_count_t                    trimmed_count;

  assign in_count       = count_of(in_beat.keep);
  assign beat_mode      = frame_start ? mode : frame_mode;
  assign beat_ethertype = frame_start ? in_beat.ethertype : frame_ethertype;
  assign strips_fcs     = (beat_mode == EDIT_INSERT) || (beat_mode == EDIT_STRIP);
  assign crc_start      = frame_start ? CRC_INIT : crc_state;

  cht_editor_crc u_crc (
      .state     (crc_start),
      .data      (in_beat.data),
      .count     (in_count),
      .next_state(crc_next)
  );

  always_comb begin
    count_sum       = (frame_start ? '0 : {1'b0, byte_count}) + (RX_COUNT_W + 1)'(in_count);
    count_next      = count_sum[RX_COUNT_W] ? '1 : count_sum[RX_COUNT_W-1:0];
    read_error_next = (read_error_seen && !frame_start) || in_beat.user;
    trimmed_count   = (in_count > 4'd4) ? in_count - 4'd4 : 4'd0;
  end

  // ===========================================================================
  // Held beat and FCS removal
  // ===========================================================================
  // A beat is held until the next one shows whether it carries FCS bytes.
  // When the last beat has four bytes or fewer, the FCS starts in the held
  // beat, which is then trimmed and sent as the last beat while the last
  // beat itself is dropped.

  logic fold;
  logic mode_known;
  logic out_fire;
  logic in_fire;

  assign fold = hold_valid && !hold.last && in_valid && in_beat.last && strips_fcs &&
                (in_count <= 4'd4);

  always_comb begin
    out_beat = hold;
    if (fold) begin
      out_beat.keep = keep_of(in_count + 4'd4);
      out_beat.data = hold.data & lanes_of(keep_of(in_count + 4'd4));
      out_beat.last = 1'b1;
    end
  end

  assign mode_known = !frame_start || mode_valid;
  assign out_valid  = hold_valid && (hold.last || (in_valid && (!in_beat.last || status_ready)));
  assign out_fire   = out_valid && out_ready;
  assign in_ready   = (!hold_valid || out_fire) && (!in_beat.last || status_ready) && mode_known;
  assign in_fire    = in_valid && in_ready;
  assign mode_ready = in_fire && frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (in_fire) begin
      hold_valid <= !fold;
    end else if (out_fire) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      hold.ethertype <= beat_ethertype;
      hold.last      <= in_beat.last;
      if (in_beat.last && strips_fcs) begin
        hold.keep <= keep_of(trimmed_count);
        hold.data <= in_beat.data & lanes_of(keep_of(trimmed_count));
      end else begin
        hold.keep <= in_beat.keep;
        hold.data <= in_beat.data & lanes_of(in_beat.keep);
      end
    end
  end

  // ===========================================================================
  // Frame check
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start     <= 1'b1;
      frame_mode      <= EDIT_TRANSPARENT;
      frame_ethertype <= '0;
      crc_state       <= CRC_INIT;
      byte_count      <= '0;
      read_error_seen <= 1'b0;
    end else if (in_fire) begin
      frame_start     <= in_beat.last;
      frame_mode      <= beat_mode;
      frame_ethertype <= beat_ethertype;
      crc_state       <= crc_next;
      byte_count      <= count_next;
      read_error_seen <= read_error_next;
    end
  end

  assign status_valid      = in_fire && in_beat.last;
  assign status.fcs_bad    = (crc_next != CRC_RESIDUE) || (count_next < byte_count_t'(FCS_BYTES));
  assign status.read_error = read_error_next;
  assign status.count      = count_next;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid && !out_fire && !in_fire |=> hold_valid && $stable(
      hold
  ));

  a_mode_taken_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire && frame_start |-> mode_valid);

  a_status_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid |-> status_ready);

  a_trimmed_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_beat.last |-> out_beat.keep == '1);
`endif

endmodule
