// ============================================================================
// tb_axi_chk.sv
// Protocol checks on the AXI4 memory port
// ============================================================================

module tb_axi_chk
  import tb_top_pkg::*;
#(
    parameter int unsigned IdW        = 5,
    parameter int unsigned AddrW      = 48,
    parameter int unsigned DataW      = 512,
    parameter int unsigned UserW      = 16,
    parameter int unsigned WriteTags  = 16,
    parameter bit          UniqueTags = 1'b1,
    parameter int unsigned ResetEdges = 2
) (
    input logic clk,
    input logic rst_n,

    input logic               awvalid,
    input logic               awready,
    input logic [    IdW-1:0] awid,
    input logic [  AddrW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic [        2:0] awsize,
    input logic [        1:0] awburst,
    input logic               awlock,
    input logic [        3:0] awcache,
    input logic [        2:0] awprot,
    input logic [  UserW-1:0] awuser,
    input logic               wvalid,
    input logic               wready,
    input logic [  DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic               wlast,
    input logic               bvalid,
    input logic               bready,
    input logic [    IdW-1:0] bid,
    input logic [        1:0] bresp,
    input logic               arvalid,
    input logic               arready,
    input logic [    IdW-1:0] arid,
    input logic [  AddrW-1:0] araddr,
    input logic [        7:0] arlen,
    input logic [        2:0] arsize,
    input logic [        1:0] arburst,
    input logic               arlock,
    input logic [        3:0] arcache,
    input logic [        2:0] arprot,
    input logic [  UserW-1:0] aruser,
    input logic               rvalid,
    input logic               rready,
    input logic [    IdW-1:0] rid,
    input logic [  DataW-1:0] rdata,
    input logic [        1:0] rresp,
    input logic               rlast
);

  // --------------------------------------------------------------------------
  // Reset window
  // --------------------------------------------------------------------------
  // Counts edges since the release, so the synchronized release is known
  int unsigned release_edges;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 4) release_edges <= release_edges + 1;
  end
  wire in_reset = release_edges < ResetEdges;

  a_reset_quiet :
  assert property (@(posedge clk) in_reset |-> !awvalid && !wvalid && !arvalid && !rready && !bready)
  else
    fail($sformatf(
         "memory port valid or ready high in reset (aw %b w %b ar %b r %b b %b)",
         awvalid,
         wvalid,
         arvalid,
         rready,
         bready
         ));

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (in_reset) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awuser}
  ))
  else fail("AW dropped or changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (in_reset) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else fail("W dropped or changed before wready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (in_reset) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, aruser}
  ))
  else fail("AR dropped or changed before arready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (in_reset) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else fail("R dropped or changed before rready");

  a_b_stable :
  assert property (@(posedge clk) disable iff (in_reset) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else fail("B dropped or changed before bready");

  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {awvalid, wvalid, arvalid, rready, bready}
  ))
  else fail("memory port valid or ready unknown");

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  function automatic bit in_page(input logic [AddrW-1:0] addr, input logic [7:0] len);
    return (int'(addr[11:6]) + int'(len)) < 64;
  endfunction

  a_aw_shape :
  assert property (@(posedge clk) disable iff (in_reset) awvalid |->
      awlen <= 15 && awsize == 3'd6 && awburst == 2'b01 && awlock == 1'b0 &&
      awcache == 4'b0011 && awprot == 3'b010 && int'(awid) < WriteTags)
  else fail($sformatf("AW shape len %0d size %0d burst %0d id %0d", awlen, awsize, awburst, awid));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (in_reset) arvalid |->
      arlen <= 15 && arsize == 3'd6 && arburst == 2'b01 && arlock == 1'b0 &&
      arcache == 4'b0011 && arprot == 3'b010)
  else fail($sformatf("AR shape len %0d size %0d burst %0d", arlen, arsize, arburst));

  a_aw_4k :
  assert property (@(posedge clk) disable iff (in_reset) awvalid |-> in_page(awaddr, awlen))
  else fail($sformatf("AW at %h len %0d crosses 4 KiB", awaddr, awlen));

  a_ar_4k :
  assert property (@(posedge clk) disable iff (in_reset) arvalid |-> in_page(araddr, arlen))
  else fail($sformatf("AR at %h len %0d crosses 4 KiB", araddr, arlen));

  // Write data of a burst has no gaps once it has started
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (in_reset) wvalid && wready && !wlast |=> wvalid)
  else fail("gap inside W burst");

  // --------------------------------------------------------------------------
  // Outstanding bursts, WLAST and responses
  // --------------------------------------------------------------------------
  int unsigned     aw_lens            [     $];
  int unsigned     w_beat;
  int unsigned     read_lens          [2**IdW] [$];
  int unsigned     read_beat          [2**IdW];
  int unsigned     writes_open        [2**IdW];
  longint unsigned bursts_read = 0;
  longint unsigned bursts_written = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_beat = 0;
      for (int id = 0; id < 2 ** IdW; id++) begin
        read_lens[id].delete();
        read_beat[id]   = 0;
        writes_open[id] = 0;
      end
    end else if (!in_reset) begin
      if (arvalid && arready) begin
        if (UniqueTags && read_lens[arid].size() > 0) begin
          fail($sformatf("AR reuses read tag %0d while outstanding", arid));
        end
        read_lens[arid].push_back(arlen);
      end
      if (rvalid && rready) begin
        if (read_lens[rid].size() == 0) begin
          fail($sformatf("R beat for tag %0d with no burst outstanding", rid));
        end else begin
          if (rlast != (read_beat[rid] == read_lens[rid][0])) begin
            fail($sformatf("RLAST wrong on tag %0d beat %0d", rid, read_beat[rid]));
          end
          read_beat[rid]++;
          if (rlast) begin
            read_beat[rid] = 0;
            void'(read_lens[rid].pop_front());
            bursts_read++;
          end
        end
      end

      if (awvalid && awready) begin
        if (UniqueTags && writes_open[awid] > 0) begin
          fail($sformatf("AW reuses write tag %0d while outstanding", awid));
        end
        writes_open[awid]++;
        aw_lens.push_back(awlen);
      end
      if (wvalid && wready) begin
        if (aw_lens.size() == 0) fail("W beat before its AW");
        else begin
          if (wlast != (w_beat == aw_lens[0])) begin
            fail($sformatf("WLAST wrong at beat %0d of a %0d-beat burst", w_beat, aw_lens[0] + 1));
          end
          w_beat++;
          if (wlast) begin
            w_beat = 0;
            void'(aw_lens.pop_front());
          end
        end
      end
      if (bvalid && bready) begin
        if (writes_open[bid] == 0) fail($sformatf("B for tag %0d with no burst outstanding", bid));
        else writes_open[bid]--;
        bursts_written++;
      end
    end
  end

endmodule
