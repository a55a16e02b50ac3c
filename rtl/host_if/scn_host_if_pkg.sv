// ============================================================================
// scn_host_if_pkg.sv
// Host register map, address decode and byte merge
// ============================================================================

package scn_host_if_pkg;
  import scn_pkg::*;

  // ----------------------------------------------------------------------------
  // Register map
  // ----------------------------------------------------------------------------

  localparam logic [HostDataW-1:0] IdValue = 32'h5C10_0100;

  // Manager page, global registers
  localparam logic [PageAddrW-1:0] GlbId = 12'h000;
  localparam logic [PageAddrW-1:0] GlbQuantum = 12'h004;
  localparam logic [PageAddrW-1:0] GlbLpTags = 12'h008;
  localparam logic [PageAddrW-1:0] GlbHpWindow = 12'h00C;
  localparam logic [PageAddrW-1:0] GlbCtxStatus = 12'h010;

  // Isolation block of one context
  localparam logic [PageAddrW-1:0] IsoCtrl = 12'h000;
  localparam logic [PageAddrW-1:0] IsoMask = 12'h004;
  localparam logic [PageAddrW-1:0] IsoStream = 12'h008;
  localparam logic [PageAddrW-1:0] IsoWdog = 12'h00C;
  localparam logic [PageAddrW-1:0] IsoTbRate = 12'h010;
  localparam logic [PageAddrW-1:0] IsoTbDepth = 12'h014;
  localparam logic [PageAddrW-1:0] IsoHpBudget = 12'h018;
  localparam logic [PageAddrW-1:0] IsoWinFirst = 12'h020;
  localparam logic [PageAddrW-1:0] IsoWinLast = 12'h05C;

  // Window register within its 16-byte group
  localparam logic [1:0] WinBaseLo = 2'd0;
  localparam logic [1:0] WinBaseHi = 2'd1;
  localparam logic [1:0] WinLimitLo = 2'd2;
  localparam logic [1:0] WinLimitHi = 2'd3;

  // Context page
  localparam logic [PageAddrW-1:0] PageDoorbell = 12'h000;
  localparam logic [PageAddrW-1:0] PageTail = 12'h004;
  localparam logic [PageAddrW-1:0] PageHead = 12'h008;
  localparam logic [PageAddrW-1:0] PageRetire = 12'h00C;
  localparam logic [PageAddrW-1:0] PageRingLo = 12'h010;
  localparam logic [PageAddrW-1:0] PageRingHi = 12'h014;
  localparam logic [PageAddrW-1:0] PageRingSize = 12'h018;
  localparam logic [PageAddrW-1:0] PageSaveBase = 12'h01C;
  localparam logic [PageAddrW-1:0] PageStatus = 12'h020;
  localparam logic [PageAddrW-1:0] PageControl = 12'h024;
  localparam logic [PageAddrW-1:0] PageIrqStatus = 12'h028;
  localparam logic [PageAddrW-1:0] PageIrqEnable = 12'h02C;
  localparam logic [PageAddrW-1:0] PageCause = 12'h030;
  localparam logic [PageAddrW-1:0] PageAddrLo = 12'h034;
  localparam logic [PageAddrW-1:0] PageAddrHi = 12'h038;
  localparam logic [PageAddrW-1:0] PageCtrFirst = 12'h040;
  localparam logic [PageAddrW-1:0] PageCtrLast = 12'h05C;

  // ----------------------------------------------------------------------------
  // Read port of the fault unit
  // ----------------------------------------------------------------------------

  // A register of the fault unit is named by its word in the context page.
  // The counters follow in the order BUSY, STALL, RD_BYTES, WR_BYTES, each LO
  // then HI.
  localparam int unsigned FaultWordW = 5;
  localparam logic [FaultWordW-1:0] FaultWordCause = PageCause[6:2];
  localparam logic [FaultWordW-1:0] FaultWordAddrLo = PageAddrLo[6:2];
  localparam logic [FaultWordW-1:0] FaultWordAddrHi = PageAddrHi[6:2];
  localparam logic [FaultWordW-1:0] FaultWordBusyLo = PageCtrFirst[6:2];
  localparam logic [FaultWordW-1:0] FaultWordBusyHi = FaultWordBusyLo + 5'd1;
  localparam logic [FaultWordW-1:0] FaultWordStallLo = FaultWordBusyLo + 5'd2;
  localparam logic [FaultWordW-1:0] FaultWordStallHi = FaultWordBusyLo + 5'd3;
  localparam logic [FaultWordW-1:0] FaultWordReadLo = FaultWordBusyLo + 5'd4;
  localparam logic [FaultWordW-1:0] FaultWordReadHi = FaultWordBusyLo + 5'd5;
  localparam logic [FaultWordW-1:0] FaultWordWriteLo = FaultWordBusyLo + 5'd6;
  localparam logic [FaultWordW-1:0] FaultWordWriteHi = FaultWordBusyLo + 5'd7;

  // Cycles from a request on the port to its answer
  localparam int unsigned FaultReadLatency = 2;

  // ----------------------------------------------------------------------------
  // Field limits
  // ----------------------------------------------------------------------------

  localparam logic [3:0] RingLog2Low = 4'(RingLog2Min);
  localparam logic [3:0] RingLog2High = 4'(RingLog2Max);
  localparam logic [5:0] LpReadMax = 6'd30;
  localparam logic [4:0] LpWriteMax = 5'd16;
  localparam int unsigned WinPageHiW = MemAddrW - 32;
  localparam int unsigned RingBaseHiW = MemAddrW - 32;
  localparam int unsigned SaveBaseW = SpadAddrW - 12;

  // ----------------------------------------------------------------------------
  // Address decode
  // ----------------------------------------------------------------------------

  typedef struct packed {
    logic                 decerr;
    logic                 glb;
    logic                 iso;
    logic                 ctr;
    logic                 page;
    logic [CtxW-1:0]      ctx;
    logic [PageAddrW-1:0] offset;
  } host_dec_t;

  // Manager page: globals below 0x100, isolation blocks 0x100 to 0x4FF,
  // counters 0x800 to 0x8FF. Context pages 0x1000 to 0x8FFF.
  function automatic host_dec_t host_decode(input logic [HostAddrW-1:2] addr);
    host_dec_t dec;
    dec        = '0;
    dec.offset = {addr[PageAddrW-1:2], 2'b00};
    if (addr[15:12] == 4'h0) begin
      if (addr[11:8] == 4'h0) begin
        dec.glb = 1'b1;
      end else if (addr[11:8] <= 4'h4) begin
        dec.iso    = 1'b1;
        dec.ctx    = CtxW'(addr[11:7] - 5'd2);
        dec.offset = {5'b0, addr[6:2], 2'b00};
      end else if (addr[11:8] == 4'h8) begin
        dec.ctr    = 1'b1;
        dec.ctx    = addr[7:5];
        dec.offset = {7'b0, addr[4:2], 2'b00};
      end
    end else if (addr[15:12] <= 4'h8) begin
      dec.page = 1'b1;
      dec.ctx  = CtxW'(addr[15:12] - 4'h1);
    end else begin
      dec.decerr = 1'b1;
    end
    return dec;
  endfunction

  // ----------------------------------------------------------------------------
  // Byte merge
  // ----------------------------------------------------------------------------

  // Strobed bytes come from the write data, the others from the register's
  // own word, so a register's next value never depends on another register
  function automatic logic [HostDataW-1:0] host_merge(input logic [HostDataW-1:0] own,
                                                      input logic [HostDataW-1:0] data,
                                                      input logic [HostStrbW-1:0] strb);
    logic [HostDataW-1:0] word;
    for (int b = 0; b < int'(HostStrbW); b++) begin
      word[8*b+:8] = strb[b] ? data[8*b+:8] : own[8*b+:8];
    end
    return word;
  endfunction

endpackage
