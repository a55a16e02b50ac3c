// ============================================================================
// scn_sram_sp.sv
// Single-port RAM wrapper, one-cycle read latency
// ============================================================================

module scn_sram_sp #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Accesses are dropped while rst_n is low, so a requester that is still in
  // reset cannot write the array.
  logic access_enable;
  logic write_enable;

  assign access_enable = ce & rst_n;
  assign write_enable  = access_enable & we;

  // ----------------------------------------------------------------------------
  // Target selection
  // ----------------------------------------------------------------------------

`ifdef SCN_ASAP7
  // Arrays up to MaxFlopBits stay in flops on every target. Larger ones take
  // the shallowest macro that holds WORDS, tiled across WIDTH.
  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned MaxMacros = 8;
  localparam bit UseMacro = (WORDS * WIDTH > MaxFlopBits);
  localparam bit UseDeep = (WORDS == 2048);
  localparam bit UseShallow = (WORDS <= 64);
  localparam bit UseMedium = !UseDeep && !UseShallow && (WORDS <= 256);
  localparam int unsigned MacroWords = UseDeep ? 2048 : (UseShallow ? 64 : 256);
  localparam int unsigned MacroWidth = UseDeep ? 39 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned MacroCount = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = MacroCount * MacroWidth;
  localparam bit MacroShapeOk = (UseDeep || UseShallow || UseMedium) && (MacroCount <= MaxMacros);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ----------------------------------------------------------------------------
  // Behavioral array
  // ----------------------------------------------------------------------------

  // Contents start unknown. A read in the cycle of a write returns the old
  // word, as the macro does.
  if (!UseMacro) begin : g_array

    logic [WIDTH-1:0] storage_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (access_enable) begin
        rdata_q <= storage_q[addr];
      end
    end

    assign rdata = rdata_q;

  end

`ifdef SCN_ASAP7

  // ----------------------------------------------------------------------------
  // ASAP7 macros
  // ----------------------------------------------------------------------------

  if (UseMacro && MacroShapeOk) begin : g_macro

    // Spare macro bits are written as zero and never read
    logic [PaddedWidth-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    logic [ MacroAddrW-1:0] macro_addr;

    assign macro_wdata = PaddedWidth'(wdata);
    assign macro_addr  = MacroAddrW'(addr);

    for (genvar m = 0; m < MacroCount; m++) begin : g_column
      if (UseDeep) begin : g_deep
        fakeram7_2048x39 u_macro (
            .rd_out (macro_rdata[m*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (write_enable),
            .wd_in  (macro_wdata[m*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (access_enable)
        );
      end else if (UseShallow) begin : g_shallow
        fakeram7_64x256 u_macro (
            .rd_out (macro_rdata[m*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (write_enable),
            .wd_in  (macro_wdata[m*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (access_enable)
        );
      end else begin : g_medium
        fakeram7_256x256 u_macro (
            .rd_out (macro_rdata[m*MacroWidth+:MacroWidth]),
            .addr_in(macro_addr),
            .we_in  (write_enable),
            .wd_in  (macro_wdata[m*MacroWidth+:MacroWidth]),
            .clk    (clk),
            .ce_in  (access_enable)
        );
      end
    end

    assign rdata = macro_rdata[WIDTH-1:0];

  end

  if (UseMacro && !MacroShapeOk) begin : g_unsupported
    $error("scn_sram_sp: no ASAP7 mapping for %0d x %0d", WORDS, WIDTH);
  end

`endif

endmodule
