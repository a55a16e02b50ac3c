// ============================================================================
// scn_dma_rd_align.sv
// Rotation of a read beat into scratchpad words
// ============================================================================

module scn_dma_rd_align
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    localparam int unsigned WinWords = 5
) (
    input  logic [    MemDataW-1:0]                   beat_data,
    input  logic [             3:0]                   rot,
    input  logic [    BeatEndW-1:0]                   start_byte,
    input  logic [    BeatEndW-1:0]                   finish_byte,
    input  logic [SpadWordBits-1:0]                   lower_src,
    input  logic [SpadWordBits-1:0]                   upper_src,
    output logic [    WinWords-1:0][SpadWordBits-1:0] word_data
);

  localparam int unsigned WinBytes = WinWords * SpadWordB;

  logic [WinBytes*8-1:0] window_data;
  logic [  WinBytes-1:0] byte_valid;

  // Rotate the beat into a five-word window aligned to scratchpad words
  assign window_data = {{(WinBytes * 8 - MemDataW) {1'b0}}, beat_data} << {rot, 3'b000};

  always_comb begin
    for (int b = 0; b < int'(WinBytes); b++) begin
      byte_valid[b] = (BeatEndW'(b) >= start_byte) & (BeatEndW'(b) < finish_byte);
    end
  end

  // Bytes outside the beat come from the lower or upper source word
  always_comb begin
    for (int k = 0; k < int'(WinWords); k++) begin
      for (int b = 0; b < int'(SpadWordB); b++) begin
        if (byte_valid[k*SpadWordB+b]) begin
          word_data[k][b*8+:8] = window_data[(k*SpadWordB+b)*8+:8];
        end else if (BeatEndW'(k * SpadWordB + b) < start_byte) begin
          word_data[k][b*8+:8] = lower_src[b*8+:8];
        end else begin
          word_data[k][b*8+:8] = upper_src[b*8+:8];
        end
      end
    end
  end

endmodule
