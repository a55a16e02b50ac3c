// ============================================================================
// tb_axil_chk.sv
// Protocol checks on the AXI4-Lite host port
// ============================================================================

module tb_axil_chk
  import tb_top_pkg::*;
#(
    parameter int unsigned AddrW      = 16,
    parameter int unsigned DataW      = 32,
    parameter int unsigned Lines      = 8,
    parameter int unsigned ResetEdges = 2
) (
    input logic clk,
    input logic rst_n,

    input logic               awvalid,
    input logic               awready,
    input logic [  AddrW-1:0] awaddr,
    input logic               wvalid,
    input logic               wready,
    input logic [  DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic               bvalid,
    input logic               bready,
    input logic [        1:0] bresp,
    input logic               arvalid,
    input logic               arready,
    input logic [  AddrW-1:0] araddr,
    input logic               rvalid,
    input logic               rready,
    input logic [  DataW-1:0] rdata,
    input logic [        1:0] rresp,
    input logic [  Lines-1:0] irq
);

  // --------------------------------------------------------------------------
  // Reset window
  // --------------------------------------------------------------------------
  int unsigned release_edges;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 4) release_edges <= release_edges + 1;
  end
  wire in_reset = release_edges < ResetEdges;

  a_reset_quiet :
  assert property (@(posedge clk) in_reset |->
      !awready && !wready && !arready && !bvalid && !rvalid && irq == '0)
  else fail("host port ready, valid or interrupt high in reset");

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (in_reset) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else fail("host AW dropped or changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (in_reset) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else fail("host W dropped or changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (in_reset) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else fail("host AR dropped or changed before arready");

  a_b_stable :
  assert property (@(posedge clk) disable iff (in_reset) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else fail("host B dropped or changed before bready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (in_reset) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else fail("host R dropped or changed before rready");

  a_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq}
  ))
  else fail("host port output or interrupt unknown");

  // --------------------------------------------------------------------------
  // One write and one read at a time
  // --------------------------------------------------------------------------
  int unsigned writes_open;
  int unsigned reads_open;
  int unsigned aw_count;
  int unsigned w_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open = 0;
      reads_open  = 0;
      aw_count    = 0;
      w_count     = 0;
    end else if (!in_reset) begin
      if (awvalid && awready) aw_count++;
      if (wvalid && wready) w_count++;
      if (aw_count > 0 && w_count > 0) begin
        aw_count--;
        w_count--;
        writes_open++;
      end
      if (bvalid && bready) begin
        if (writes_open == 0) fail("host B with no write outstanding");
        else writes_open--;
      end
      if (arvalid && arready) reads_open++;
      if (rvalid && rready) begin
        if (reads_open == 0) fail("host R with no read outstanding");
        else reads_open--;
      end
    end
  end

endmodule
