// ============================================================================
// scn_sram_sp_chk.sv
// Assertions and shadow copy for scn_sram_sp
// ============================================================================

module scn_sram_sp_chk #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ce,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [     WIDTH-1:0] wdata,
    input logic [     WIDTH-1:0] rdata
);

  // Set by reset and cleared by the first clock edge after it. A reset pulse
  // that falls between two edges leaves no trace in $past, so it is caught here.
  logic reset_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_recent_q <= 1'b1;
    end else begin
      reset_recent_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Request checks
  // ----------------------------------------------------------------------------

  a_ce_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ce))
  else $error("%m: ce is unknown");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) ce |-> !$isunknown({we, addr}))
  else $error("%m: we or addr unknown during an access");

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) ce |-> 32'(addr) < WORDS)
  else $error("%m: address past the last word");

  // ----------------------------------------------------------------------------
  // Shadow copy
  // ----------------------------------------------------------------------------

  // The shadow keeps every written word, so any mapping of the wrapper (flops
  // or macros) is checked against the same reference. Contents survive reset
  // like the RAM itself.
  logic [WIDTH-1:0] shadow       [int unsigned];
  logic             read_check_q;
  logic [WIDTH-1:0] expected_q;
  logic             access;

  assign access = ce && rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_check_q <= 1'b0;
    end else begin
      read_check_q <= access && shadow.exists(32'(addr));
      if (access && shadow.exists(32'(addr))) begin
        expected_q <= shadow[32'(addr)];
      end
      // Blocking, so the read above sees the old word
      /* verilator lint_off BLKSEQ */
      if (access && we) begin
        shadow[32'(addr)] = wdata;
      end
      /* verilator lint_on BLKSEQ */
    end
  end

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_check_q |-> rdata == expected_q)
  else $error("%m: read data differs from the last write");

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ce |=> $stable(rdata) || reset_recent_q)
  else $error("%m: read data changed without an access");

endmodule
