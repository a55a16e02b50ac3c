// ============================================================================
// tb_top_models.sv
// Self-test of the host and memory models
// ============================================================================

module tb_top_models;
  import tb_top_pkg::*;

  localparam int unsigned IdW = 5;
  localparam int unsigned AddrW = 48;
  localparam int unsigned DataW = 512;

  // Lines of the read region, preloaded, and of the write region
  localparam longint unsigned ReadBase = 64'h1000;
  localparam longint unsigned WriteBase = 64'h2000;
  localparam int unsigned Pages = 8;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Host port against the register responder
  // --------------------------------------------------------------------------
  logic        h_awvalid;
  logic        h_awready;
  logic [15:0] h_awaddr;
  logic [ 2:0] h_awprot;
  logic        h_wvalid;
  logic        h_wready;
  logic [31:0] h_wdata;
  logic [ 3:0] h_wstrb;
  logic        h_bvalid;
  logic        h_bready;
  logic [ 1:0] h_bresp;
  logic        h_arvalid;
  logic        h_arready;
  logic [15:0] h_araddr;
  logic [ 2:0] h_arprot;
  logic        h_rvalid;
  logic        h_rready;
  logic [31:0] h_rdata;
  logic [ 1:0] h_rresp;

  tb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(h_awvalid),
      .awready(h_awready),
      .awaddr (h_awaddr),
      .awprot (h_awprot),
      .wvalid (h_wvalid),
      .wready (h_wready),
      .wdata  (h_wdata),
      .wstrb  (h_wstrb),
      .bvalid (h_bvalid),
      .bready (h_bready),
      .bresp  (h_bresp),
      .arvalid(h_arvalid),
      .arready(h_arready),
      .araddr (h_araddr),
      .arprot (h_arprot),
      .rvalid (h_rvalid),
      .rready (h_rready),
      .rdata  (h_rdata),
      .rresp  (h_rresp)
  );

  tb_reg_responder u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(h_awvalid),
      .awready(h_awready),
      .awaddr (h_awaddr),
      .wvalid (h_wvalid),
      .wready (h_wready),
      .wdata  (h_wdata),
      .wstrb  (h_wstrb),
      .bvalid (h_bvalid),
      .bready (h_bready),
      .bresp  (h_bresp),
      .arvalid(h_arvalid),
      .arready(h_arready),
      .araddr (h_araddr),
      .rvalid (h_rvalid),
      .rready (h_rready),
      .rdata  (h_rdata),
      .rresp  (h_rresp)
  );

  tb_axil_chk u_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(h_awvalid),
      .awready(h_awready),
      .awaddr (h_awaddr),
      .wvalid (h_wvalid),
      .wready (h_wready),
      .wdata  (h_wdata),
      .wstrb  (h_wstrb),
      .bvalid (h_bvalid),
      .bready (h_bready),
      .bresp  (h_bresp),
      .arvalid(h_arvalid),
      .arready(h_arready),
      .araddr (h_araddr),
      .rvalid (h_rvalid),
      .rready (h_rready),
      .rdata  (h_rdata),
      .rresp  (h_rresp),
      .irq    (8'h00)
  );

  // --------------------------------------------------------------------------
  // Memory model against the random master
  // --------------------------------------------------------------------------
  logic               m_awvalid;
  logic               m_awready;
  logic [    IdW-1:0] m_awid;
  logic [  AddrW-1:0] m_awaddr;
  logic [        7:0] m_awlen;
  logic               m_wvalid;
  logic               m_wready;
  logic [  DataW-1:0] m_wdata;
  logic [DataW/8-1:0] m_wstrb;
  logic               m_wlast;
  logic               m_bvalid;
  logic               m_bready;
  logic [    IdW-1:0] m_bid;
  logic [        1:0] m_bresp;
  logic               m_arvalid;
  logic               m_arready;
  logic [    IdW-1:0] m_arid;
  logic [  AddrW-1:0] m_araddr;
  logic [        7:0] m_arlen;
  logic               m_rvalid;
  logic               m_rready;
  logic [    IdW-1:0] m_rid;
  logic [  DataW-1:0] m_rdata;
  logic [        1:0] m_rresp;
  logic               m_rlast;

  tb_axi_driver u_driver (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  tb_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  tb_axi_chk #(
      .UniqueTags(1'b0),
      .WriteTags (32)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (3'd6),
      .awburst(2'b01),
      .awlock (1'b0),
      .awcache(4'b0011),
      .awprot (3'b010),
      .awuser (16'h0),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (3'd6),
      .arburst(2'b01),
      .arlock (1'b0),
      .arcache(4'b0011),
      .arprot (3'b010),
      .aruser (16'h0),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  // --------------------------------------------------------------------------
  // Host checks
  // --------------------------------------------------------------------------
  task automatic host_phase();
    logic [31:0] shadow[16];
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] expected;
    foreach (shadow[i]) shadow[i] = '0;
    for (int step = 0; step < 400; step++) begin
      logic [15:0] addr;
      logic [31:0] value;
      logic [ 3:0] strb;
      case ($urandom_range(
          9, 0
      ))
        0: addr = 16'h0040 + 16'(4 * $urandom_range(15, 0));
        1: addr = 16'h8000 + 16'(4 * $urandom_range(255, 0));
        default: addr = 16'(4 * $urandom_range(15, 0));
      endcase
      expected = addr >= 16'h8000 ? RespDecErr : (addr >= 16'h0040 ? RespSlvErr : RespOkay);
      if ($urandom_range(1, 0) == 1) begin
        value = $urandom;
        strb  = 4'($urandom);
        u_host.write(addr, value, strb, 1'b0, resp);
        if (resp !== expected) fail($sformatf("host write %h got %s", addr, resp_name(resp)));
        if (expected == RespOkay) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            if (strb[byte_index]) shadow[addr[5:2]][8*byte_index+:8] = value[8*byte_index+:8];
          end
        end
      end else begin
        u_host.read(addr, 1'b0, data, resp);
        if (resp !== expected) fail($sformatf("host read %h got %s", addr, resp_name(resp)));
        if (expected == RespOkay && data !== shadow[addr[5:2]]) begin
          fail($sformatf("host read %h = %h, expected %h", addr, data, shadow[addr[5:2]]));
        end
      end
    end
    if (u_host.aw_first_count == 0 || u_host.w_first_count == 0) begin
      fail("host model never put address before data or data before address");
    end
    $display("HOST aw first %0d, w first %0d, same cycle %0d", u_host.aw_first_count,
             u_host.w_first_count, u_host.same_cycle_count);
  endtask

  // --------------------------------------------------------------------------
  // Memory checks
  // --------------------------------------------------------------------------
  function automatic longint unsigned random_line(input longint unsigned base,
                                                  input int unsigned len);
    longint unsigned page;
    page = base + 64 * $urandom_range(Pages - 1, 0);
    return page + $urandom_range(63 - len, 0);
  endfunction

  task automatic random_traffic(input int unsigned reads, input int unsigned writes);
    fork
      for (int step = 0; step < reads; step++) begin
        int unsigned len;
        len = $urandom_range(15, 0);
        u_driver.read_burst(IdW'($urandom_range(7, 0)), random_line(ReadBase, len), len);
        repeat ($urandom_range(2, 0)) @(posedge clk);
      end
      for (int step = 0; step < writes; step++) begin
        int unsigned len;
        len = $urandom_range(15, 0);
        u_driver.write_burst(IdW'($urandom_range(7, 0)), random_line(WriteBase, len), len);
        repeat ($urandom_range(2, 0)) @(posedge clk);
      end
    join
    u_driver.drain(20000);
  endtask

  task automatic memory_phase();
    longint unsigned start;

    // Preload of the read region
    for (longint unsigned line = ReadBase; line < ReadBase + 64 * Pages; line++) begin
      logic [DataW-1:0] data;
      for (int part = 0; part < DataW / 32; part++) data[32*part+:32] = $urandom;
      u_mem.load_line(line * LineBytes, data);
      u_driver.shadow[line] = data;
    end

    // Reordering and interleaving under the random profile
    void'(u_mem.set_profile("random"));
    random_traffic(300, 200);
    $display("MEMORY random traffic done at cycle %0d", cycle);
    if (u_mem.reads_reordered == 0 || u_mem.reads_interleaved == 0 || u_mem.writes_reordered == 0) begin
      fail($sformatf(
           "no reordering seen: reads %0d, interleaved %0d, writes %0d",
           u_mem.reads_reordered,
           u_mem.reads_interleaved,
           u_mem.writes_reordered
           ));
    end

    // Written data reads back through the model
    void'(u_mem.set_profile("backpressure"));
    for (longint unsigned line = WriteBase; line < WriteBase + 64 * Pages; line += 16) begin
      u_driver.read_burst(IdW'(line / 16 % 8), line, 15);
    end
    u_driver.drain(100000);
    $display("MEMORY read-back done at cycle %0d", cycle);

    // Error range returns its response on reads and writes
    u_driver.err_low  = (ReadBase + 8) * LineBytes;
    u_driver.err_high = (ReadBase + 9) * LineBytes + 3;
    u_driver.err_resp = RespSlvErr;
    u_mem.add_error(u_driver.err_low, u_driver.err_high, RespSlvErr);
    void'(u_mem.set_profile("fast"));
    u_driver.read_burst(IdW'(3), ReadBase, 15);
    u_driver.write_burst(IdW'(4), ReadBase + 4, 7);
    u_driver.drain(1000);
    if (u_driver.err_beats_seen != 2 || u_driver.err_writes_seen != 1) begin
      fail($sformatf(
           "error range gave %0d read beats and %0d writes",
           u_driver.err_beats_seen,
           u_driver.err_writes_seen
           ));
    end

    // Fixed latency keeps the read channel full after the first beat
    void'(u_mem.set_profile("fixed200"));
    u_driver.rready_pct = 100;
    u_driver.first_latency = 0;
    repeat (4) @(posedge clk);
    start = cycle;
    for (int step = 0; step < 32; step++) begin
      u_driver.read_burst(IdW'(step % 32), ReadBase + 64 + 16 * step, 15);
    end
    u_driver.drain(5000);
    if (u_driver.first_latency != 200) begin
      fail($sformatf("fixed profile read latency %0d, expected 200", u_driver.first_latency));
    end
    if (u_driver.last_beat_cycle - start > 200 + 512 + 4) begin
      fail($sformatf("fixed profile took %0d cycles for 512 beats", u_driver.last_beat_cycle - start
           ));
    end
    $display("MEMORY reordered %0d, interleaved %0d, writes reordered %0d, beats checked %0d",
             u_mem.reads_reordered, u_mem.reads_interleaved, u_mem.writes_reordered,
             u_driver.beats_checked);
  endtask

  initial begin
    int unsigned seed;
    case_name = "top_models";
    // The flops start from random values, so reset is given a real falling
    // edge after time zero for the asynchronous resets to act on
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #0.4;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    fork
      host_phase();
      memory_phase();
    join
    $display("TEST top_models PASS");
    $finish;
  end

  initial begin
    #(2.5 * 400000);
    fail($sformatf(
         "watchdog expired: reads open %0d, writes open %0d, read queue %0d, aw %0d, b %0d",
         u_driver.reads_pending(),
         u_driver.writes_open,
         u_mem.read_q.size(),
         u_mem.aw_q.size(),
         u_mem.b_q.size()
         ));
  end

endmodule
