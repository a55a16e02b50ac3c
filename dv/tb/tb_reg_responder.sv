// ============================================================================
// tb_reg_responder.sv
// Small AXI4-Lite register slave for host model self-tests
// ============================================================================

module tb_reg_responder #(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32,
    parameter int unsigned Regs  = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic               awvalid,
    output logic               awready,
    input  logic [  AddrW-1:0] awaddr,
    input  logic               wvalid,
    output logic               wready,
    input  logic [  DataW-1:0] wdata,
    input  logic [DataW/8-1:0] wstrb,
    output logic               bvalid,
    input  logic               bready,
    output logic [        1:0] bresp,
    input  logic               arvalid,
    output logic               arready,
    input  logic [  AddrW-1:0] araddr,
    output logic               rvalid,
    input  logic               rready,
    output logic [  DataW-1:0] rdata,
    output logic [        1:0] rresp
);

  // Registers at 0x000 to 0x03C, SLVERR from 0x040 to 0x07C, DECERR at 0x8000 and up
  logic [  DataW-1:0] regs      [Regs];
  logic [  AddrW-1:0] aw_addr_q;
  logic [  DataW-1:0] w_data_q;
  logic [DataW/8-1:0] w_strb_q;
  bit                 aw_held;
  bit                 w_held;

  function automatic logic [1:0] decode(input logic [AddrW-1:0] addr);
    if (addr >= AddrW'(16'h8000)) return 2'b11;
    if (addr >= AddrW'(Regs * 4) && addr < AddrW'(Regs * 8)) return 2'b10;
    return 2'b00;
  endfunction

  // Released two edges after rst_n, like the block it stands in for
  logic [1:0] release_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else release_q <= {release_q[0], 1'b1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !release_q[1]) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= '0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rdata   <= '0;
      rresp   <= '0;
      aw_held = 1'b0;
      w_held  = 1'b0;
      foreach (regs[i]) regs[i] = '0;
    end else begin
      // Write address and data in either order
      if (awvalid && awready) begin
        aw_addr_q = awaddr;
        aw_held   = 1'b1;
      end
      if (wvalid && wready) begin
        w_data_q = wdata;
        w_strb_q = wstrb;
        w_held   = 1'b1;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if (aw_held && w_held && !bvalid) begin
        int unsigned index;
        index = int'(aw_addr_q[AddrW-1:2]);
        if (decode(aw_addr_q) == 2'b00 && index < Regs) begin
          for (int byte_index = 0; byte_index < DataW / 8; byte_index++) begin
            if (w_strb_q[byte_index]) regs[index][8*byte_index+:8] = w_data_q[8*byte_index+:8];
          end
        end
        bvalid <= 1'b1;
        bresp  <= decode(aw_addr_q);
        aw_held = 1'b0;
        w_held  = 1'b0;
      end
      awready <= !aw_held && !(awvalid && awready) && ($urandom_range(3, 0) != 0);
      wready  <= !w_held && !(wvalid && wready) && ($urandom_range(3, 0) != 0);

      // Read
      if (rvalid && rready) rvalid <= 1'b0;
      if (arvalid && arready) begin
        int unsigned index;
        index = int'(araddr[AddrW-1:2]);
        rvalid <= 1'b1;
        rresp  <= decode(araddr);
        rdata  <= (decode(araddr) == 2'b00 && index < Regs) ? regs[index] : '0;
      end
      arready <= !rvalid && !(arvalid && arready) && ($urandom_range(3, 0) != 0);
    end
  end

endmodule
