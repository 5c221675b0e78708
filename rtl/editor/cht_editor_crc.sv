// =============================================================================
// cht_editor_crc.sv : CRC-32 update over up to eight bytes
// =============================================================================

module cht_editor_crc
  import cht_editor_pkg::*;
(
    input logic [31:0] state,
    input beat_data_t data,
    input beat_count_t count,
    output logic [31:0] next_state
);

  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;  // reflected 0x04C11DB7

  typedef logic [31:0][63:0] matrix_t;

  // Row r holds the data bits that feed state bit r after 64 bit steps from
  // a zero state. Bit 0 of the word is shifted in first.
  function automatic matrix_t build_matrix();
    matrix_t        rows;
    logic    [31:0] crc;
    logic           feedback;
    rows = '0;
    for (int column = 0; column < 64; column++) begin
      crc = '0;
      for (int step = 0; step < 64; step++) begin
        feedback = crc[0] ^ (step == column);
        crc      = crc >> 1;
        if (feedback) begin
          crc = crc ^ POLYNOMIAL;
        end
      end
      for (int row = 0; row < 32; row++) begin
        rows[row][column] = crc[row];
      end
    end
    return rows;
  endfunction

  localparam matrix_t MATRIX = build_matrix();

  // ===========================================================================
  // Partial beats
  // ===========================================================================
  // The state is folded into the first four data bytes, and the valid bytes
  // are shifted to the top of the word, which also drops the bytes past the
  // count. Leading zero bytes leave a zero state unchanged, so one 64-bit
  // matrix serves every byte count. State bytes that lie past a beat of fewer
  // than four bytes are carried around the matrix.

  beat_data_t merged;
  beat_data_t aligned;
  logic [31:0] carried;

  always_comb begin
    merged = data ^ {32'b0, state};
    case (count)
      4'd0: begin
        aligned = '0;
        carried = state;
      end
      4'd1: begin
        aligned = merged << 56;
        carried = state >> 8;
      end
      4'd2: begin
        aligned = merged << 48;
        carried = state >> 16;
      end
      4'd3: begin
        aligned = merged << 40;
        carried = state >> 24;
      end
      4'd4: begin
        aligned = merged << 32;
        carried = '0;
      end
      4'd5: begin
        aligned = merged << 24;
        carried = '0;
      end
      4'd6: begin
        aligned = merged << 16;
        carried = '0;
      end
      4'd7: begin
        aligned = merged << 8;
        carried = '0;
      end
      default: begin
        aligned = merged;
        carried = '0;
      end
    endcase
  end

  // ===========================================================================
  // Matrix
  // ===========================================================================

  always_comb begin
    for (int row = 0; row < 32; row++) begin
      next_state[row] = ^(aligned & MATRIX[row]) ^ carried[row];
    end
  end

endmodule
