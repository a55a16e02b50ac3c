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

  // Reads a 48-bit counter as HI, LO, HI and retries when the halves tear
  task automatic read_counter(input logic [HostAddrW-1:0] addr, output longint unsigned value);
    logic [31:0] high_first;
    logic [31:0] low;
    logic [31:0] high_second;
    for (int attempt = 0; attempt < 8; attempt++) begin
      host_read(addr + 4, high_first, RespOkay);
      host_read(addr, low, RespOkay);
      host_read(addr + 4, high_second, RespOkay);
      if (high_first == high_second) begin
        value = {16'h0, high_first[15:0], low};
        return;
      end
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
          read_counter(ctx_page(first, 'h040), busy);
          span = u_irq_mon.last_rise[first] - marks[response];
          percent = 100.0 * real'(busy) / real'(span);
          $display("METRIC utilization %0.2f", percent);
          $display("UTIL busy %0d cycles over %0d cycles from %s to irq %0d", busy, span, response,
                   first);
          if (percent < real'(second)) begin
            fail($sformatf("utilization %0.2f%% below the required %0d%%", percent, second));
          end
        end
        "END":   ended = 1'b1;
        default: fail($sformatf("line %0d: unknown command %s", line_number, command));
      endcase
    end
    $fclose(fd);
    if (!ended) fail("host.cmd has no END");

    compare_memory(mismatches);
    if (mismatches != 0) fail($sformatf("%0d memory mismatches", mismatches));
    check_interrupts();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    string name;
    // The flops start from random values, so reset is given a real falling
    // edge after time zero for the asynchronous resets to act on
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("case=%s", name)) case_name = name;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = {"build/top/cases/", case_name};
    $display("CASE %s from %s, seed %0d", case_name, case_dir, seed);

    load_memory();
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
