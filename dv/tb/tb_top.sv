// ============================================================================
// tb_top.sv
// Top-level testbench of the NPU, driven by case files
// ============================================================================

module tb_top;
  import tb_top_pkg::*;

  localparam int unsigned HostAddrW = 16;
  localparam int unsigned HostDataW = 32;
  localparam int unsigned MemIdW = 5;
  localparam int unsigned MemAddrW = 48;
  localparam int unsigned MemDataW = 512;
  localparam int unsigned MemUserW = 16;
  localparam longint unsigned LeadTimeout = 200_000;

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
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
  // Ports
  // --------------------------------------------------------------------------
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [  HostAddrW-1:0] s_axil_awaddr;
  logic [            2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [  HostDataW-1:0] s_axil_wdata;
  logic [HostDataW/8-1:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [  HostAddrW-1:0] s_axil_araddr;
  logic [            2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [  HostDataW-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;

  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [     MemIdW-1:0] m_axi_awid;
  logic [   MemAddrW-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awlock;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic [   MemUserW-1:0] m_axi_awuser;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [   MemDataW-1:0] m_axi_wdata;
  logic [ MemDataW/8-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [     MemIdW-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [     MemIdW-1:0] m_axi_arid;
  logic [   MemAddrW-1:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arlock;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic [   MemUserW-1:0] m_axi_aruser;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic [     MemIdW-1:0] m_axi_rid;
  logic [   MemDataW-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  logic [   NumLines-1:0] irq;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  scn_npu_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awuser  (m_axi_awuser),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_aruser  (m_axi_aruser),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Models and checkers
  // --------------------------------------------------------------------------
  tb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  tb_axi_chk u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awuser (m_axi_awuser),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .aruser (m_axi_aruser),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  tb_axil_chk u_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .irq    (irq)
  );

  tb_axi_stream_mon u_stream_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awlen  (m_axi_awlen),
      .awuser (m_axi_awuser),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .arlen  (m_axi_arlen),
      .aruser (m_axi_aruser),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rlast  (m_axi_rlast)
  );

  // Probes bound inside the design read the cycle from the tile package
  always @(negedge clk) tb_tile_pkg::now_cycle = cycle;

  logic [NumLines-1:0] irq_prev;
  initial irq_prev = '0;
  always @(posedge clk) begin
    for (int line = 0; line < NumLines; line++) begin
      if (irq[line] === 1'b1 && irq_prev[line] !== 1'b1) u_stream_mon.note_irq(line);
    end
    irq_prev <= irq;
  end

  tb_cover u_cover (
      .clk           (clk),
      .rst_n         (rst_n),
      .cycle         (cycle),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awuser  (m_axi_awuser),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_aruser  (m_axi_aruser),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  tb_irq_mon u_irq_mon (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .irq  (irq)
  );

  tb_watchdog u_watchdog (
      .clk  (clk),
      .cycle(cycle)
  );

  // Cycle of the latest host write response, for marks taken at a write
  longint unsigned write_response_cycle;
  initial write_response_cycle = 0;
  always @(posedge clk) begin
    if (s_axil_bvalid && s_axil_bready) write_response_cycle = cycle;
  end

  // Stream IDs seen on the memory port, printed for the case log
  bit [MemUserW-1:0] user_seen[$];
  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready) begin
      if (!(m_axi_aruser inside {user_seen})) user_seen.push_back(m_axi_aruser);
    end
  end

  // --------------------------------------------------------------------------
  // Host commands
  // --------------------------------------------------------------------------
  longint unsigned marks       [string];
  logic     [31:0] kept        [string];
  string           case_dir;
  int unsigned     line_number;

  function automatic logic [HostAddrW-1:0] ctx_page(input int unsigned ctx,
                                                    input int unsigned offset);
    return HostAddrW'(32'h1000 + ctx * 32'h1000 + offset);
  endfunction

  task automatic host_write(input logic [HostAddrW-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [1:0] expected);
    logic [1:0] resp;
    u_host.write(addr, data, strb, 1'b0, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "line %0d: write %h = %h got %s, expected %s",
           line_number,
           addr,
           data,
           resp_name(
               resp
           ),
           resp_name(
               expected
           )
           ));
    end
  endtask

  task automatic host_read(input logic [HostAddrW-1:0] addr, output logic [31:0] data,
                           input logic [1:0] expected);
    logic [1:0] resp;
    u_host.read(addr, 1'b0, data, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "line %0d: read %h got %s, expected %s",
           line_number,
           addr,
           resp_name(
               resp
           ),
           resp_name(
               expected
           )
           ));
    end
  endtask

  // Reads that found the two HI values of a counter different
  int unsigned counter_retries = 0;

  // Reads a 48-bit counter as HI, LO, HI and retries when the halves tear
  task automatic read_counter(input logic [HostAddrW-1:0] addr, output longint unsigned value);
    logic [31:0] high_first;
    logic [31:0] low;
    logic [31:0] high_second;
    for (int attempt = 0; attempt < 8; attempt++) begin
      host_read(addr + 4, high_first, RespOkay);
      host_read(addr, low, RespOkay);
      host_read(addr + 4, high_second, RespOkay);
      if (high_first[31:16] != 16'h0 || high_second[31:16] != 16'h0) begin
        fail($sformatf("line %0d: counter at %h reads %h and %h in its reserved high bits",
                       line_number, addr + 4, high_first, high_second));
      end
      if (high_first == high_second) begin
        value = {16'h0, high_first[15:0], low};
        return;
      end
      counter_retries++;
    end
    fail($sformatf("line %0d: counter at %h keeps tearing", line_number, addr));
  endtask

  task automatic reset_pulse(input int unsigned cycles, input bit with_read,
                             input logic [HostAddrW-1:0] addr, input logic [31:0] expected);
    longint unsigned release_cycle;
    logic [31:0] data;
    logic [1:0] resp;
    fork
      begin
        @(posedge clk);
        #0.4;
        rst_n = 1'b0;
        repeat (cycles) @(posedge clk);
        #0.4;
        rst_n = 1'b1;
        release_cycle = cycle;
        // The block starts its rings again from the first tile
        tb_tile_pkg::clear_all();
      end
      if (with_read) begin
        // Offered while the block is in reset, so it must wait for the release
        @(negedge rst_n);
        @(posedge clk);
        u_host.read(addr, 1'b1, data, resp);
        if (resp !== RespOkay || data !== expected) begin
          fail($sformatf(
               "line %0d: read %h after reset got %h %s, expected %h OKAY",
               line_number,
               addr,
               data,
               resp_name(
                   resp
               ),
               expected
               ));
        end
        $display("RESET read of %h returned %0d cycles after the release", addr,
                 cycle - release_cycle);
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Case files
  // --------------------------------------------------------------------------
  function automatic int open_case_file(input string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  task automatic load_memory();
    int fd;
    int count;
    longint unsigned addr;
    logic [MemDataW-1:0] data;
    fd = open_case_file("mem_init.hex");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h\n", addr, data);
      if (count == 2) u_mem.load_line(addr, data);
      else if (count > 0) fail("bad line in mem_init.hex");
      else break;
    end
    $fclose(fd);
  endtask

  task automatic compare_memory(output int unsigned mismatches);
    int fd;
    int count;
    longint unsigned addr;
    logic [MemDataW-1:0] expected;
    logic [MemDataW/8-1:0] mask;
    logic [MemDataW-1:0] actual;
    bit listed[longint unsigned];
    int unsigned checked;
    mismatches = 0;
    checked = 0;
    fd = open_case_file("expected.hex");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h %h %h\n", addr, expected, mask);
      if (count != 3) begin
        if (count > 0) fail("bad line in expected.hex");
        break;
      end
      listed[addr/LineBytes] = 1'b1;
      actual = u_mem.read_line(addr);
      checked++;
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        if (mask[byte_index] && actual[8*byte_index+:8] !== expected[8*byte_index+:8]) begin
          mismatches++;
          if (mismatches <= 16) begin
            $display("MISMATCH %h byte %0d: expected %h, observed %h", addr + byte_index,
                     byte_index, expected[8*byte_index+:8], actual[8*byte_index+:8]);
          end
        end
      end
    end
    $fclose(fd);
    foreach (u_mem.written[line]) begin
      if (!listed.exists(line)) begin
        mismatches++;
        if (mismatches <= 16) $display("MISMATCH unexpected write to line %h", line * LineBytes);
      end
    end
    $display("MEMORY %0d lines compared, %0d mismatches", checked, mismatches);
  endtask

  task automatic check_interrupts();
    int fd;
    int count;
    int unsigned line;
    int unsigned rises_min;
    int unsigned rises_max;
    int unsigned level;
    fd = open_case_file("expected_irq.txt");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d\n", line, rises_min, rises_max, level);
      if (count != 4) begin
        if (count > 0) fail("bad line in expected_irq.txt");
        break;
      end
      if (u_irq_mon.rises[line] < rises_min || u_irq_mon.rises[line] > rises_max) begin
        fail($sformatf(
             "irq %0d rose %0d times, expected %0d to %0d",
             line,
             u_irq_mon.rises[line],
             rises_min,
             rises_max
             ));
      end
      if (irq[line] !== level[0]) begin
        fail($sformatf("irq %0d ends at %b, expected %0d", line, irq[line], level));
      end
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Tiles, shares and target figures
  // --------------------------------------------------------------------------
  longint unsigned lead_cycles[tb_tile_pkg::NumCtx];
  longint unsigned counter_busy[int unsigned];
  longint unsigned counter_stall[int unsigned];
  real             metrics    [string];

  task automatic load_tiles();
    int fd;
    int count;
    int unsigned ctx;
    tb_tile_pkg::tile_t tile;
    int unsigned final_k;
    int unsigned last_of_job;
    fd = open_case_file("tiles.txt");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d\n", ctx, tile.job, tile.cycles, final_k,
                      last_of_job, tile.opcode, tile.pairing, tile.out_fmt, tile.notes);
      if (count != 9) begin
        if (count > 0) fail("bad line in tiles.txt");
        break;
      end
      tile.final_k     = final_k[0];
      tile.last_of_job = last_of_job[0];
      tb_tile_pkg::tiles[ctx].push_back(tile);
    end
    $fclose(fd);
    tb_tile_pkg::clear_all();
  endtask

  // Waits for the commit of one model tile of a context, then until its end
  // plus delta, less the lead of a doorbell measured earlier
  task automatic wait_tile(input int unsigned ctx, input int unsigned index, input int delta,
                           input longint unsigned timeout, input int lead_ctx);
    longint unsigned start;
    longint signed target;
    start = cycle;
    while (tb_tile_pkg::tile_cursor[ctx] <= index) begin
      if (cycle - start > timeout) begin
        fail($sformatf("line %0d: tile %0d of context %0d not committed within %0d cycles",
                       line_number, index, ctx, timeout));
      end
      @(posedge clk);
    end
    target = longint'(tb_tile_pkg::tile_commit_cycle(ctx, index)) +
        longint'(tb_tile_pkg::tiles[ctx][index].cycles) + delta;
    if (lead_ctx >= 0) target -= longint'(lead_cycles[lead_ctx]);
    while (longint'(cycle) < target) @(posedge clk);
    $display("WAIT_TILE context %0d tile %0d committed at %0d, released at %0d", ctx, index,
             tb_tile_pkg::tile_commit_cycle(ctx, index), cycle);
  endtask

  // Writes with no host delay until the write is accepted; SLVERR is expected
  // while the context is RESETTING
  task automatic write_until_okay(input logic [HostAddrW-1:0] addr, input logic [31:0] data,
                                  input longint unsigned timeout);
    logic [1:0] resp;
    longint unsigned start;
    int unsigned refused;
    start   = cycle;
    refused = 0;
    forever begin
      u_host.write(addr, data, 4'hF, 1'b1, resp);
      if (resp == RespOkay) break;
      if (resp != RespSlvErr) fail($sformatf("line %0d: write %h got %s", line_number, addr,
                                             resp_name(resp)));
      refused++;
      if (cycle - start > timeout) begin
        fail($sformatf("line %0d: write %h refused for %0d cycles", line_number, addr, timeout));
      end
    end
    $display("WRITE %h accepted at cycle %0d after %0d refusals", addr, cycle, refused);
  endtask

  // Shares of array cycles in one window, printed under a label, and the
  // largest deviation from the weighted shares in points
  function automatic real window_deviation(input string label, input longint unsigned low,
                                           input longint unsigned window,
                                           input int unsigned ctxs[$],
                                           input int unsigned weights[$],
                                           input int unsigned weight_sum,
                                           output longint unsigned total);
    longint unsigned part[$];
    real worst;
    worst = 0.0;
    total = 0;
    foreach (ctxs[i]) begin
      part.push_back(tb_tile_pkg::cycles_in(ctxs[i], low, low + window));
      total += part[i];
    end
    foreach (ctxs[i]) begin
      real share;
      real target;
      share  = total == 0 ? 0.0 : 100.0 * real'(part[i]) / real'(total);
      target = 100.0 * real'(weights[i]) / real'(weight_sum);
      $display("METRIC %s context %0d weight %0d %0.2f%% (target %0.2f%%)", label, ctxs[i],
               weights[i], share, target);
      if (share - target > worst) worst = share - target;
      if (target - share > worst) worst = target - share;
    end
    return worst;
  endfunction

  task automatic check_share(input string mark, input longint unsigned window,
                             input int unsigned min_windows, input real tolerance,
                             input int unsigned ctxs[$], input int unsigned weights[$]);
    longint unsigned start;
    longint unsigned stop;
    int unsigned weight_sum;
    int unsigned checked;
    real worst;
    start = tb_tile_pkg::first_commit_after(ctxs[0], marks[mark]);
    stop  = '1;
    weight_sum = 0;
    foreach (ctxs[i]) begin
      int unsigned last;
      longint unsigned first;
      longint unsigned end_of_backlog;
      first = tb_tile_pkg::first_commit_after(ctxs[i], marks[mark]);
      if (first == 0) fail($sformatf("context %0d ran no tile", ctxs[i]));
      if (first < start) start = first;
      // The backlog of a context ends when its last model tile commits
      last = tb_tile_pkg::tiles[ctxs[i]].size() - 1;
      end_of_backlog = tb_tile_pkg::tile_commit_cycle(ctxs[i], last);
      if (end_of_backlog == 0) fail($sformatf("context %0d did not run all its tiles", ctxs[i]));
      if (end_of_backlog < stop) stop = end_of_backlog;
      weight_sum += weights[i];
    end
    checked = 0;
    worst   = 0.0;
    for (int unsigned index = 1; start + (index + 1) * window <= stop; index++) begin
      longint unsigned low;
      longint unsigned total;
      real deviation;
      low = start + index * window;
      deviation = window_deviation($sformatf("share window %0d", index), low, window, ctxs,
                                   weights, weight_sum, total);
      if (deviation > worst) worst = deviation;
      $display("SHARE window %0d from %0d: %0d array cycles of %0d", index, low, total, window);
      checked++;
    end
    $display("METRIC share_worst_deviation %0.2f points over %0d windows", worst, checked);
    if (checked < min_windows) begin
      fail($sformatf("only %0d windows after the first while all contexts were backlogged", checked));
    end
    if (worst > tolerance) begin
      fail($sformatf("share off by %0.2f points, allowed %0.2f", worst, tolerance));
    end
  endtask

  // Bytes per window of one stream ID between its first and last burst
  task automatic check_bucket(input int unsigned user, input int unsigned rate_8_8,
                              input longint unsigned depth, input longint unsigned window);
    longint unsigned first;
    longint unsigned last;
    longint unsigned total;
    int unsigned checked;
    real rate;
    if (!u_stream_mon.issues.exists(user) || u_stream_mon.issues[user].size() < 2) begin
      fail($sformatf("stream %h issued no bursts while watched", user));
    end
    rate  = real'(rate_8_8) / 256.0;
    first = u_stream_mon.issues[user][0].cycle;
    last  = u_stream_mon.issues[user][$].cycle;
    total = u_stream_mon.issued_between(user, first, last + 1);
    $display("METRIC tbkt stream %h %0.3f bytes per cycle over %0d cycles (configured %0.3f)", user,
             real'(total) / real'(last - first + 1), last - first + 1, rate);
    checked = 0;
    for (longint unsigned low = first; low + window <= last; low += window) begin
      longint unsigned bytes;
      real low_bound;
      real high_bound;
      bytes      = u_stream_mon.issued_between(user, low, low + window);
      high_bound = rate * real'(window) + real'(depth) + 1024.0;
      low_bound  = rate * real'(window) - real'(depth) - 1024.0;
      $display("TBKT window from %0d: %0d bytes, allowed %0.0f to %0.0f", low, bytes, low_bound,
               high_bound);
      if (real'(bytes) > high_bound || real'(bytes) < low_bound) begin
        fail($sformatf("stream %h moved %0d bytes in %0d cycles from %0d, allowed %0.0f to %0.0f",
                       user, bytes, window, low, low_bound, high_bound));
      end
      checked++;
    end
    if (checked < 2) fail($sformatf("stream %h gave only %0d full windows", user, checked));
  endtask

  // Bucket settings of a watched stream, each taking effect at a write response
  typedef struct {
    longint unsigned response;
    bit              is_depth;
    longint unsigned value;
  } bucket_step_t;

  localparam longint unsigned SettleCycles = 8;

  bucket_step_t bucket_steps[int unsigned][$];

  // Value of a bucket setting that the spec allows for a decision in a cycle:
  // the settled value, or during the settling cycles of a write either value.
  // A rate of zero is unlimited, so it counts as the largest rate.
  function automatic longint unsigned bucket_setting(input int unsigned user, input bit is_depth,
                                                     input longint unsigned at, input bit largest);
    longint unsigned result;
    bit found;
    found  = 1'b0;
    result = 0;
    foreach (bucket_steps[user][i]) begin
      if (bucket_steps[user][i].is_depth == is_depth &&
          bucket_steps[user][i].response + SettleCycles <= at) begin
        result = bucket_steps[user][i].value;
        found  = 1'b1;
      end
    end
    if (!found) fail($sformatf("stream %h has no bucket %s", user, is_depth ? "depth" : "rate"));
    if (!is_depth && result == 0) result = '1;
    foreach (bucket_steps[user][i]) begin
      longint unsigned value;
      if (bucket_steps[user][i].is_depth != is_depth || bucket_steps[user][i].response > at ||
          bucket_steps[user][i].response + SettleCycles <= at) begin
        continue;
      end
      value = bucket_steps[user][i].value;
      if (!is_depth && value == 0) value = '1;
      if (largest ? value > result : value < result) result = value;
    end
    return result;
  endfunction

  // Bytes over every span from one burst of a stream to a later one, both
  // cycles included, against the upper bound of the bucket. Settings given
  // by BUCKET lines take the place of the fixed ones: the larger rate in the
  // settling cycles of a write, and at the start of a span the largest depth
  // set so far, because a lowered depth may leave the bucket above it.
  task automatic check_bucket_every(input int unsigned user, input int unsigned rate_8_8,
                                    input longint unsigned depth);
    int unsigned count;
    int unsigned intervals;
    real worst_margin;
    longint unsigned worst_low;
    longint unsigned worst_high;
    longint unsigned worst_bytes;
    longint unsigned first;
    longint unsigned gained[];
    longint unsigned unlimited[];
    bit follow;
    if (!u_stream_mon.issues.exists(user) || u_stream_mon.issues[user].size() < 2) begin
      fail($sformatf("stream %h issued no bursts while watched", user));
    end
    if (rate_8_8 == 0) fail($sformatf("stream %h has no bucket rate to check", user));
    count        = u_stream_mon.issues[user].size();
    intervals    = 0;
    worst_margin = 0.0;
    worst_low    = 0;
    worst_high   = 0;
    worst_bytes  = 0;

    // Tokens gained up to each cycle, in 1/256 bytes
    follow = bucket_steps.exists(user) && bucket_steps[user].size() > 0;
    first  = u_stream_mon.issues[user][0].cycle;
    if (follow) begin
      longint unsigned span;
      span      = u_stream_mon.issues[user][$].cycle - first + 1;
      gained    = new[span + 1];
      unlimited = new[span + 1];
      gained[0]    = 0;
      unlimited[0] = 0;
      for (longint unsigned at = 0; at < span; at++) begin
        longint unsigned rate;
        rate = bucket_setting(user, 1'b0, first + at, 1'b1);
        gained[at+1]    = gained[at] + (rate == '1 ? 0 : rate);
        unlimited[at+1] = unlimited[at] + (rate == '1 ? 1 : 0);
      end
    end

    for (int unsigned low = 0; low < count; low++) begin
      longint unsigned bytes;
      longint unsigned start;
      longint unsigned start_depth;
      start = u_stream_mon.issues[user][low].cycle;
      if (low > 0 && u_stream_mon.issues[user][low-1].cycle == start) continue;
      start_depth = depth;
      if (follow) begin
        start_depth = 0;
        foreach (bucket_steps[user][i]) begin
          if (bucket_steps[user][i].is_depth && bucket_steps[user][i].response <= start &&
              bucket_steps[user][i].value > start_depth) begin
            start_depth = bucket_steps[user][i].value;
          end
        end
      end
      bytes = 0;
      for (int unsigned high = low; high < count; high++) begin
        longint unsigned span;
        longint unsigned stop;
        real bound;
        bytes += u_stream_mon.issues[user][high].bytes;
        stop = u_stream_mon.issues[user][high].cycle;
        if (high + 1 < count && u_stream_mon.issues[user][high+1].cycle == stop) continue;
        span = stop - start + 1;
        if (!follow) begin
          bound = real'(start_depth) + real'(span) * real'(rate_8_8) / 256.0 + 1024.0;
        end else if (unlimited[stop-first+1] != unlimited[start-first]) begin
          continue;
        end else begin
          bound = real'(start_depth) + real'(gained[stop-first+1] - gained[start-first]) / 256.0
                  + 1024.0;
        end
        intervals++;
        if (intervals == 1 || real'(bytes) - bound > worst_margin) begin
          worst_margin = real'(bytes) - bound;
          worst_low    = start;
          worst_high   = stop;
          worst_bytes  = bytes;
        end
      end
    end
    $display("METRIC tbkt_every stream %h %0d intervals, worst %0d bytes from cycle %0d to %0d, %0.1f bytes over the bound",
             user, intervals, worst_bytes, worst_low, worst_high, worst_margin);
    if (worst_margin > 0.0) begin
      fail($sformatf("stream %h issued %0d bytes in the %0d cycles from %0d to %0d, %0.1f above TB_DEPTH + T x TB_RATE / 256 + 1,024 (interface specification, section 6.12)",
                     user, worst_bytes, worst_high - worst_low + 1, worst_low, worst_high,
                     worst_margin));
    end
  endtask

  // Write addresses of one stream between two marks, against a limit on the
  // longest run without one, and the number of them that fell in the longest
  // run without a burst of a stream that waits for tokens
  task automatic check_aw_passing(input int unsigned waiting, input int unsigned other,
                                  input longint unsigned from, input longint unsigned stop,
                                  input int unsigned least, input longint unsigned longest);
    longint unsigned previous;
    longint unsigned worst;
    longint unsigned worst_at;
    longint unsigned idle_low;
    longint unsigned idle_high;
    int unsigned issued;
    int unsigned passed;
    if (!u_stream_mon.watched.exists(waiting) || !u_stream_mon.watched.exists(other)) begin
      fail($sformatf("AW_PASSING of streams %h and %h, not both watched", waiting, other));
    end

    // Longest run of the waiting stream without a burst
    previous  = from;
    idle_low  = from;
    idle_high = from;
    foreach (u_stream_mon.issues[waiting][i]) begin
      longint unsigned at;
      at = u_stream_mon.issues[waiting][i].cycle;
      if (at < from || at >= stop) continue;
      if (at - previous > idle_high - idle_low) begin
        idle_low  = previous;
        idle_high = at;
      end
      previous = at;
    end
    if (stop - previous > idle_high - idle_low) begin
      idle_low  = previous;
      idle_high = stop;
    end

    // Runs of the other stream without a write address
    previous = from;
    worst    = 0;
    worst_at = from;
    issued   = 0;
    passed   = 0;
    foreach (u_stream_mon.write_addresses[other][i]) begin
      longint unsigned at;
      at = u_stream_mon.write_addresses[other][i];
      if (at < from || at >= stop) continue;
      if (at - previous > worst) begin
        worst    = at - previous;
        worst_at = previous;
      end
      if (at > idle_low && at < idle_high) passed++;
      previous = at;
      issued++;
    end
    if (issued == 0) begin
      worst    = stop - from;
      worst_at = from;
    end
    $display("METRIC aw_passing stream %h issued %0d write addresses from cycle %0d to %0d, longest run without one %0d cycles from cycle %0d (limit %0d), %0d of them while stream %h issued nothing from cycle %0d to %0d",
             other, issued, from, stop, worst, worst_at, longest, passed, waiting, idle_low,
             idle_high);
    if (worst > longest) begin
      fail($sformatf("stream %h issued no write address for %0d cycles from cycle %0d, limit %0d",
                     other, worst, worst_at, longest));
    end
    if (passed < least) begin
      fail($sformatf("stream %h issued %0d write addresses while stream %h issued nothing from cycle %0d to %0d, the case needs %0d",
                     other, passed, waiting, idle_low, idle_high, least));
    end
  endtask

  // W beats of one stream from a mark, each owned by the stream of its write
  // address, from the first beat to the last against a share of the port
  // rate. Both cycles count, so a store at the port rate gives its full rate.
  task automatic check_w_rate(input int unsigned user, input string mark,
                              input int unsigned beats, input int unsigned percent);
    longint unsigned first;
    longint unsigned last;
    longint unsigned span;
    int unsigned seen;
    real rate;
    real least;
    if (!u_stream_mon.watched.exists(user)) begin
      fail($sformatf("W_RATE of stream %h, not watched", user));
    end
    seen  = 0;
    first = 0;
    last  = 0;
    if (u_stream_mon.write_beats.exists(user)) begin
      foreach (u_stream_mon.write_beats[user][i]) begin
        longint unsigned at;
        at = u_stream_mon.write_beats[user][i];
        if (at < marks[mark]) continue;
        if (seen == 0) first = at;
        last = at;
        seen++;
      end
    end
    if (seen == 0) begin
      fail($sformatf("line %0d: stream %h wrote no W beat after %s (cycle %0d)", line_number, user,
                     mark, marks[mark]));
    end
    if (seen != beats) begin
      fail($sformatf("line %0d: stream %h wrote %0d W beats after %s, the case expects %0d",
                     line_number, user, seen, mark, beats));
    end
    span  = last - first + 1;
    rate  = real'(seen) * real'(MemDataW / 8) / real'(span);
    least = real'(percent) * real'(MemDataW / 8) / 100.0;
    $display("METRIC w_rate stream %h %0d W beats from cycle %0d to %0d in %0d cycles, %0.1f bytes per cycle (at least %0.1f)",
             user, seen, first, last, span, rate, least);
    if (100 * longint'(seen) < longint'(percent) * longint'(span)) begin
      defer_fail($sformatf("stream %h wrote %0d W beats after %s in %0d cycles from cycle %0d, %0.1f bytes per cycle, below %0d%% of the port's %0d (%0.1f)",
                           user, seen, mark, span, first, rate, percent, MemDataW / 8, least));
    end
  endtask

  // Upper bound of the bucket content, tracked cycle by cycle from the first
  // burst of the stream with the most lenient setting the spec allows. A
  // burst issued while the bound is negative breaks the bucket rule.
  task automatic check_bucket_bound(input int unsigned user);
    longint signed bound;
    longint signed smallest;
    longint unsigned first;
    longint unsigned last;
    longint unsigned bytes;
    int unsigned index;
    int unsigned bursts;
    if (!u_stream_mon.issues.exists(user) || u_stream_mon.issues[user].size() < 2) begin
      fail($sformatf("stream %h issued no bursts while watched", user));
    end
    first = u_stream_mon.issues[user][0].cycle;
    last  = u_stream_mon.issues[user][$].cycle;
    // The bucket starts full, so it holds at most the largest depth set so far
    bound = 0;
    foreach (bucket_steps[user][i]) begin
      if (bucket_steps[user][i].is_depth && bucket_steps[user][i].response <= first &&
          longint'(bucket_steps[user][i].value) > bound) begin
        bound = longint'(bucket_steps[user][i].value);
      end
    end
    bound    = bound * 256;
    smallest = bound;
    index    = 0;
    bursts   = 0;
    bytes    = 0;
    for (longint unsigned at = first; at <= last; at++) begin
      longint unsigned rate;
      longint signed depth;
      rate  = bucket_setting(user, 1'b0, at, 1'b1);
      depth = longint'(bucket_setting(user, 1'b1, at, 1'b1)) * 256;
      if (rate == '1) bound = depth > bound ? depth : bound;
      else if (bound < depth) bound = bound + longint'(rate) < depth ? bound + longint'(rate) : depth;
      while (index < u_stream_mon.issues[user].size() && u_stream_mon.issues[user][index].cycle == at) begin
        if (bound < smallest) smallest = bound;
        if (bound < 0) begin
          fail($sformatf("stream %h issued %0d bytes at cycle %0d while its bucket held at most %0.1f bytes",
                         user, u_stream_mon.issues[user][index].bytes, at, real'(bound) / 256.0));
        end
        bound -= longint'(u_stream_mon.issues[user][index].bytes) * 256;
        bytes += u_stream_mon.issues[user][index].bytes;
        bursts++;
        index++;
      end
    end
    $display("METRIC bucket_bound stream %h %0d bursts, %0d bytes from cycle %0d to %0d, least bound before a burst %0.1f bytes",
             user, bursts, bytes, first, last, real'(smallest) / 256.0);
  endtask

  // Bytes per window from the settling of a write to the last burst before a
  // mark, against the least the spec allows a stream that waits for tokens only
  task automatic check_bucket_floor(input int unsigned user, input longint unsigned from,
                                    input longint unsigned stop_mark, input longint unsigned window);
    longint unsigned last;
    int unsigned checked;
    last = 0;
    foreach (u_stream_mon.issues[user][i]) begin
      if (u_stream_mon.issues[user][i].cycle < stop_mark) last = u_stream_mon.issues[user][i].cycle;
    end
    checked = 0;
    for (longint unsigned low = from + SettleCycles; low + window <= last; low += window) begin
      longint unsigned bytes;
      longint unsigned rate;
      longint unsigned depth;
      longint unsigned depth_most;
      real least;
      real most;
      rate  = bucket_setting(user, 1'b0, low, 1'b0);
      depth = bucket_setting(user, 1'b1, low, 1'b1);
      // A bucket keeps content above a lowered depth, so the ceiling takes
      // the largest depth set so far
      depth_most = depth;
      foreach (bucket_steps[user][i]) begin
        if (bucket_steps[user][i].is_depth && bucket_steps[user][i].response <= low &&
            bucket_steps[user][i].value > depth_most) begin
          depth_most = bucket_steps[user][i].value;
        end
      end
      if (rate != bucket_setting(user, 1'b0, low + window - 1, 1'b0)) begin
        fail($sformatf("stream %h rate changes inside the window from %0d", user, low));
      end
      bytes   = u_stream_mon.issued_between(user, low, low + window);
      least   = real'(rate) / 256.0 * real'(window) - real'(depth) - 1024.0;
      most    = real'(rate) / 256.0 * real'(window) + real'(depth_most) + 1024.0;
      $display("BUCKET window from %0d: %0d bytes, rate %0.3f, allowed %0.0f to %0.0f", low, bytes,
               real'(rate) / 256.0, least, most);
      if (real'(bytes) < least || real'(bytes) > most) begin
        fail($sformatf("stream %h moved %0d bytes in %0d cycles from %0d, allowed %0.0f to %0.0f",
                       user, bytes, window, low, least, most));
      end
      checked++;
    end
    $display("METRIC bucket_floor stream %h %0d windows of %0d cycles from cycle %0d", user,
             checked, window, from + SettleCycles);
    if (checked < 2) fail($sformatf("stream %h gave only %0d full windows after %0d", user,
                                     checked, from));
  endtask

  // Shares of array cycles in consecutive windows from a mark plus an offset
  task automatic check_share_from(input longint unsigned start, input longint unsigned window,
                                  input int unsigned windows, input real tolerance,
                                  input int unsigned ctxs[$], input int unsigned weights[$]);
    int unsigned weight_sum;
    real worst;
    weight_sum = 0;
    foreach (ctxs[i]) begin
      int unsigned last;
      longint unsigned first;
      longint unsigned end_of_backlog;
      first = tb_tile_pkg::first_commit[ctxs[i]];
      if (tb_tile_pkg::commits[ctxs[i]] == 0 || first > start) begin
        fail($sformatf("context %0d had not started by cycle %0d", ctxs[i], start));
      end
      last = tb_tile_pkg::tiles[ctxs[i]].size() - 1;
      end_of_backlog = tb_tile_pkg::tile_commit_cycle(ctxs[i], last);
      if (end_of_backlog == 0) fail($sformatf("context %0d did not run all its tiles", ctxs[i]));
      if (end_of_backlog < start + windows * window) begin
        fail($sformatf("context %0d ran out of tiles at %0d, before the windows end at %0d",
                       ctxs[i], end_of_backlog, start + windows * window));
      end
      weight_sum += weights[i];
    end
    worst = 0.0;
    for (int unsigned index = 0; index < windows; index++) begin
      longint unsigned low;
      longint unsigned total;
      real deviation;
      low = start + index * window;
      deviation = window_deviation($sformatf("share_from %0d window %0d", start, index), low,
                                   window, ctxs, weights, weight_sum, total);
      if (deviation > worst) worst = deviation;
      $display("SHARE window from %0d: %0d array cycles of %0d", low, total, window);
    end
    $display("METRIC share_from %0d worst deviation %0.2f points over %0d windows (allowed %0.2f)",
             start, worst, windows, tolerance);
    if (worst > tolerance) begin
      fail($sformatf("share from %0d off by %0.2f points, allowed %0.2f", start, worst, tolerance));
    end
  endtask

  // Counters of a context from its own page and the manager page
  task automatic check_counters(input int unsigned ctx, input int unsigned user,
                                output longint unsigned busy, output longint unsigned stall);
    longint unsigned page_value[4];
    longint unsigned manager_value[4];
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    for (int index = 0; index < 4; index++) begin
      read_counter(ctx_page(ctx, 'h040 + 8 * index), page_value[index]);
      read_counter(HostAddrW'(32'h800 + ctx * 32'h20 + 8 * index), manager_value[index]);
      if (page_value[index] != manager_value[index]) begin
        fail($sformatf("context %0d counter %0d reads %0d in its page and %0d in the manager page",
                       ctx, index, page_value[index], manager_value[index]));
      end
    end
    busy        = page_value[0];
    stall       = page_value[1];
    read_bytes  = u_stream_mon.read_data_bytes.exists(user) ? u_stream_mon.read_data_bytes[user] : 0;
    write_bytes = u_stream_mon.write_strb_bytes.exists(user) ? u_stream_mon.write_strb_bytes[user] : 0;
    $display("COUNTERS context %0d busy %0d stall %0d read %0d written %0d", ctx, busy, stall,
             page_value[2], page_value[3]);
    $display("COUNTERS context %0d testbench: model array cycles %0d in %0d tiles, read %0d, written %0d",
             ctx, tb_tile_pkg::model_cycles[ctx], tb_tile_pkg::commits[ctx], read_bytes,
             write_bytes);
    if (page_value[2] != read_bytes) begin
      fail($sformatf("context %0d read %0d bytes by its counter, %0d on the memory port", ctx,
                     page_value[2], read_bytes));
    end
    if (page_value[3] != write_bytes) begin
      fail($sformatf("context %0d wrote %0d bytes by its counter, %0d on the memory port", ctx,
                     page_value[3], write_bytes));
    end
    if (busy < tb_tile_pkg::model_cycles[ctx]) begin
      fail($sformatf("context %0d busy %0d cycles, below the %0d array cycles of its tiles", ctx,
                     busy, tb_tile_pkg::model_cycles[ctx]));
    end
    if (tb_tile_pkg::model_cycles[ctx] > 0) begin
      $display("METRIC counters_busy_over_model context %0d %0.2f%%", ctx,
               100.0 * real'(busy) / real'(tb_tile_pkg::model_cycles[ctx]));
    end
  endtask

  // The counter and scheduler checks let the case run on after a finding, so
  // that the later checks still report, and the case fails at its end
  string deferred_problem = "";

  function automatic void defer_fail(input string text);
    $display("DEFERRED FAIL %s", text);
    if (deferred_problem == "") deferred_problem = text;
  endfunction

  // Keeps the first problem of a check and prints the first few, so that a
  // check reports more than its first finding before it fails
  function automatic void note_problem(inout string first, inout int unsigned count,
                                       input string text);
    if (count < 8) $display("PROBLEM %s", text);
    if (count == 0) first = text;
    count++;
  endfunction

  // Upper bounds of a counter at this cycle: busy and stall by the
  // scheduler's pulses so far, bytes by the stream's port counts so far and
  // by the model's totals
  function automatic longint unsigned counter_bound(input int unsigned ctx, input int unsigned user,
                                                    input int unsigned index,
                                                    input longint unsigned model_read,
                                                    input longint unsigned model_write);
    longint unsigned port;
    case (index)
      0: return tb_tile_pkg::busy_pulses[ctx];
      1: return tb_tile_pkg::stall_pulses[ctx];
      2: begin
        port = u_stream_mon.read_data_bytes.exists(user) ? u_stream_mon.read_data_bytes[user] : 0;
        return port < model_read ? port : model_read;
      end
      default: begin
        port = u_stream_mon.write_strb_bytes.exists(user) ? u_stream_mon.write_strb_bytes[user] : 0;
        return port < model_write ? port : model_write;
      end
    endcase
  endfunction

  // Reads every counter of the contexts from both pages, manager and context
  // page of one counter back to back in alternating order, until every
  // context's interrupt line is high. Each value must not fall below the
  // last value read of that counter from either page, nor exceed its bound.
  task automatic sweep_counters(input longint unsigned timeout, input int unsigned ctxs[$],
                                input int unsigned users[$], input longint unsigned reads[$],
                                input longint unsigned writes[$]);
    string names[4] = '{"BUSY", "STALL", "RD_BYTES", "WR_BYTES"};
    longint unsigned last[int unsigned];
    int unsigned rises[int unsigned];
    longint unsigned stop;
    int unsigned sweeps;
    int unsigned values;
    int unsigned problems;
    string problem;
    problems = 0;
    problem = "";
    stop   = cycle + timeout;
    sweeps = 0;
    values = 0;
    forever begin
      bit all_done;
      all_done = 1'b1;
      foreach (ctxs[i]) if (irq[ctxs[i]] !== 1'b1) all_done = 1'b0;
      if (all_done) break;
      if (cycle >= stop) fail($sformatf("line %0d: counter sweep still running after %0d cycles",
                                        line_number, timeout));
      for (int index = 0; index < 4; index++) begin
        foreach (ctxs[i]) begin
          for (int order = 0; order < 2; order++) begin
            bit manager;
            logic [HostAddrW-1:0] addr;
            longint unsigned value;
            longint unsigned bound;
            int unsigned key;
            manager = (order ^ (sweeps & 1)) != 0;
            addr = manager ? HostAddrW'(32'h800 + ctxs[i] * 32'h20 + 8 * index) :
                ctx_page(ctxs[i], 'h040 + 8 * index);
            read_counter(addr, value);
            bound = counter_bound(ctxs[i], users[i], index, reads[i], writes[i]);
            key = ctxs[i] * 4 + index;
            values++;
            if (last.exists(key) && value < last[key]) begin
              note_problem(problem, problems, $sformatf(
                           "line %0d: context %0d %s read %0d at %h in cycle %0d, below the %0d read before",
                           line_number, ctxs[i], names[index], value, addr, cycle, last[key]));
            end
            if (value > bound) begin
              note_problem(problem, problems, $sformatf(
                           "line %0d: context %0d %s read %0d at %h in cycle %0d, above the bound %0d",
                           line_number, ctxs[i], names[index], value, addr, cycle, bound));
            end
            if (last.exists(key) && value > last[key]) begin
              rises[key] = rises.exists(key) ? rises[key] + 1 : 1;
            end
            last[key] = value;
          end
        end
      end
      sweeps++;
    end
    $display("METRIC counter_sweep %0d sweeps, %0d values, %0d retries, ending at cycle %0d",
             sweeps, values, counter_retries, cycle);
    foreach (ctxs[i]) begin
      for (int index = 0; index < 4; index++) begin
        int unsigned key;
        key = ctxs[i] * 4 + index;
        $display("SWEEP context %0d %s rose in %0d reads, last %0d", ctxs[i], names[index],
                 rises.exists(key) ? rises[key] : 0, last.exists(key) ? last[key] : 0);
        if (!rises.exists(key)) begin
          note_problem(problem, problems, $sformatf(
                       "context %0d %s never changed while the sweep read it", ctxs[i],
                       names[index]));
        end
      end
    end
    if (problems > 0) defer_fail($sformatf("%s (%0d problems in the sweep)", problem, problems));
  endtask

  // Counters after the work has ended against the values that the interface
  // specification makes exact: bytes from the model, busy and stall by
  // their definitions on the scheduler's boundary and by its pulses
  task automatic check_counters_exact(input int unsigned ctx, input int unsigned user,
                                      input longint unsigned model_read,
                                      input longint unsigned model_write);
    longint unsigned busy;
    longint unsigned stall;
    longint unsigned value[4];
    longint unsigned manager_value[4];
    string problem;
    problem = "";
    for (int index = 0; index < 4; index++) begin
      read_counter(ctx_page(ctx, 'h040 + 8 * index), value[index]);
      read_counter(HostAddrW'(32'h800 + ctx * 32'h20 + 8 * index), manager_value[index]);
      if (value[index] != manager_value[index] && problem == "") begin
        problem = $sformatf("context %0d counter %0d reads %0d in its page and %0d in the manager page",
                            ctx, index, value[index], manager_value[index]);
      end
    end
    busy  = value[0];
    stall = value[1];
    $display("COUNTERS_EXACT context %0d busy %0d (assigned %0d, pulses %0d, model array cycles %0d)",
             ctx, busy, tb_tile_pkg::owner_cycles[ctx], tb_tile_pkg::busy_pulses[ctx],
             tb_tile_pkg::model_cycles[ctx]);
    $display("COUNTERS_EXACT context %0d stall %0d (ready while another holds the array %0d, ready and not assigned %0d, pulses %0d, ready %0d)",
             ctx, stall, tb_tile_pkg::stall_by_owner[ctx], tb_tile_pkg::stall_unserved[ctx],
             tb_tile_pkg::stall_pulses[ctx], tb_tile_pkg::ready_cycles[ctx]);
    foreach (tb_tile_pkg::unassigned_at[ctx][i]) begin
      $display("COUNTERS_EXACT context %0d ready with the array assigned to none in cycle %0d", ctx,
               tb_tile_pkg::unassigned_at[ctx][i]);
    end
    $display("COUNTERS_EXACT context %0d read %0d (model %0d, reported by the DMA engine %0d), written %0d (model %0d, reported %0d)",
             ctx, value[2], model_read, tb_tile_pkg::read_reported[ctx], value[3], model_write,
             tb_tile_pkg::write_reported[ctx]);
    if (problem == "" && value[2] != model_read) begin
      problem = $sformatf("context %0d RD_BYTES %0d, the model gives %0d", ctx, value[2], model_read);
    end
    if (problem == "" && value[3] != model_write) begin
      problem = $sformatf("context %0d WR_BYTES %0d, the model gives %0d", ctx, value[3],
                          model_write);
    end
    if (problem == "" && busy != tb_tile_pkg::busy_pulses[ctx]) begin
      problem = $sformatf("context %0d BUSY %0d, the scheduler sent %0d busy pulses", ctx, busy,
                          tb_tile_pkg::busy_pulses[ctx]);
    end
    if (problem == "" && stall != tb_tile_pkg::stall_pulses[ctx]) begin
      problem = $sformatf("context %0d STALL %0d, the scheduler sent %0d stall pulses", ctx, stall,
                          tb_tile_pkg::stall_pulses[ctx]);
    end
    if (problem == "" && busy != tb_tile_pkg::owner_cycles[ctx]) begin
      problem = $sformatf("context %0d BUSY %0d, the array was assigned to it in %0d cycles", ctx,
                          busy, tb_tile_pkg::owner_cycles[ctx]);
    end
    if (problem == "" && stall != tb_tile_pkg::stall_unserved[ctx]) begin
      problem = $sformatf("context %0d STALL %0d, it had a tile ready while the array was not assigned to it in %0d cycles",
                          ctx, stall, tb_tile_pkg::stall_unserved[ctx]);
    end
    if (problem == "" && busy < tb_tile_pkg::model_cycles[ctx]) begin
      problem = $sformatf("context %0d BUSY %0d below the %0d array cycles of its tiles", ctx,
                          busy, tb_tile_pkg::model_cycles[ctx]);
    end
    if (problem != "") defer_fail($sformatf("line %0d: %s", line_number, problem));
  endtask

  // Idle scheduler runs while a context is ready, each from its first cycle
  // to the next grant, against the bound of interface specification section
  // 6.11, and the cycles in which the array streams no tile while a context
  // has one ready or pending, reported only. The cases that use it have
  // low-priority contexts only, so a ready context may always be granted.
  task automatic check_idle_ready(input longint unsigned low, input longint unsigned high,
                                  input longint unsigned limit);
    longint unsigned idle_ready;
    longint unsigned idle_waiting;
    longint unsigned first_ready;
    longint unsigned first_waiting;
    longint unsigned busy;
    longint unsigned worst;
    longint unsigned worst_at;
    longint unsigned total;
    int unsigned episodes;
    busy = 0;
    for (int ctx = 0; ctx < tb_tile_pkg::NumCtx; ctx++) begin
      busy += tb_tile_pkg::cycles_in(ctx, low, high);
    end
    tb_tile_pkg::idle_in(low, high, idle_ready, idle_waiting, first_ready, first_waiting);
    tb_tile_pkg::idle_grants(low, high, worst, worst_at, episodes, total);
    $display("METRIC array_idle_ready %0d cycles with no tile streaming and a tile ready (first at %0d), %0d with one ready or pending (first at %0d), %0d streaming, of %0d from cycle %0d",
             idle_ready, first_ready, idle_waiting, first_waiting, busy, high - low, low);
    $display("METRIC sched_idle_ready worst %0d cycles to the grant (from cycle %0d), %0d runs, %0d cycles in all (limit %0d)",
             worst, worst_at, episodes, total, limit);
    if (worst > limit) begin
      defer_fail($sformatf(
                 "line %0d: scheduler idle for %0d cycles from cycle %0d with a tile ready before its grant, limit %0d",
                 line_number, worst, worst_at, limit));
    end
  endtask

  // --------------------------------------------------------------------------
  // Busy counter samples
  // --------------------------------------------------------------------------
  // A sample keeps the cycle before its HI, LO, HI reads start and the cycle
  // after they end, because the counter may be sampled at any point between
  typedef struct {
    longint unsigned value;
    longint unsigned first;
    longint unsigned last;
  } busy_sample_t;

  busy_sample_t busy_samples[string][int unsigned];

  task automatic sample_busy(input string name, input int unsigned ctxs[$]);
    foreach (ctxs[i]) begin
      busy_sample_t sample;
      sample.first = cycle;
      read_counter(HostAddrW'(32'h800 + ctxs[i] * 32'h20), sample.value);
      sample.last = cycle;
      busy_samples[name][ctxs[i]] = sample;
      $display("BUSY %s context %0d %0d at cycles %0d to %0d", name, ctxs[i], sample.value,
               sample.first, sample.last);
    end
  endtask

  // Samples name_0 to name_<count-1>, one every period cycles
  task automatic trace_busy(input string name, input longint unsigned period,
                            input int unsigned count, input int unsigned ctxs[$]);
    for (int unsigned index = 0; index < count; index++) begin
      longint unsigned start;
      start = cycle;
      sample_busy($sformatf("%s_%0d", name, index), ctxs);
      if (index + 1 < count) begin
        if (cycle - start > period) begin
          fail($sformatf("line %0d: busy samples of %s took %0d cycles, more than the period",
                         line_number, name, cycle - start));
        end
        while (cycle < start + period) @(posedge clk);
      end
    end
  endtask

  function automatic busy_sample_t busy_sample(input string name, input int unsigned ctx);
    if (!busy_samples.exists(name) || !busy_samples[name].exists(ctx)) begin
      fail($sformatf("line %0d: no busy sample %s of context %0d", line_number, name, ctx));
    end
    return busy_samples[name][ctx];
  endfunction

  // A context is backlogged over the samples when its first tile committed
  // before the earlier one and its last model tile not before the later one
  function automatic void require_backlog(input int unsigned ctx, input busy_sample_t from,
                                          input busy_sample_t to);
    longint unsigned end_of_backlog;
    end_of_backlog = tb_tile_pkg::tile_commit_cycle(ctx, tb_tile_pkg::tiles[ctx].size() - 1);
    if (tb_tile_pkg::commits[ctx] == 0 || tb_tile_pkg::first_commit[ctx] > from.first) begin
      fail($sformatf("line %0d: context %0d had not started by cycle %0d", line_number, ctx,
                     from.first));
    end
    if (end_of_backlog != 0 && end_of_backlog < to.last) begin
      fail($sformatf("line %0d: context %0d ran out of tiles at %0d, before cycle %0d",
                     line_number, ctx, end_of_backlog, to.last));
    end
  endfunction

  // Shares of the busy counts between two samples against the weights, and
  // the rule that all busy counts together grow by at most one per cycle
  task automatic check_busy_share(input string from, input string to, input real tolerance,
                                  input int unsigned ctxs[$], input int unsigned weights[$]);
    longint unsigned delta[$];
    longint unsigned total;
    longint unsigned span;
    longint unsigned span_first;
    longint unsigned span_last;
    int unsigned weight_sum;
    real worst;
    total = 0;
    weight_sum = 0;
    span_first = '1;
    span_last = 0;
    foreach (ctxs[i]) begin
      busy_sample_t low;
      busy_sample_t high;
      low  = busy_sample(from, ctxs[i]);
      high = busy_sample(to, ctxs[i]);
      require_backlog(ctxs[i], low, high);
      if (high.value < low.value) begin
        fail($sformatf("line %0d: busy count of context %0d fell from %0d to %0d", line_number,
                       ctxs[i], low.value, high.value));
      end
      delta.push_back(high.value - low.value);
      total += delta[i];
      if (low.first < span_first) span_first = low.first;
      if (high.last > span_last) span_last = high.last;
      weight_sum += weights[i];
    end
    // Each cycle is busy for one context at most, and the contexts are read
    // one after another, so the counts are held to the cycles from the first
    // read of the earlier sample to the last read of the later one
    span = span_last - span_first;
    if (total == 0) fail($sformatf("line %0d: no busy cycles from %s to %s", line_number, from, to));
    if (total > span) begin
      defer_fail($sformatf("line %0d: busy counts grew by %0d in %0d cycles from %s to %s",
                           line_number, total, span, from, to));
    end
    worst = 0.0;
    foreach (ctxs[i]) begin
      real share;
      real target;
      share  = 100.0 * real'(delta[i]) / real'(total);
      target = 100.0 * real'(weights[i]) / real'(weight_sum);
      $display("METRIC busy_share %s to %s context %0d weight %0d %0d cycles %0.2f%% (target %0.2f%%)",
               from, to, ctxs[i], weights[i], delta[i], share, target);
      if (share - target > worst) worst = share - target;
      if (target - share > worst) worst = target - share;
    end
    $display("METRIC busy_share %s to %s worst deviation %0.2f points (allowed %0.2f), %0d busy of %0d cycles",
             from, to, worst, tolerance, total, span);
    if (worst > tolerance) begin
      defer_fail($sformatf("busy shares from %s to %s off by %0.2f points, allowed %0.2f", from, to,
                           worst, tolerance));
    end
  endtask

  // Busy cycles of one context between two samples against a range
  task automatic check_busy_delta(input string from, input string to, input int unsigned ctx,
                                  input longint unsigned least, input longint unsigned most);
    busy_sample_t low;
    busy_sample_t high;
    longint unsigned delta;
    low   = busy_sample(from, ctx);
    high  = busy_sample(to, ctx);
    delta = high.value >= low.value ? high.value - low.value : 0;
    $display("METRIC busy_delta context %0d %0d cycles from %s to %s, %0d cycles apart (range %0d to %0d)",
             ctx, delta, from, to, high.first - low.last, least, most);
    if (delta < least || delta > most) begin
      defer_fail($sformatf("line %0d: context %0d busy for %0d cycles from %s to %s, outside %0d to %0d",
                           line_number, ctx, delta, from, to, least, most));
    end
  endtask

  // First cycle in which the context had a tile ready at the scheduler, or
  // 0 when it never had one
  function automatic longint unsigned first_ready_cycle(input int unsigned ctx);
    foreach (tb_tile_pkg::sched_trace[i]) begin
      if (tb_tile_pkg::sched_trace[i][ctx]) return tb_tile_pkg::sched_base + i;
    end
    return 0;
  endfunction

  // Longest run of a trace in which the context's busy count did not move,
  // taken from the end of one sample to the start of a later one, so the
  // context was surely not assigned the array for that long. A run starts
  // no earlier than the context's first ready tile, because its operand
  // loads are not the scheduler's delay.
  task automatic check_busy_gap(input string name, input int unsigned ctx,
                                input longint unsigned limit);
    longint unsigned worst;
    longint unsigned worst_at;
    longint unsigned ready_at;
    int unsigned count;
    worst    = 0;
    worst_at = 0;
    count    = 0;
    ready_at = first_ready_cycle(ctx);
    while (busy_samples.exists($sformatf("%s_%0d", name, count))) count++;
    if (count < 2) fail($sformatf("line %0d: trace %s has %0d samples", line_number, name, count));
    if (ready_at == 0 || ready_at > busy_sample($sformatf("%s_%0d", name, count - 1), ctx).first) begin
      fail($sformatf("line %0d: context %0d had no tile ready during trace %s", line_number, ctx,
                     name));
    end
    for (int unsigned i = 0; i < count; i++) begin
      busy_sample_t low;
      longint unsigned start;
      low   = busy_sample($sformatf("%s_%0d", name, i), ctx);
      start = low.last > ready_at ? low.last : ready_at;
      for (int unsigned j = i + 1; j < count; j++) begin
        busy_sample_t high;
        high = busy_sample($sformatf("%s_%0d", name, j), ctx);
        if (high.value != low.value) break;
        if (high.first > start && high.first - start > worst) begin
          worst    = high.first - start;
          worst_at = start;
        end
      end
    end
    $display("METRIC busy_gap context %0d %0d cycles without array cycles from cycle %0d (limit %0d, %0d samples, first ready at %0d)",
             ctx, worst, worst_at, limit, count, ready_at);
    if (worst > limit) begin
      defer_fail($sformatf("line %0d: context %0d was assigned no array cycle for %0d cycles from cycle %0d, limit %0d",
                           line_number, ctx, worst, worst_at, limit));
    end
  endtask

  // Waits until a write-back row of the context has waited for its bank for
  // the given consecutive cycles
  task automatic wait_wb_wait(input int unsigned ctx, input int unsigned cycles,
                              input longint unsigned timeout);
    longint unsigned start;
    longint unsigned seen;
    int unsigned run;
    start = cycle;
    seen  = tb_epi_pkg::wb_wait[ctx];
    run   = 0;
    while (run < cycles) begin
      @(posedge clk);
      if (tb_epi_pkg::wb_wait[ctx] != seen) run++;
      else run = 0;
      seen = tb_epi_pkg::wb_wait[ctx];
      if (cycle - start > timeout) begin
        fail($sformatf("line %0d: no write-back row of context %0d waited %0d cycles within %0d",
                       line_number, ctx, cycles, timeout));
      end
    end
    $display("WB_WAIT context %0d row waiting %0d cycles at cycle %0d", ctx, run, cycle);

    // Follow the wait past the next host write, so that the log shows
    // whether the write (the reset) was taken while the row still waited
    fork
      begin
        automatic longint unsigned last = seen;
        automatic int unsigned total = run;
        automatic longint unsigned write_at = 0;
        automatic longint unsigned end_at = 0;
        for (int step = 0; step < 64 && (end_at == 0 || write_at == 0); step++) begin
          @(posedge clk);
          if (end_at == 0) begin
            if (tb_epi_pkg::wb_wait[ctx] > last) total++;
            else end_at = cycle;
          end
          last = tb_epi_pkg::wb_wait[ctx];
          if (write_at == 0 && s_axil_awvalid === 1'b1 && s_axil_awready === 1'b1) write_at = cycle;
        end
        $display("WB_WAIT context %0d row waited %0d cycles until cycle %0d, host write taken at cycle %0d",
                 ctx, total, end_at, write_at);
      end
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Stream progress
  // --------------------------------------------------------------------------
  // Interrupt wait that reports how far the stream got, so that a hang
  // shows apart from a slow stream
  task automatic wait_stream_done(input int unsigned ctx, input int unsigned user,
                                  input longint unsigned limit);
    longint unsigned stop;
    longint unsigned last;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    if (!u_stream_mon.watched.exists(user)) fail($sformatf("stream %h is not watched", user));
    stop = cycle + limit;
    while (irq[ctx] !== 1'b1) begin
      if (cycle >= stop) begin
        last = u_stream_mon.issues.exists(user) && u_stream_mon.issues[user].size() > 0 ?
            u_stream_mon.issues[user][$].cycle : 0;
        read_bytes  = u_stream_mon.read_issued.exists(user) ? u_stream_mon.read_issued[user] : 0;
        write_bytes = u_stream_mon.write_issued.exists(user) ? u_stream_mon.write_issued[user] : 0;
        fail($sformatf("line %0d: irq %0d not raised within %0d cycles, stream %h stopped after %0d read and %0d write bytes, last burst at cycle %0d, %0d bursts of it and %0d low-priority reads open",
                       line_number, ctx, limit, user, read_bytes, write_bytes, last,
                       u_stream_mon.open_of(user), u_stream_mon.lp_reads_open));
      end
      @(posedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Host port order
  // --------------------------------------------------------------------------
  // A write done (AW and W accepted) by the cycle of a read's AR is applied
  // before the read, and one done later is applied after it
  localparam longint unsigned HostRvalidCycles = 3;
  localparam longint unsigned HostResponseGap = 3;
  localparam longint unsigned TimedNotYet = '1;

  int unsigned host_order_reads = 0;
  int unsigned host_order_broken = 0;
  string       host_order_first = "";

  task automatic check_timed_group(input longint unsigned limit);
    bit complete;
    longint unsigned previous_taken;
    bit has_previous;
    u_host.timed_run(limit, complete);
    if (!complete) begin
      fail($sformatf("line %0d: timed host group did not complete in %0d cycles", line_number,
                     limit));
    end
    has_previous   = 1'b0;
    previous_taken = 0;
    foreach (u_host.timed[i]) begin
      longint unsigned arrival;
      longint unsigned accepted;
      longint unsigned ready_from;
      longint unsigned rvalid_bound;
      longint unsigned before_done;
      longint unsigned before_response;
      longint unsigned after_done;
      logic [31:0] expected;
      bit found;
      string problem;
      if (u_host.timed[i].resp !== RespOkay) begin
        fail($sformatf("line %0d: timed %s of %h got %s", line_number,
                       u_host.timed[i].is_read ? "read" : "write", u_host.timed[i].addr,
                       resp_name(u_host.timed[i].resp)));
      end
      if (!u_host.timed[i].is_read) continue;
      arrival  = u_host.timed[i].raised;
      accepted = u_host.timed[i].addr_cycle;

      // Writes on either side of the address handshake
      found           = 1'b0;
      expected        = '0;
      before_done     = 0;
      before_response = 0;
      after_done      = TimedNotYet;
      foreach (u_host.timed[j]) begin
        longint unsigned done;
        if (u_host.timed[j].is_read) continue;
        done = u_host.timed[j].addr_cycle > u_host.timed[j].data_cycle ?
            u_host.timed[j].addr_cycle : u_host.timed[j].data_cycle;
        if (done <= accepted) begin
          if (u_host.timed[j].resp_cycle > before_response) begin
            before_response = u_host.timed[j].resp_cycle;
          end
          if (u_host.timed[j].addr == u_host.timed[i].addr && (!found || done >= before_done)) begin
            found       = 1'b1;
            expected    = u_host.timed[j].data;
            before_done = done;
          end
        end else if (u_host.timed[j].addr == u_host.timed[i].addr && done < after_done) begin
          after_done = done;
        end
      end
      if (!found) begin
        fail($sformatf("line %0d: no timed write of %h completed before its read, accepted in cycle %0d",
                       line_number, u_host.timed[i].addr, accepted));
      end

      // Last cycle the read may wait to
      ready_from = accepted;
      if (before_response + HostResponseGap > ready_from) begin
        ready_from = before_response + HostResponseGap;
      end
      if (has_previous && previous_taken + 1 > ready_from) ready_from = previous_taken + 1;
      rvalid_bound = ready_from + HostRvalidCycles;

      $display("HOST_ORDER read %h raised %0d accepted %0d, write before done %0d, next write done %0s, rvalid %0d (bound %0d), %h (expected %h)",
               u_host.timed[i].addr, arrival, accepted, before_done,
               after_done == TimedNotYet ? "none" : $sformatf("%0d", after_done),
               u_host.timed[i].resp_cycle, rvalid_bound, u_host.timed[i].data, expected);
      host_order_reads++;
      problem = "";
      if ((!has_previous || previous_taken < arrival) && accepted != arrival) begin
        problem = $sformatf("read of %h arrived in cycle %0d with no read outstanding and was accepted in cycle %0d",
                            u_host.timed[i].addr, arrival, accepted);
      end else if (u_host.timed[i].data !== expected) begin
        problem = $sformatf("read of %h accepted in cycle %0d returned %h, expected %h of the write done in cycle %0d (writes done later apply after the read)",
                            u_host.timed[i].addr, accepted, u_host.timed[i].data, expected,
                            before_done);
      end else if (u_host.timed[i].resp_cycle > rvalid_bound) begin
        problem = $sformatf("read of %h accepted in cycle %0d answered in cycle %0d, bound %0d from the write response in cycle %0d",
                            u_host.timed[i].addr, accepted, u_host.timed[i].resp_cycle,
                            rvalid_bound, before_response);
      end
      if (problem != "") begin
        problem = $sformatf("line %0d: %s", line_number, problem);
        $display("PROBLEM %s", problem);
        if (host_order_broken == 0) host_order_first = problem;
        host_order_broken++;
      end
      has_previous   = 1'b1;
      previous_taken = u_host.timed[i].resp_cycle;
    end
    u_host.timed.delete();
  endtask

  // --------------------------------------------------------------------------
  // Script
  // --------------------------------------------------------------------------
  // $sscanf returns -1 when a line has fewer fields than the format, so the
  // optional response field is found by counting fields first
  function automatic int unsigned count_fields(input string text);
    int unsigned fields;
    bit in_field;
    fields   = 0;
    in_field = 1'b0;
    for (int index = 0; index < text.len(); index++) begin
      byte character;
      character = text.getc(index);
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        in_field = 1'b0;
      end else if (!in_field) begin
        in_field = 1'b1;
        fields++;
      end
    end
    return fields;
  endfunction

  function automatic void split_fields(input string text, output string fields[$]);
    string field;
    fields.delete();
    field = "";
    for (int index = 0; index <= text.len(); index++) begin
      byte character;
      character = index < text.len() ? text.getc(index) : " ";
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        if (field.len() > 0) fields.push_back(field);
        field = "";
      end else begin
        field = $sformatf("%s%c", field, character);
      end
    end
  endfunction

  task automatic run_script();
    int fd;
    string text;
    string command;
    string word;
    string response;
    int count;
    longint unsigned first;
    longint unsigned second;
    longint unsigned third;
    longint unsigned fourth;
    logic [1:0] expected_resp;
    logic [31:0] data;
    int unsigned mismatches;
    bit ended;

    fd = open_case_file("host.cmd");
    line_number = 0;
    ended = 1'b0;
    while (!ended && $fgets(
        text, fd
    ) != 0) begin
      line_number++;
      command = "";
      count   = $sscanf(text, "%s", command);
      if (count < 1 || command.len() == 0 || command.getc(0) == "#") continue;
      u_watchdog.activity = $sformatf("host.cmd line %0d (%s)", line_number, command);
      response = "OKAY";
      case (command)
        "TIMEOUT": begin
          count = $sscanf(text, "%s %d", word, first);
          u_watchdog.limit = cycle + first;
        end
        "LATENCY": begin
          count = $sscanf(text, "%s %s", word, response);
          if (!u_mem.set_profile(response)) fail($sformatf("unknown profile %s", response));
        end
        "MEM_ERR": begin
          count = $sscanf(text, "%s %h %h %s", word, first, second, response);
          if (count != 4 || !parse_resp(response, expected_resp)) fail("bad MEM_ERR line");
          u_mem.add_error(first, second, expected_resp);
        end
        "MEM_LINE": begin
          logic [MemDataW-1:0] line_data;
          count = $sscanf(text, "%s %h %h", word, first, line_data);
          if (count != 3) fail("bad MEM_LINE line");
          u_mem.load_line(first, line_data);
        end
        "W": begin
          if (count_fields(text) == 4) begin
            count = $sscanf(text, "%s %h %h %s", word, first, second, response);
          end else begin
            count = $sscanf(text, "%s %h %h", word, first, second);
          end
          if (count < 3 || !parse_resp(response, expected_resp)) fail("bad W line");
          host_write(HostAddrW'(first), 32'(second), 4'hF, expected_resp);
        end
        "WS": begin
          if (count_fields(text) == 5) begin
            count = $sscanf(text, "%s %h %h %h %s", word, first, second, third, response);
          end else begin
            count = $sscanf(text, "%s %h %h %h", word, first, second, third);
          end
          if (count < 4 || !parse_resp(response, expected_resp)) fail("bad WS line");
          host_write(HostAddrW'(first), 32'(second), 4'(third), expected_resp);
        end
        "R": begin
          if (count_fields(text) == 5) begin
            count = $sscanf(text, "%s %h %h %h %s", word, first, second, third, response);
          end else begin
            count = $sscanf(text, "%s %h %h %h", word, first, second, third);
          end
          if (count < 4 || !parse_resp(response, expected_resp)) fail("bad R line");
          host_read(HostAddrW'(first), data, expected_resp);
          if ((data & 32'(third)) !== (32'(second) & 32'(third))) begin
            fail($sformatf(
                 "line %0d: read %h = %h, expected %h under mask %h",
                 line_number,
                 first,
                 data,
                 second,
                 third
                 ));
          end
        end
        // A ring pointer that the specification bounds but does not fix,
        // counted from low modulo the mask plus one, kept for R_SAME
        "R_RING": begin
          logic [31:0] offset;
          logic [31:0] span;
          count = $sscanf(text, "%s %h %h %h %h %s", word, first, second, third, fourth, response);
          if (count != 6) fail("bad R_RING line");
          host_read(HostAddrW'(first), data, RespOkay);
          offset = (data - 32'(second)) & 32'(fourth);
          span   = (32'(third) - 32'(second)) & 32'(fourth);
          $display("R_RING %h = %h, bounds %h to %h", first, data & 32'(fourth), second, third);
          if (offset > span) begin
            fail($sformatf(
                 "line %0d: read %h = %h, expected %h to %h under mask %h",
                 line_number,
                 first,
                 data,
                 second,
                 third,
                 fourth
                 ));
          end
          kept[response] = data & 32'(fourth);
        end
        "R_SAME": begin
          count = $sscanf(text, "%s %h %s", word, first, response);
          if (count != 3 || !kept.exists(response)) fail("bad R_SAME line");
          host_read(HostAddrW'(first), data, RespOkay);
          if (data !== kept[response]) begin
            fail($sformatf("line %0d: read %h = %h, expected %h as read for %s", line_number,
                           first, data, kept[response], response));
          end
        end
        "WAIT_IRQ": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          third = cycle + second;
          while (irq[first] !== 1'b1) begin
            if (cycle >= third) begin
              fail($sformatf(
                   "line %0d: irq %0d not raised within %0d cycles", line_number, first, second));
            end
            @(posedge clk);
          end
        end
        "CLEAR_IRQ": begin
          count = $sscanf(text, "%s %d %h", word, first, second);
          host_write(ctx_page(first, 'h028), 32'(second), 4'hF, RespOkay);
        end
        "WAIT": begin
          count = $sscanf(text, "%s %d", word, first);
          repeat (first) @(posedge clk);
        end
        "POLL": begin
          count = $sscanf(text, "%s %h %h %h %d", word, first, second, third, fourth);
          fourth += cycle;
          forever begin
            host_read(HostAddrW'(first), data, RespOkay);
            if ((data & 32'(third)) == (32'(second) & 32'(third))) break;
            if (cycle >= fourth) begin
              fail($sformatf(
                   "line %0d: poll of %h stuck at %h, waiting for %h under mask %h",
                   line_number,
                   first,
                   data,
                   second,
                   third
                   ));
            end
          end
        end
        "MARK": begin
          count = $sscanf(text, "%s %s", word, response);
          marks[response] = cycle;
          $display("MARK %s at cycle %0d", response, cycle);
        end
        "RESET_PULSE": begin
          if (count_fields(text) == 4) begin
            count = $sscanf(text, "%s %d %h %h", word, first, second, third);
          end else begin
            count = $sscanf(text, "%s %d", word, first);
          end
          reset_pulse(int'(first), count == 4, HostAddrW'(second), 32'(third));
        end
        "UTIL": begin
          longint unsigned busy;
          longint unsigned span;
          real percent;
          count = $sscanf(text, "%s %d %s %d", word, first, response, second);
          if (count != 4 || !marks.exists(response)) fail("bad UTIL line");
          // WAIT_IRQ returns in the clock edge that raises the line, which
          // the interrupt monitor may not have recorded yet
          @(posedge clk);
          // Array cycles of the context's tiles as the testbench saw them commit
          span = u_irq_mon.last_rise[first] - marks[response];
          busy = tb_tile_pkg::cycles_in(first, marks[response], u_irq_mon.last_rise[first]);
          percent = 100.0 * real'(busy) / real'(span);
          $display("METRIC utilization %0.2f", percent);
          $display("UTIL %0d array cycles in %0d tiles over %0d cycles from %s to irq %0d", busy,
                   tb_tile_pkg::commits[first], span, response, first);
          if (percent < real'(second)) begin
            fail($sformatf("utilization %0.2f%% below the required %0d%%", percent, second));
          end
        end
        "WN": begin
          if (count_fields(text) == 4) begin
            count = $sscanf(text, "%s %h %h %s", word, first, second, response);
          end else begin
            count = $sscanf(text, "%s %h %h", word, first, second);
          end
          if (count < 3 || !parse_resp(response, expected_resp)) fail("bad WN line");
          u_host.write(HostAddrW'(first), 32'(second), 4'hF, 1'b1, data[1:0]);
          if (data[1:0] !== expected_resp) begin
            fail($sformatf("line %0d: write %h got %s, expected %s", line_number, first,
                           resp_name(data[1:0]), resp_name(expected_resp)));
          end
        end
        "WRITE_UNTIL_OKAY": begin
          count = $sscanf(text, "%s %h %h %d", word, first, second, third);
          if (count != 4) fail("bad WRITE_UNTIL_OKAY line");
          write_until_okay(HostAddrW'(first), 32'(second), third);
        end
        "RESET_DONE": begin
          count = $sscanf(text, "%s %d %s", word, first, response);
          if (count != 3 || !marks.exists(response)) fail("bad RESET_DONE line");
          if (tb_tile_pkg::reset_done_cycle[first] < marks[response]) begin
            fail($sformatf("line %0d: reset of context %0d did not end after %s", line_number,
                           first, response));
          end
          $display("RESET context %0d ended at cycle %0d, %0d cycles before this line", first,
                   tb_tile_pkg::reset_done_cycle[first],
                   cycle - tb_tile_pkg::reset_done_cycle[first]);
        end
        "WAIT_TILE": begin
          int delta;
          int lead_ctx;
          count = $sscanf(text, "%s %d %d %d %d %d", word, first, second, delta, third, lead_ctx);
          if (count != 6) fail("bad WAIT_TILE line");
          wait_tile(first, second, delta, third, lead_ctx);
        end
        "LEAD": begin
          count = $sscanf(text, "%s %d %s", word, first, response);
          if (count != 3 || !marks.exists(response)) fail("bad LEAD line");
          // The line follows the doorbell at once, so wait for the first commit
          third = cycle + LeadTimeout;
          second = tb_tile_pkg::first_commit_after(first, marks[response]);
          while (second == 0 && cycle < third) begin
            @(posedge clk);
            second = tb_tile_pkg::first_commit_after(first, marks[response]);
          end
          if (second == 0) fail($sformatf("line %0d: context %0d ran no tile", line_number, first));
          lead_cycles[first] = second - marks[response];
          $display("LEAD context %0d first commit %0d cycles after %s", first, lead_cycles[first],
                   response);
        end
        "TILE_SKIP": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          tb_tile_pkg::skip_to_job(first, second);
        end
        "TILE_FREE": begin
          count = $sscanf(text, "%s %d", word, first);
          tb_tile_pkg::tile_unchecked[first] = 1'b1;
        end
        "EXPECT": begin
          string what;
          longint unsigned observed;
          count = $sscanf(text, "%s %s %d %d", word, what, first, second);
          if (count != 4) fail("bad EXPECT line");
          case (what)
            "saves":    observed = tb_tile_pkg::saves[first];
            "restores": observed = tb_tile_pkg::restores[first];
            "cancels":  observed = tb_tile_pkg::cancels[first];
            "commits":  observed = tb_tile_pkg::commits[first];
            default:    fail($sformatf("line %0d: unknown EXPECT %s", line_number, what));
          endcase
          $display("EXPECT context %0d %s %0d, at least %0d", first, what, observed, second);
          if (observed < second) begin
            fail($sformatf("line %0d: context %0d had %0d %s, the case needs at least %0d",
                           line_number, first, observed, what, second));
          end
        end
        "RESTORE_COST": begin
          longint unsigned worst;
          longint unsigned allowed;
          longint unsigned over_bound;
          int              over;
          int              unmeasured;
          count = $sscanf(text, "%s %d %d", word, first, second);
          if (count != 3) fail("bad RESTORE_COST line");
          if (tb_tile_pkg::restore_gaps[first].size() == 0) begin
            fail($sformatf("line %0d: context %0d had no restore to measure", line_number, first));
          end
          // The bound of each switch is the base plus the late grant cycles,
          // bank waits, fetch waits and save waits, less the outgoing tile's
          // array cycles
          worst      = 0;
          over_bound = 0;
          over       = -1;
          unmeasured = -1;
          foreach (tb_tile_pkg::restore_gaps[first][i]) begin
            allowed = second + tb_tile_pkg::restore_late[first][i]
                      + tb_tile_pkg::restore_waited[first][i]
                      + tb_tile_pkg::restore_fetched[first][i]
                      + tb_tile_pkg::restore_held[first][i];
            allowed = allowed > tb_tile_pkg::restore_after[first][i] ?
                allowed - tb_tile_pkg::restore_after[first][i] : 0;
            $display("METRIC restore_cost context %0d switch %0d %0d cycles after a %0d-cycle tile, grant %0d late, %0d bank waits, %0d fetch waits, %0d save waits (bound %0d)",
                     first, i, tb_tile_pkg::restore_gaps[first][i],
                     tb_tile_pkg::restore_after[first][i], tb_tile_pkg::restore_late[first][i],
                     tb_tile_pkg::restore_waited[first][i],
                     tb_tile_pkg::restore_fetched[first][i],
                     tb_tile_pkg::restore_held[first][i], allowed);
            if (tb_tile_pkg::restore_gaps[first][i] > worst) begin
              worst = tb_tile_pkg::restore_gaps[first][i];
            end
            if (tb_tile_pkg::restore_gaps[first][i] > allowed && over < 0) begin
              over       = i;
              over_bound = allowed;
            end
            if (tb_tile_pkg::restore_unacked[first][i] && unmeasured < 0) unmeasured = i;
          end
          $display("METRIC restore_cost_worst context %0d %0d cycles over %0d restores", first,
                   worst, tb_tile_pkg::restore_gaps[first].size());
          if (unmeasured >= 0) begin
            fail($sformatf("line %0d: restore %0d of context %0d committed with no stager entry and save acknowledge after its save, so its save wait is unknown",
                           line_number, unmeasured, first));
          end
          if (over >= 0) begin
            fail($sformatf("line %0d: restore %0d of context %0d cost %0d cycles, over its bound of %0d",
                           line_number, over, first, tb_tile_pkg::restore_gaps[first][over],
                           over_bound));
          end
        end
        "CHECK_SAVED": begin
          count = $sscanf(text, "%s %d", word, first);
          if (!(tb_tile_pkg::open_block[first] && tb_tile_pkg::switched_out[first])) begin
            fail($sformatf("line %0d: context %0d is not preempted in mid-block here",
                           line_number, first));
          end
          $display("CHECK_SAVED context %0d holds a saved block at cycle %0d", first, cycle);
        end
        "TILES_DONE": begin
          count = $sscanf(text, "%s %d", word, first);
          if (!tb_tile_pkg::all_tiles_done(first)) begin
            fail($sformatf("line %0d: context %0d committed %0d of %0d model tiles", line_number,
                           first, tb_tile_pkg::tile_cursor[first],
                           tb_tile_pkg::tiles[first].size()));
          end
        end
        "INFLIGHT_AT_IRQ": begin
          int unsigned others;
          count = $sscanf(text, "%s %d %h %d", word, first, second, third);
          if (count != 4) fail("bad INFLIGHT_AT_IRQ line");
          others = 0;
          foreach (u_stream_mon.open_at_irq[first][i]) begin
            if (u_stream_mon.open_at_irq[first][i] != second) others++;
          end
          $display("INFLIGHT %0d other streams had bursts open when irq %0d rose", others, first);
          if (others < third) begin
            fail($sformatf("line %0d: %0d other streams in flight at irq %0d, the case needs %0d",
                           line_number, others, first, third));
          end
        end
        "DRAIN": begin
          count = $sscanf(text, "%s %h %d", word, first, second);
          third = cycle + second;
          while (u_stream_mon.open_of(first) != 0) begin
            if (cycle >= third) begin
              fail($sformatf("line %0d: stream %h still has %0d bursts open", line_number, first,
                             u_stream_mon.open_of(first)));
            end
            @(posedge clk);
          end
        end
        "START_DELAY": begin
          count = $sscanf(text, "%s %d %s %d", word, first, response, second);
          if (count != 4 || !marks.exists(response)) fail("bad START_DELAY line");
          third = tb_tile_pkg::first_commit_after(first, marks[response]);
          if (third == 0) fail($sformatf("line %0d: context %0d ran no tile", line_number, first));
          $display("METRIC start_delay context %0d %0d cycles (limit %0d)", first,
                   third - marks[response], second);
          if (second != 0 && third - marks[response] > second) begin
            fail($sformatf("context %0d started %0d cycles after its doorbell, limit %0d", first,
                           third - marks[response], second));
          end
        end
        "START_AFTER": begin
          count = $sscanf(text, "%s %d %s %d", word, first, response, second);
          if (count != 4 || !marks.exists(response)) fail("bad START_AFTER line");
          third = tb_tile_pkg::first_commit_after(first, marks[response]);
          if (third == 0) fail($sformatf("line %0d: context %0d ran no tile", line_number, first));
          $display("START context %0d first tile %0d cycles after %s, the case needs %0d", first,
                   third - marks[response], response, second);
          if (third - marks[response] < second) begin
            fail($sformatf("context %0d was not held off for %0d cycles", first, second));
          end
        end
        "IRQ_AFTER": begin
          count = $sscanf(text, "%s %d %s %d", word, first, response, second);
          if (count != 4 || !marks.exists(response)) fail("bad IRQ_AFTER line");
          @(posedge clk);
          $display("IRQ %0d rose %0d cycles after %s", first,
                   u_irq_mon.last_rise[first] - marks[response], response);
          if (u_irq_mon.last_rise[first] < marks[response] + second) begin
            fail($sformatf("irq %0d rose %0d cycles after %s, before %0d", first,
                           u_irq_mon.last_rise[first] - marks[response], response, second));
          end
        end
        "OPEN_NOW": begin
          count = $sscanf(text, "%s %h %d", word, first, second);
          $display("OPEN stream %h has %0d bursts open at cycle %0d", first,
                   u_stream_mon.open_of(first), cycle);
          if (u_stream_mon.open_of(first) < second) begin
            fail($sformatf("line %0d: stream %h has %0d bursts open, the case needs %0d",
                           line_number, first, u_stream_mon.open_of(first), second));
          end
        end
        "LATENCY_OF": begin
          string name;
          count = $sscanf(text, "%s %s %d %s", word, name, first, response);
          if (count != 4 || !marks.exists(response)) fail("bad LATENCY_OF line");
          @(posedge clk);
          metrics[name] = real'(u_irq_mon.last_rise[first] - marks[response]);
          $display("METRIC %s %0.0f cycles", name, metrics[name]);
        end
        "RATIO": begin
          string name;
          string numerator;
          string denominator;
          real percent;
          count = $sscanf(text, "%s %s %s %s %d", word, name, numerator, denominator, first);
          if (count != 5 || !metrics.exists(numerator) || !metrics.exists(denominator)) begin
            fail("bad RATIO line");
          end
          percent = 100.0 * metrics[numerator] / metrics[denominator];
          $display("METRIC %s %0.1f%% (limit %0d%%)", name, percent, first);
          if (percent > real'(first)) begin
            fail($sformatf("%s %0.1f%% above the limit of %0d%%", name, percent, first));
          end
        end
        "SHARE": begin
          int unsigned ctx_list[$];
          int unsigned weight_list[$];
          int unsigned pair[8];
          int unsigned windows;
          int unsigned tolerance;
          count = $sscanf(text, "%s %s %d %d %d %d %d %d %d %d %d %d %d", word, response, first,
                          windows, tolerance, pair[0], pair[1], pair[2], pair[3], pair[4],
                          pair[5], pair[6], pair[7]);
          if (count < 7 || count % 2 == 0 || !marks.exists(response)) fail("bad SHARE line");
          for (int i = 0; i < (count - 5) / 2; i++) begin
            ctx_list.push_back(pair[2*i]);
            weight_list.push_back(pair[2*i+1]);
          end
          check_share(response, first, windows, real'(tolerance), ctx_list, weight_list);
        end
        "WATCH": begin
          count = $sscanf(text, "%s %h", word, first);
          u_stream_mon.watched[int'(first)] = 1'b1;
        end
        "NO_BURSTS": begin
          count = $sscanf(text, "%s %h %s", word, first, response);
          if (count != 3 || !marks.exists(response)) fail("bad NO_BURSTS line");
          if (!u_stream_mon.watched.exists(int'(first))) fail("NO_BURSTS of a stream not watched");
          second = u_stream_mon.issued_between(first, marks[response], cycle + 1);
          $display("NO_BURSTS stream %h issued %0d bytes from %s to cycle %0d", first, second,
                   response, cycle);
          if (second != 0) begin
            fail($sformatf("line %0d: stream %h issued %0d bytes of bursts after %s",
                           line_number, first, second, response));
          end
        end
        "TBKT": begin
          count = $sscanf(text, "%s %h %h %d %d", word, first, second, third, fourth);
          if (count != 5) fail("bad TBKT line");
          check_bucket(first, second, third, fourth);
        end
        "TBKT_EVERY": begin
          count = $sscanf(text, "%s %h %h %d", word, first, second, third);
          if (count != 4) fail("bad TBKT_EVERY line");
          check_bucket_every(first, second, third);
        end
        "WAIT_AW": begin
          count = $sscanf(text, "%s %h %s %d %d", word, first, response, second, third);
          if (count != 5 || !marks.exists(response)) fail("bad WAIT_AW line");
          if (!u_stream_mon.watched.exists(int'(first))) fail("WAIT_AW of a stream not watched");
          fourth = cycle + third;
          while (u_stream_mon.writes_between(int'(first), marks[response], cycle + 1) < second) begin
            if (cycle >= fourth) begin
              fail($sformatf("line %0d: stream %h issued %0d of %0d write addresses from %s in %0d cycles",
                             line_number, int'(first),
                             u_stream_mon.writes_between(int'(first), marks[response], cycle + 1),
                             second, response, third));
            end
            @(posedge clk);
          end
          $display("WAIT_AW stream %h issued write address %0d after %s by cycle %0d",
                   int'(first), second, response, cycle);
        end
        "WAIT_RANDOM": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          if (count != 3 || second < first) fail("bad WAIT_RANDOM line");
          third = $urandom_range(int'(second), int'(first));
          $display("WAIT_RANDOM %0d cycles from cycle %0d", third, cycle);
          repeat (third) @(posedge clk);
        end
        "AW_PASSING": begin
          string stop_mark;
          count = $sscanf(text, "%s %h %h %s %s %d %d", word, first, second, response, stop_mark,
                          third, fourth);
          if (count != 7 || !marks.exists(response) || !marks.exists(stop_mark)) begin
            fail("bad AW_PASSING line");
          end
          check_aw_passing(int'(first), int'(second), marks[response], marks[stop_mark],
                           int'(third), fourth);
        end
        "W_RATE": begin
          count = $sscanf(text, "%s %h %s %d %d", word, first, response, second, third);
          if (count != 5 || !marks.exists(response) || second == 0 || third == 0) begin
            fail("bad W_RATE line");
          end
          check_w_rate(int'(first), response, int'(second), int'(third));
        end
        "PRIO_HIGH": begin
          count = $sscanf(text, "%s %h", word, first);
          u_stream_mon.high_prio[int'(first)] = 1'b1;
        end
        "TAG_CAP": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          u_stream_mon.cap_read  = first;
          u_stream_mon.cap_write = second;
          u_stream_mon.cap_on    = 1'b1;
        end
        "TAG_CAP_REACHED": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          u_stream_mon.cap_on = 1'b0;
          $display("METRIC lp_tags most reads open %0d (cap %0d), writes %0d (cap %0d)",
                   u_stream_mon.lp_reads_max, u_stream_mon.cap_read, u_stream_mon.lp_writes_max,
                   u_stream_mon.cap_write);
          if (u_stream_mon.lp_reads_max < first || u_stream_mon.lp_writes_max < second) begin
            fail($sformatf("low-priority traffic reached %0d reads and %0d writes, the case needs %0d and %0d",
                           u_stream_mon.lp_reads_max, u_stream_mon.lp_writes_max, first, second));
          end
        end
        "COUNTERS": begin
          longint unsigned busy;
          longint unsigned stall;
          count = $sscanf(text, "%s %d %h", word, first, second);
          if (count != 3) fail("bad COUNTERS line");
          check_counters(first, second, busy, stall);
          counter_busy[first]  = busy;
          counter_stall[first] = stall;
        end
        "COUNTERS_SPAN": begin
          longint unsigned busy_sum;
          longint unsigned low;
          longint unsigned high;
          count = $sscanf(text, "%s %s", word, response);
          if (count != 2 || !marks.exists(response)) fail("bad COUNTERS_SPAN line");
          busy_sum = 0;
          foreach (counter_busy[ctx]) busy_sum += counter_busy[ctx];
          low  = marks[response];
          high = cycle;
          $display("COUNTERS busy %0d cycles summed over contexts in %0d cycles", busy_sum,
                   high - low);
          if (busy_sum > high - low) begin
            fail($sformatf("contexts were charged %0d busy cycles in %0d cycles", busy_sum,
                           high - low));
          end
        end
        "STALL_AT_LEAST": begin
          longint unsigned waited;
          count = $sscanf(text, "%s %d %d", word, first, second);
          if (!counter_stall.exists(first)) fail("STALL_AT_LEAST before COUNTERS");
          // Array cycles of the other context that ran while this one still had tiles to issue
          waited = tb_tile_pkg::cycles_in(second, tb_tile_pkg::first_commit[first],
                                          tb_tile_pkg::last_commit[first]);
          $display("STALL context %0d counted %0d, context %0d ran %0d array cycles meanwhile",
                   first, counter_stall[first], second, waited);
          if (counter_stall[first] < waited / 2) begin
            fail($sformatf("context %0d stall %0d below half of the %0d cycles it waited", first,
                           counter_stall[first], waited));
          end
        end
        "WM": begin
          string name;
          if (count_fields(text) == 6) begin
            count = $sscanf(text, "%s %s %h %h %h %s", word, name, first, second, third, response);
          end else begin
            count = $sscanf(text, "%s %s %h %h %h", word, name, first, second, third);
          end
          if (count < 5 || !parse_resp(response, expected_resp)) fail("bad WM line");
          u_host.write(HostAddrW'(first), 32'(second), 4'(third), 1'b1, data[1:0]);
          if (data[1:0] !== expected_resp) begin
            fail($sformatf("line %0d: write %h got %s, expected %s", line_number, first,
                           resp_name(data[1:0]), resp_name(expected_resp)));
          end
          marks[name] = write_response_cycle;
          $display("MARK %s at cycle %0d, the response of the write of %h to %h", name,
                   write_response_cycle, second, first);
        end
        "IRQ_BY": begin
          longint unsigned limit;
          count = $sscanf(text, "%s %d %s %d", word, first, response, second);
          if (count != 4 || !marks.exists(response)) fail("bad IRQ_BY line");
          limit = marks[response] + second;
          while (irq[first] !== 1'b1 && cycle <= limit + 1) @(posedge clk);
          // The monitor records a rise at the edge after the line goes high
          @(posedge clk);
          if (irq[first] !== 1'b1 || u_irq_mon.last_rise[first] < marks[response] ||
              u_irq_mon.last_rise[first] > limit) begin
            fail($sformatf("line %0d: irq %0d did not rise from %s (cycle %0d) to %0d cycles after it",
                           line_number, first, response, marks[response], second));
          end
          $display("METRIC irq_by irq %0d rose %0d cycles after %s (limit %0d)", first,
                   u_irq_mon.last_rise[first] - marks[response], response, second);
        end
        "MARK_WITHIN": begin
          string later;
          count = $sscanf(text, "%s %s %s %d", word, later, response, first);
          if (count != 4 || !marks.exists(later) || !marks.exists(response)) begin
            fail("bad MARK_WITHIN line");
          end
          $display("MARK %s is %0d cycles after %s (at most %0d)", later,
                   longint'(marks[later]) - longint'(marks[response]), response, first);
          if (marks[later] < marks[response] || marks[later] - marks[response] > first) begin
            fail($sformatf("line %0d: %s came %0d cycles after %s, the case needs at most %0d",
                           line_number, later, longint'(marks[later]) - longint'(marks[response]),
                           response, first));
          end
        end
        "BUCKET": begin
          string field;
          bucket_step_t step;
          count = $sscanf(text, "%s %h %s %s %d", word, first, response, field, second);
          if (count != 5 || !(field inside {"rate", "depth"})) fail("bad BUCKET line");
          // A setting written before the stream starts has no mark
          if (response == "-") step.response = 0;
          else if (marks.exists(response)) step.response = marks[response];
          else fail($sformatf("line %0d: no mark %s", line_number, response));
          step.is_depth = field == "depth";
          step.value    = second;
          bucket_steps[int'(first)].push_back(step);
        end
        "BUCKET_BOUND": begin
          count = $sscanf(text, "%s %h", word, first);
          if (count != 2) fail("bad BUCKET_BOUND line");
          check_bucket_bound(int'(first));
        end
        "BUCKET_FLOOR": begin
          string stop_mark;
          count = $sscanf(text, "%s %h %s %s %d", word, first, response, stop_mark, second);
          if (count != 5 || !marks.exists(response) || !marks.exists(stop_mark)) begin
            fail("bad BUCKET_FLOOR line");
          end
          check_bucket_floor(int'(first), marks[response], marks[stop_mark], second);
        end
        "SHARE_FROM": begin
          string fields[$];
          int unsigned ctx_list[$];
          int unsigned weight_list[$];
          // Any number of context and weight pairs, so the fields are split
          // here rather than by one $sscanf format
          split_fields(text, fields);
          if (fields.size() < 8 || fields.size() % 2 == 1 || !marks.exists(fields[1])) begin
            fail("bad SHARE_FROM line");
          end
          for (int i = 6; i < fields.size(); i += 2) begin
            ctx_list.push_back(fields[i].atoi());
            weight_list.push_back(fields[i+1].atoi());
          end
          check_share_from(longint'(marks[fields[1]]) + fields[2].atoi(), fields[3].atoi(),
                           fields[4].atoi(), real'(fields[5].atoi()), ctx_list, weight_list);
        end
        "EPI_RATE": begin
          int cls;
          count = $sscanf(text, "%s %s %d %d", word, response, first, second);
          cls = tb_epi_pkg::class_of_name(response);
          if (count != 4 || cls < 0) fail("bad EPI_RATE line");
          $display("METRIC epilogue_cycles_per_row_%s %0.3f", response,
                   tb_epi_pkg::worst_rate[cls]);
          $display("EPI_RATE %s: %0d blocks, worst %0.3f cycles per row, %0.0f cycles from %0d",
                   response, tb_epi_pkg::blocks[cls], tb_epi_pkg::worst_rate[cls],
                   tb_epi_pkg::worst_span[cls], tb_epi_pkg::worst_at[cls]);
          if (tb_epi_pkg::blocks[cls] < second) begin
            fail($sformatf("line %0d: %0d %s blocks measured, the case needs %0d", line_number,
                           tb_epi_pkg::blocks[cls], response, second));
          end
          if (tb_epi_pkg::worst_rate[cls] > real'(first)) begin
            fail($sformatf("%s epilogue took %0.3f cycles per row, past the bound of %0d",
                           response, tb_epi_pkg::worst_rate[cls], first));
          end
        end
        "EPI_REPORT": begin
          for (int cls = 0; cls < tb_epi_pkg::NumClasses; cls++) begin
            $display("EPI_REPORT %s: %0d blocks, worst %0.3f cycles per row, %0.0f cycles from %0d",
                     tb_epi_pkg::class_name(cls), tb_epi_pkg::blocks[cls],
                     tb_epi_pkg::worst_rate[cls], tb_epi_pkg::worst_span[cls],
                     tb_epi_pkg::worst_at[cls]);
          end
          $display("EPI_REPORT chain held %0d cycles at most, ending at %0d",
                   tb_epi_pkg::chain_wait_worst, tb_epi_pkg::chain_wait_at);
        end
        "CHAIN_WAIT": begin
          count = $sscanf(text, "%s %d", word, first);
          if (count != 2) fail("bad CHAIN_WAIT line");
          $display("METRIC chain_wait %0d", tb_epi_pkg::chain_wait_worst);
          $display("CHAIN_WAIT longest run of arr_stg_chain_ready low %0d cycles, ending at %0d",
                   tb_epi_pkg::chain_wait_worst, tb_epi_pkg::chain_wait_at);
          if (tb_epi_pkg::chain_wait_worst > first) begin
            fail($sformatf("shadow chain held for %0d cycles, past the bound of %0d",
                           tb_epi_pkg::chain_wait_worst, first));
          end
        end
        "QUANT_STALL": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          if (count != 3) fail("bad QUANT_STALL line");
          $display("METRIC quant_stall %0d", tb_epi_pkg::quant_stall[first]);
          $display("QUANT_STALL context %0d rows held %0d cycles at vec_quant_row", first,
                   tb_epi_pkg::quant_stall[first]);
          $display("QUANT_STALL context %0d write-back waited %0d cycles for a bank", first,
                   tb_epi_pkg::wb_wait[first]);
          for (int cls = 0; cls < tb_epi_pkg::NumClasses; cls++) begin
            $display("QUANT_STALL class %s %0d cycles", tb_epi_pkg::class_name(cls),
                     tb_epi_pkg::quant_stall_cls[cls]);
          end
          if (tb_epi_pkg::quant_stall[first] < second) begin
            fail($sformatf("context %0d rows were held %0d cycles at the quantizer, the case needs %0d",
                           first, tb_epi_pkg::quant_stall[first], second));
          end
        end
        "VEC_BUSY": begin
          count = $sscanf(text, "%s %d", word, first);
          if (count != 2) fail("bad VEC_BUSY line");
          $display("VEC_BUSY context %0d: %0d rows in, %0d rows out at cycle %0d", first,
                   tb_epi_pkg::rows_in[first], tb_epi_pkg::rows_out[first], cycle);
          if (tb_epi_pkg::rows_in[first] <= tb_epi_pkg::rows_out[first]) begin
            fail($sformatf("line %0d: no row of context %0d in the vector unit", line_number,
                           first));
          end
        end
        "ATTN_ORDER": begin
          count = $sscanf(text, "%s %d %d", word, first, second);
          if (count != 3) fail("bad ATTN_ORDER line");
          $display("ATTN_ORDER %0d PV tiles checked against their P write-back, %0d blocks in order",
                   tb_epi_pkg::pv_checked, tb_epi_pkg::attn_blocks_ordered);
          if (tb_epi_pkg::pv_checked < first || tb_epi_pkg::attn_blocks_ordered < second) begin
            fail($sformatf("line %0d: %0d PV tiles and %0d blocks checked, the case needs %0d and %0d",
                           line_number, tb_epi_pkg::pv_checked, tb_epi_pkg::attn_blocks_ordered,
                           first, second));
          end
        end
        "COUNTER_SWEEP": begin
          string fields[$];
          int unsigned ctx_list[$];
          int unsigned user_list[$];
          longint unsigned read_list[$];
          longint unsigned write_list[$];
          split_fields(text, fields);
          if (fields.size() < 6 || (fields.size() - 2) % 4 != 0) fail("bad COUNTER_SWEEP line");
          for (int i = 2; i < fields.size(); i += 4) begin
            ctx_list.push_back(fields[i].atoi());
            user_list.push_back(fields[i+1].atohex());
            read_list.push_back(fields[i+2].atoi());
            write_list.push_back(fields[i+3].atoi());
          end
          sweep_counters(fields[1].atoi(), ctx_list, user_list, read_list, write_list);
        end
        "COUNTERS_EXACT": begin
          longint unsigned model_read;
          longint unsigned model_write;
          count = $sscanf(text, "%s %d %h %d %d", word, first, second, model_read, model_write);
          if (count != 5) fail("bad COUNTERS_EXACT line");
          check_counters_exact(first, second, model_read, model_write);
        end
        "READY_WAIT": begin
          string later;
          longint unsigned worst;
          longint unsigned worst_at;
          int unsigned episodes;
          count = $sscanf(text, "%s %d %s %s %d", word, first, response, later, second);
          if (count != 5 || !marks.exists(response) || !(later == "now" || marks.exists(later))) begin
            fail("bad READY_WAIT line");
          end
          tb_tile_pkg::ready_waits(first, marks[response], later == "now" ? cycle : marks[later],
                                   worst, worst_at, episodes);
          $display("METRIC ready_wait context %0d worst %0d array cycles of other contexts from its tile ready to its commit (ready from cycle %0d), %0d waits (limit %0d)",
                   first, worst, worst_at, episodes, second);
          if (episodes == 0) defer_fail($sformatf("line %0d: context %0d never waited ready", line_number, first));
          if (worst > second) begin
            defer_fail($sformatf("line %0d: context %0d waited %0d array cycles of other contexts from cycle %0d, limit %0d",
                                 line_number, first, worst, worst_at, second));
          end
        end
        "KEPT_CREDIT": begin
          string later;
          longint unsigned limit;
          int unsigned turns;
          int unsigned above;
          longint unsigned worst;
          longint unsigned worst_at;
          count = $sscanf(text, "%s %d %s %s %d %d", word, first, response, later, limit, second);
          if (count != 6 || !marks.exists(response) || !(later == "now" || marks.exists(later))) begin
            fail("bad KEPT_CREDIT line");
          end
          tb_tile_pkg::turn_charges(first, marks[response], later == "now" ? cycle : marks[later],
                                    limit, turns, above, worst, worst_at);
          $display("METRIC kept_credit context %0d %0d of %0d turns charged above %0d array cycles, largest %0d (from cycle %0d), at least %0d needed",
                   first, above, turns, limit, worst, worst_at, second);
          if (above < second) begin
            defer_fail($sformatf("line %0d: context %0d charged more than %0d array cycles in %0d turns, the case needs %0d",
                                 line_number, first, limit, above, second));
          end
        end
        "IDLE_READY": begin
          string later;
          count = $sscanf(text, "%s %s %s %d", word, response, later, first);
          if (count != 4 || !marks.exists(response) || !(later == "now" || marks.exists(later))) begin
            fail("bad IDLE_READY line");
          end
          check_idle_ready(marks[response], later == "now" ? cycle : marks[later], first);
        end
        "BUSY_SAMPLE": begin
          string fields[$];
          int unsigned ctx_list[$];
          split_fields(text, fields);
          if (fields.size() < 3) fail("bad BUSY_SAMPLE line");
          for (int i = 2; i < fields.size(); i++) ctx_list.push_back(fields[i].atoi());
          sample_busy(fields[1], ctx_list);
        end
        "BUSY_TRACE": begin
          string fields[$];
          int unsigned ctx_list[$];
          split_fields(text, fields);
          if (fields.size() < 5) fail("bad BUSY_TRACE line");
          for (int i = 4; i < fields.size(); i++) ctx_list.push_back(fields[i].atoi());
          trace_busy(fields[1], fields[2].atoi(), fields[3].atoi(), ctx_list);
        end
        "BUSY_SHARE": begin
          string fields[$];
          int unsigned ctx_list[$];
          int unsigned weight_list[$];
          split_fields(text, fields);
          if (fields.size() < 6 || fields.size() % 2 == 1) fail("bad BUSY_SHARE line");
          for (int i = 4; i < fields.size(); i += 2) begin
            ctx_list.push_back(fields[i].atoi());
            weight_list.push_back(fields[i+1].atoi());
          end
          check_busy_share(fields[1], fields[2], real'(fields[3].atoi()), ctx_list, weight_list);
        end
        "BUSY_DELTA": begin
          string later;
          count = $sscanf(text, "%s %s %s %d %d %d", word, response, later, first, second, third);
          if (count != 6) fail("bad BUSY_DELTA line");
          check_busy_delta(response, later, first, second, third);
        end
        "BUSY_GAP": begin
          count = $sscanf(text, "%s %s %d %d", word, response, first, second);
          if (count != 4) fail("bad BUSY_GAP line");
          check_busy_gap(response, first, second);
        end
        "WB_WAIT": begin
          count = $sscanf(text, "%s %d %d %d", word, first, second, third);
          if (count != 4) fail("bad WB_WAIT line");
          wait_wb_wait(first, second, third);
        end
        "TIMED_W": begin
          if (count_fields(text) == 5) begin
            count = $sscanf(text, "%s %d %h %h %d", word, first, second, third, fourth);
          end else begin
            count  = $sscanf(text, "%s %d %h %h", word, first, second, third);
            fourth = 1;
          end
          if (count < 4) fail("bad TIMED_W line");
          for (longint unsigned index = 0; index < fourth; index++) begin
            u_host.timed_add(1'b0, first, HostAddrW'(second), 32'(third + index));
          end
        end
        "TIMED_R": begin
          count = $sscanf(text, "%s %d %h", word, first, second);
          if (count != 3) fail("bad TIMED_R line");
          u_host.timed_add(1'b1, first, HostAddrW'(second), '0);
        end
        "TIMED_RUN": begin
          count = $sscanf(text, "%s %d", word, first);
          if (count != 2) fail("bad TIMED_RUN line");
          check_timed_group(first);
        end
        "TIMED_CHECKED": begin
          count = $sscanf(text, "%s %d", word, first);
          if (count != 2) fail("bad TIMED_CHECKED line");
          $display("METRIC host_order %0d reads checked, %0d broke the order rules",
                   host_order_reads, host_order_broken);
          if (host_order_broken != 0) begin
            fail($sformatf("%0d of %0d timed reads broke the host port order (interface specification, section 2.2), first: %s",
                           host_order_broken, host_order_reads, host_order_first));
          end
          if (host_order_reads < first) begin
            fail($sformatf("only %0d timed reads were checked, the case needs %0d", host_order_reads,
                           first));
          end
        end
        "STREAM_DONE": begin
          count = $sscanf(text, "%s %d %h %d", word, first, second, third);
          if (count != 4) fail("bad STREAM_DONE line");
          wait_stream_done(first, second, third);
        end
        "END":   ended = 1'b1;
        default: fail($sformatf("line %0d: unknown command %s", line_number, command));
      endcase
    end
    $fclose(fd);
    if (!ended) fail("host.cmd has no END");

    // Every burst issued on the memory port must complete
    begin
      longint unsigned limit;
      limit = cycle + 20_000;
      while (u_stream_mon.open_total() != 0) begin
        if (cycle >= limit) begin
          fail($sformatf("%0d bursts still open on the memory port at the end",
                         u_stream_mon.open_total()));
        end
        @(posedge clk);
      end
    end

    compare_memory(mismatches);
    if (mismatches != 0) fail($sformatf("%0d memory mismatches", mismatches));
    check_interrupts();
    if (deferred_problem != "") fail(deferred_problem);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    string name;
    // The flops start from random values, so reset is given a real falling
    // edge after time zero for the asynchronous resets to act on. The reset
    // synchronizer is set high first, because a synchronized reset that
    // starts low gives the flops below it no falling edge, and they would
    // take their reset only at the first clock edge instead of at once.
    rst_n = 1'b1;
    force u_dut.u_rst_sync.sync_q = '1;
    #0.05;
    release u_dut.u_rst_sync.sync_q;
    #0.05;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("case=%s", name)) case_name = name;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = {"build/top/cases/", case_name};
    $display("CASE %s from %s, seed %0d", case_name, case_dir, seed);

    load_memory();
    load_tiles();
    repeat (8) @(posedge clk);
    #0.4;
    rst_n = 1'b1;
    run_script();

    u_irq_mon.print_edges();
    $display("AXI %0d read and %0d write bursts, %0d reordered reads, %0d interleaved",
             u_axi_chk.bursts_read, u_axi_chk.bursts_written, u_mem.reads_reordered,
             u_mem.reads_interleaved);
    $display("TEST %s PASS", case_name);
    $finish;
  end

endmodule
