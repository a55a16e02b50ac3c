// ============================================================================
// fakeram7_64x256.v
// Simulation model of the ASAP7 fakeram macro
// ============================================================================

// One port, whole-word writes, read data registered and held while ce_in is
// low. A write returns the word's old contents on rd_out (read before write),
// and the scn_sram_sp behavioral array does the same.
module fakeram7_64x256 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output reg [255:0] rd_out;
  input [5:0] addr_in;
  input we_in;
  input [255:0] wd_in;
  input clk;
  input ce_in;

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule
