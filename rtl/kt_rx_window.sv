// Byte window of the frame at a header-aligned offset, filled as beats pass.
module kt_rx_window
  import kt_pkg::*;
#(
  parameter int unsigned Bytes = 32,
  localparam int unsigned LaneBytes = KT_DATA_W / 8,
  localparam int unsigned BeatIdxW = 3,
  localparam int unsigned QuadW = 6
) (
  input  logic [KT_DATA_W-1:0]      beat_i,
  input  logic [ BeatIdxW-1:0]      idx_i,     // beat index within the frame
  input  logic [    QuadW-1:0]      quad_i,    // window starts at frame byte 4*quad_i + 2
  input  logic [    Bytes-1:0][7:0] window_i,
  output logic [    Bytes-1:0][7:0] window_o
);

  // Every header length is a multiple of four bytes and the IP header starts
  // at byte 14, 18 or 22, so each offset is 2 mod 4 and the rotation needs
  // only three mux levels after a fixed two-byte turn.
  logic [LaneBytes-1:0][7:0] lanes;
  logic [LaneBytes-1:0][7:0] turn2, turn4, turn8, turn16;
  logic [BeatIdxW-1:0] head_beat;
  logic [BeatIdxW-1:0] tail_beat;
  logic [         5:0] cut;  // window bytes taken from the head beat

  assign lanes = beat_i;

  // ROTATION
  always_comb begin
    for (int j = 0; j < LaneBytes; j++) begin
      turn2[j] = lanes[(j+2)%LaneBytes];
    end
    for (int j = 0; j < LaneBytes; j++) begin
      turn4[j] = quad_i[0] ? turn2[(j+4)%LaneBytes] : turn2[j];
    end
    for (int j = 0; j < LaneBytes; j++) begin
      turn8[j] = quad_i[1] ? turn4[(j+8)%LaneBytes] : turn4[j];
    end
    for (int j = 0; j < LaneBytes; j++) begin
      turn16[j] = quad_i[2] ? turn8[(j+16)%LaneBytes] : turn8[j];
    end
  end

  // CAPTURE
  assign head_beat = BeatIdxW'(quad_i >> 3);
  assign tail_beat = head_beat + 1'b1;
  assign cut       = 6'd30 - {1'b0, quad_i[2:0], 2'b00};

  always_comb begin
    for (int i = 0; i < Bytes; i++) begin
      window_o[i] = window_i[i];
      if (6'(i) < cut) begin
        if (idx_i == head_beat) begin
          window_o[i] = turn16[i];
        end
      end else if (idx_i == tail_beat) begin
        window_o[i] = turn16[i];
      end
    end
  end

endmodule
