// =============================================================================
// cht_editor_tag.sv : delay tag insert, rewrite and strip
// =============================================================================

module cht_editor_tag
  import cht_pkg::*;
  import cht_editor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        job_valid,
    output logic        job_ready,
    input  editor_job_t job,

    input  logic            in_valid,
    output logic            in_ready,
    input  editor_rx_beat_t in_beat,

    output logic              out_valid,
    input  logic              out_ready,
    output editor_edit_beat_t out_beat
);

  typedef logic [RX_COUNT_W-1:0] data_bytes_t;

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic               in_frame;
  edit_op_e           op;
  logic        [ 1:0] position;  // output beat, saturates at 3
  data_bytes_t        remaining;  // output data bytes from this beat on
  logic               data_done;  // last received beat taken
  logic               out_done;  // last output beat formed
  logic        [31:0] hold_data;
  logic        [ 7:0] flags;
  logic        [15:0] ethertype;
  time_t              frame_t1;
  len_t               frame_length;

  // ===========================================================================
  // Frame start
  // ===========================================================================

  edit_op_e           job_op;
  data_bytes_t        length_offset;
  len_t               short_limit;
  data_bytes_t        short_rest;
  data_bytes_t        start_rest;
  byte_count_t        job_charge;
  logic               out_free;
  logic               can_start;
  logic               start;

  always_comb begin
    case (job.mode)
      EDIT_INSERT: job_op = job.tag_present ? OP_REWRITE : OP_INSERT;
      EDIT_STRIP:  job_op = job.tag_present ? OP_STRIP : OP_KEEP;
      default:     job_op = OP_PASS;
    endcase

    // Output data bytes after the first beat: the edited length, at least
    // the padded minimum, less the FCS and one beat. The compare is made on
    // the job length so that it runs beside the subtraction.
    case (job_op)
      OP_INSERT: begin
        length_offset = data_bytes_t'(FCS_BYTES + BEAT_BYTES - TAG_BYTES);
        short_limit   = len_t'(MIN_FRAME);
        short_rest    = data_bytes_t'(MIN_FRAME + TAG_BYTES - FCS_BYTES - BEAT_BYTES);
      end
      OP_STRIP: begin
        length_offset = data_bytes_t'(TAG_BYTES + FCS_BYTES + BEAT_BYTES);
        short_limit   = len_t'(MIN_FRAME + TAG_BYTES);
        short_rest    = data_bytes_t'(MIN_FRAME - FCS_BYTES - BEAT_BYTES);
      end
      default: begin
        length_offset = data_bytes_t'(FCS_BYTES + BEAT_BYTES);
        short_limit   = len_t'(MIN_FRAME);
        short_rest    = data_bytes_t'(MIN_FRAME - FCS_BYTES - BEAT_BYTES);
      end
    endcase
    start_rest = (job.length < short_limit) ? short_rest :
                 data_bytes_t'(job.length) - length_offset;

    // Charge as transmission selection forms it. Unlike the output length,
    // it does not pad a job below 64 bytes except in a strip.
    case (job_op)
      OP_INSERT: begin
        job_charge = byte_count_t'(job.length) + byte_count_t'(TAG_BYTES);
      end
      OP_STRIP: begin
        if (job.length < short_limit) begin
          job_charge = byte_count_t'(MIN_FRAME);
        end else begin
          job_charge = byte_count_t'(job.length) - byte_count_t'(TAG_BYTES);
        end
      end
      default: begin
        job_charge = byte_count_t'(job.length);
      end
    endcase
  end

  assign out_free  = !out_valid || out_ready;
  assign can_start = !in_frame && job_valid && out_free;

  // ===========================================================================
  // Current and next beat
  // ===========================================================================
  // A frame in strip mode always takes its beats from the beat register, so
  // the following beat, with its FCS bytes already removed, is known when
  // the current one is edited. Other frames take a beat straight from the FCS
  // stage when the register is empty. The register costs a strip-mode frame
  // one cycle of latency after an input gap, but no cycle between
  // back-to-back frames.

  logic            stored_valid;
  editor_rx_beat_t stored;
  logic            frame_strip;
  logic            job_strip;
  logic            strip_mode;
  logic            beat_valid;
  editor_rx_beat_t beat;
  logic            next_valid;
  beat_data_t      next_data;
  logic            take;

  assign frame_strip = (op == OP_STRIP) || (op == OP_KEEP);
  assign job_strip   = (job_op == OP_STRIP) || (job_op == OP_KEEP);
  assign strip_mode  = in_frame ? frame_strip : job_strip;
  assign beat_valid  = stored_valid || (in_valid && !strip_mode);
  assign beat        = stored_valid ? stored : in_beat;
  assign next_valid  = stored_valid && (stored.last || in_valid);
  assign next_data   = (stored_valid && !stored.last) ? in_beat.data : '0;
  assign in_ready    = !stored_valid || take;

  assign start       = can_start && beat_valid;
  assign job_ready   = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_valid <= 1'b0;
    end else if (!stored_valid) begin
      stored_valid <= in_valid && !take;
    end else if (take) begin
      stored_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && !(take && !stored_valid)) begin
      stored <= in_beat;
    end
  end

  // ===========================================================================
  // Beat plan
  // ===========================================================================
  // An insert forms the third output beat from the held half of the second
  // received beat. A strip forms every output beat after the first from the
  // current beat and the one after it.

  logic takes_input;
  logic beat_ready;
  logic step_in;
  logic step_out;
  logic draining;

  always_comb begin
    takes_input = !data_done && !((op == OP_INSERT) && (position == 2'd2));
    draining    = out_done && !data_done;
    beat_ready  = beat_valid && ((op != OP_STRIP) || next_valid);

    if (!in_frame) begin
      step_in  = start;
      step_out = start;
    end else if (draining) begin
      step_in  = beat_valid;
      step_out = 1'b0;
    end else begin
      step_in  = takes_input && out_free && beat_ready;
      step_out = out_free && (!takes_input || beat_ready);
    end
    take = step_in;
  end

  // ===========================================================================
  // Edited beat
  // ===========================================================================

  beat_data_t word;
  beat_data_t next_word;
  beat_data_t edited;
  logic       delay_slot;
  logic       edit_last;
  beat_keep_t edit_keep;

  assign word      = data_done ? '0 : beat.data;
  assign next_word = data_done ? '0 : next_data;

  always_comb begin
    edited     = word;
    delay_slot = 1'b0;
    case (op)
      OP_INSERT: begin
        if (position == 2'd1) begin
          edited = {8'h00, flags, ethertype[7:0], ethertype[15:8], word[31:0]};
        end else if (position == 2'd2) begin
          edited     = {hold_data, 32'h0};
          delay_slot = 1'b1;
        end
      end
      OP_REWRITE: begin
        if (position == 2'd1) begin
          edited = {8'h00, flags, word[47:0]};
        end else if (position == 2'd2) begin
          edited     = {word[63:32], 32'h0};
          delay_slot = 1'b1;
        end
      end
      OP_STRIP: begin
        if (position == 2'd1) begin
          edited = {next_word[63:32], word[31:0]};
        end else begin
          edited = next_word;
        end
      end
      default: ;
    endcase

    edit_last = (remaining <= data_bytes_t'(BEAT_BYTES));
    edit_keep = edit_last ? keep_of(beat_count_t'(remaining)) : '1;
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (step_out) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_out) begin
      if (!in_frame) begin
        out_beat.data       <= beat.data;
        out_beat.keep       <= (job_op == OP_PASS) ? beat.keep : '1;
        out_beat.last       <= (job_op == OP_PASS) && beat.last;
        out_beat.first      <= 1'b1;
        out_beat.edit       <= (job_op != OP_PASS);
        out_beat.delay_slot <= 1'b0;
        out_beat.t1         <= job.t1;
        out_beat.length     <= job.length;
        out_beat.charge     <= job_charge;
      end else begin
        out_beat.data       <= edited;
        out_beat.keep       <= (op == OP_PASS) ? beat.keep : edit_keep;
        out_beat.last       <= (op == OP_PASS) ? beat.last : edit_last;
        out_beat.first      <= 1'b0;
        out_beat.edit       <= (op != OP_PASS);
        out_beat.delay_slot <= delay_slot;
        out_beat.t1         <= frame_t1;
        out_beat.length     <= frame_length;
      end
    end
  end

  // ===========================================================================
  // Frame control
  // ===========================================================================

  logic data_done_next;
  logic out_done_next;

  always_comb begin
    data_done_next = data_done || (step_in && beat.last);
    out_done_next  = out_done || (step_out && ((op == OP_PASS) ? beat.last : edit_last));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame  <= 1'b0;
      op        <= OP_PASS;
      position  <= '0;
      remaining <= '0;
      data_done <= 1'b0;
      out_done  <= 1'b0;
    end else if (!in_frame) begin
      if (start) begin
        in_frame  <= !((job_op == OP_PASS) && beat.last);
        op        <= job_op;
        position  <= 2'd1;
        remaining <= start_rest;
        data_done <= beat.last;
        out_done  <= 1'b0;
      end
    end else begin
      in_frame  <= !(data_done_next && out_done_next);
      data_done <= data_done_next;
      out_done  <= out_done_next;
      if (step_out) begin
        position  <= (position == 2'd3) ? position : position + 2'd1;
        remaining <= remaining - data_bytes_t'(BEAT_BYTES);
      end
    end
  end

  // Hold data and job fields
  always_ff @(posedge clk) begin
    if (start) begin
      hold_data    <= '0;
      flags        <= {job.marked, job.shaped, 4'b0000, job.latency_class};
      ethertype    <= beat.ethertype;
      frame_t1     <= job.t1;
      frame_length <= job.length;
    end else if (in_frame && step_out && (op == OP_INSERT) && (position == 2'd1)) begin
      hold_data <= word[63:32];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));

  a_edit_never_short_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_beat.edit && (out_beat.first || out_beat.delay_slot) |-> !out_beat.last);

  a_stored_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stored_valid && !take |=> stored_valid && $stable(
      stored
  ));

  a_strip_step_sees_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_frame && step_out && takes_input && (op == OP_STRIP) |-> next_valid);

  a_no_step_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_frame && !start |-> !step_in && !step_out);
`endif

endmodule
