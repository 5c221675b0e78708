// =============================================================================
// cht_editor_tx.sv : delay field, new FCS and MAC stream
// =============================================================================

module cht_editor_tx
  import cht_pkg::*;
  import cht_editor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input time_t now,

    input  logic              in_valid,
    output logic              in_ready,
    input  editor_edit_beat_t in_beat,

    input  logic           status_valid,
    output logic           status_ready,
    input  editor_status_t status,

    output logic       m_axis_tvalid,
    input  logic       m_axis_tready,
    output beat_data_t m_axis_tdata,
    output beat_keep_t m_axis_tkeep,
    output logic       m_axis_tlast,
    output logic       m_axis_tuser,

    output logic [3:0] mac_bytes,
    output logic       fcs_error,
    output logic       read_error,
    output logic       length_error
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic               out_valid;
  beat_data_t         out_data;
  beat_keep_t         out_keep;
  beat_count_t        out_count;
  logic               out_last;
  logic               out_user;
  logic               out_first;
  logic        [ 2:0] out_events;  // fcs, read, length
  beat_count_t        out_report;
  byte_count_t        out_shortfall;
  logic               out_shortfall_full;

  logic               spill_valid;
  logic        [31:0] spill_data;
  beat_count_t        spill_count;
  logic        [ 2:0] spill_events;

  logic        [31:0] crc_state;
  time_t              frame_t1;
  time_t              delay_diff;

  byte_count_t        charge_left;
  byte_count_t        shortfall;
  logic               shortfall_full;  // 8 or more bytes left
  logic               shortfall_pending;

  // ===========================================================================
  // Delay field
  // ===========================================================================

  time_t              delay;
  beat_data_t         word;

  assign delay = delay_diff[TIME_W-1] ? '1 : delay_diff;
  assign word  = in_beat.delay_slot ?
                 {in_beat.data[63:32], delay[7:0], delay[15:8], delay[23:16], delay[31:24]} :
                 in_beat.data;

  always_ff @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready && out_first) begin
      delay_diff <= now - frame_t1;
    end
  end

  // ===========================================================================
  // New FCS
  // ===========================================================================

  beat_count_t        data_count;
  logic        [31:0] crc_start;
  logic        [31:0] crc_next;
  logic               length_bad;
  logic        [ 2:0] events;
  logic               frame_bad;
  logic        [31:0] fcs;
  logic        [95:0] placed;
  beat_count_t        end_count;

  assign data_count = in_beat.last ? count_of(in_beat.keep) : beat_count_t'(BEAT_BYTES);
  assign crc_start  = in_beat.first ? CRC_INIT : crc_state;

  cht_editor_crc u_crc (
      .state     (crc_start),
      .data      (word),
      .count     (data_count),
      .next_state(crc_next)
  );

  always_comb begin
    length_bad = (status.count != byte_count_t'(in_beat.length));
    events     = {status.fcs_bad, status.read_error, length_bad};
    frame_bad  = |events;
    fcs        = frame_bad ? crc_next : ~crc_next;
    placed     = {64'b0, fcs} << (8 * data_count);
    end_count  = data_count + beat_count_t'(FCS_BYTES);
  end

  // ===========================================================================
  // Reported bytes
  // ===========================================================================
  // Each beat reports its bytes up to the charge still unreported, and the
  // rest of the charge is reported once the last beat has been accepted.

  beat_count_t load_count;
  byte_count_t load_left;
  logic        load_short;
  beat_count_t load_report;
  byte_count_t load_shortfall;

  always_comb begin
    if (spill_valid) begin
      load_count = spill_count;
    end else if (!in_beat.edit) begin
      load_count = count_of(in_beat.keep);
    end else if (in_beat.last && (end_count <= 4'd8)) begin
      load_count = end_count;
    end else begin
      load_count = beat_count_t'(BEAT_BYTES);
    end

    load_left  = (!spill_valid && in_beat.first) ? in_beat.charge : charge_left;
    load_short = (load_left < byte_count_t'(load_count));
    if (load_short) begin
      load_report    = beat_count_t'(load_left);
      load_shortfall = '0;
    end else begin
      load_report    = load_count;
      load_shortfall = load_left - byte_count_t'(load_count);
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic out_free;
  logic take;
  logic accept;

  assign accept       = out_valid && m_axis_tready && !shortfall_pending;
  assign out_free     = !out_valid || (m_axis_tready && !shortfall_pending);
  assign in_ready     = out_free && !spill_valid && (!in_beat.last || status_valid);
  assign take         = in_valid && in_ready;
  assign status_ready = take && in_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spill_valid <= 1'b0;
    end else if (out_free) begin
      out_valid   <= spill_valid || take;
      spill_valid <= take && in_beat.edit && in_beat.last && (end_count > 4'd8);
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && (spill_valid || take)) begin
      out_report         <= load_report;
      out_shortfall      <= load_shortfall;
      out_shortfall_full <= (load_shortfall >= byte_count_t'(BEAT_BYTES));
      charge_left        <= load_shortfall;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      if (spill_valid) begin
        out_data   <= {32'b0, spill_data};
        out_keep   <= keep_of(spill_count);
        out_count  <= spill_count;
        out_last   <= 1'b1;
        out_user   <= 1'b0;
        out_first  <= 1'b0;
        out_events <= spill_events;
      end else if (take) begin
        out_first  <= in_beat.first;
        out_user   <= 1'b0;
        out_events <= in_beat.last ? events : 3'b000;
        if (in_beat.first) begin
          frame_t1 <= in_beat.t1;
        end

        if (!in_beat.edit) begin
          out_data  <= in_beat.data;
          out_keep  <= in_beat.keep;
          out_count <= count_of(in_beat.keep);
          out_last  <= in_beat.last;
          out_user  <= in_beat.last && (status.read_error || length_bad);
        end else if (!in_beat.last) begin
          out_data  <= word;
          out_keep  <= '1;
          out_count <= beat_count_t'(BEAT_BYTES);
          out_last  <= 1'b0;
          crc_state <= crc_next;
        end else begin
          out_data <= (word & lanes_of(in_beat.keep)) | placed[63:0];
          if (end_count > 4'd8) begin
            out_keep     <= '1;
            out_count    <= beat_count_t'(BEAT_BYTES);
            out_last     <= 1'b0;
            out_events   <= 3'b000;
            spill_data   <= placed[95:64];
            spill_count  <= end_count - 4'd8;
            spill_events <= events;
          end else begin
            out_keep  <= keep_of(end_count);
            out_count <= end_count;
            out_last  <= 1'b1;
          end
        end
      end
    end
  end

  assign m_axis_tvalid = out_valid && !shortfall_pending;
  assign m_axis_tdata  = out_data;
  assign m_axis_tkeep  = out_keep;
  assign m_axis_tlast  = out_last;
  assign m_axis_tuser  = out_user;

  // ===========================================================================
  // Shortfall after the last beat
  // ===========================================================================
  // The next frame is held back while the shortfall is counted out, so every
  // report belongs to the frame last accepted before it.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shortfall_pending <= 1'b0;
      shortfall         <= '0;
      shortfall_full    <= 1'b0;
    end else if (accept && out_last) begin
      shortfall_pending <= (out_shortfall != '0);
      shortfall         <= out_shortfall;
      shortfall_full    <= out_shortfall_full;
    end else if (shortfall_pending) begin
      shortfall_pending <= (shortfall > byte_count_t'(BEAT_BYTES));
      shortfall         <= shortfall_full ? shortfall - byte_count_t'(BEAT_BYTES) : '0;
      shortfall_full    <= (shortfall >= byte_count_t'(2 * BEAT_BYTES));
    end
  end

  // ===========================================================================
  // Byte report register
  // ===========================================================================
  // The count leaves one cycle after the acceptance or shortfall cycle it
  // belongs to, so no path runs from m_axis_tready to a port.

  logic [3:0] report_bytes;

  always_comb begin
    if (shortfall_pending) begin
      report_bytes = shortfall_full ? 4'(BEAT_BYTES) : shortfall[3:0];
    end else if (accept) begin
      report_bytes = out_report;
    end else begin
      report_bytes = 4'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_bytes <= '0;
    end else begin
      mac_bytes <= report_bytes;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcs_error    <= 1'b0;
      read_error   <= 1'b0;
      length_error <= 1'b0;
    end else begin
      fcs_error    <= accept && out_last && out_events[2];
      read_error   <= accept && out_last && out_events[1];
      length_error <= accept && out_last && out_events[0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tkeep != '0 && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0));

  a_only_last_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == '1);

  a_count_matches_keep :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> out_count == count_of(
      m_axis_tkeep
  ));

  a_abort_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tuser |-> m_axis_tlast);

  a_report_within_beat :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> out_report <= out_count);

  a_shortfall_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    shortfall_pending |-> !m_axis_tvalid && shortfall != '0);

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) report_bytes <= 4'(BEAT_BYTES));

  a_report_one_cycle_late :
  assert property (@(posedge clk) disable iff (!rst_n) mac_bytes != '0 |-> $past(
      accept || shortfall_pending
  ));

  a_spill_after_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |-> out_valid && !out_last);
`endif

endmodule
