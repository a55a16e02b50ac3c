// ============================================================================
// tb_host.sv
// Host CPU model, AXI4-Lite master
// ============================================================================

module tb_host #(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32
) (
    input logic clk,
    input logic rst_n,

    output logic               awvalid,
    input  logic               awready,
    output logic [  AddrW-1:0] awaddr,
    output logic [        2:0] awprot,
    output logic               wvalid,
    input  logic               wready,
    output logic [  DataW-1:0] wdata,
    output logic [DataW/8-1:0] wstrb,
    input  logic               bvalid,
    output logic               bready,
    input  logic [        1:0] bresp,
    output logic               arvalid,
    input  logic               arready,
    output logic [  AddrW-1:0] araddr,
    output logic [        2:0] arprot,
    input  logic               rvalid,
    output logic               rready,
    input  logic [  DataW-1:0] rdata,
    input  logic [        1:0] rresp
);

  // Signals change 0.1 ns after the edge, so no process samples them in a race.
  // Largest random delay in cycles before a valid or ready is raised
  int unsigned delay_max = 3;

  // Order of the address and data phases seen so far, for coverage goals
  int unsigned aw_first_count = 0;
  int unsigned w_first_count = 0;
  int unsigned same_cycle_count = 0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  function automatic int unsigned pick_delay(input bit no_delay);
    return no_delay ? 0 : $urandom_range(delay_max, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Register write
  // --------------------------------------------------------------------------
  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [DataW/8-1:0] strb, input bit no_delay, output logic [1:0] resp);
    longint unsigned aw_done;
    longint unsigned w_done;
    aw_done = 0;
    w_done  = 0;
    fork
      begin : address_phase
        repeat (pick_delay(no_delay)) @(posedge clk);
        #0.1;
        awvalid = 1'b1;
        awaddr  = addr;
        awprot  = 3'($urandom);
        do @(posedge clk); while (!(awvalid && awready));
        #0.1;
        awvalid = 1'b0;
        aw_done = $time;
      end
      begin : data_phase
        repeat (pick_delay(no_delay)) @(posedge clk);
        #0.1;
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk); while (!(wvalid && wready));
        #0.1;
        wvalid = 1'b0;
        w_done = $time;
      end
    join
    if (aw_done < w_done) aw_first_count++;
    else if (w_done < aw_done) w_first_count++;
    else same_cycle_count++;

    repeat (pick_delay(no_delay)) @(posedge clk);
    #0.1;
    bready = 1'b1;
    do @(posedge clk); while (!(bvalid && bready));
    resp = bresp;
    #0.1;
    bready = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Register read
  // --------------------------------------------------------------------------
  task automatic read(input logic [AddrW-1:0] addr, input bit no_delay,
                      output logic [DataW-1:0] data, output logic [1:0] resp);
    repeat (pick_delay(no_delay)) @(posedge clk);
    #0.1;
    arvalid = 1'b1;
    araddr  = addr;
    arprot  = 3'($urandom);
    do @(posedge clk); while (!(arvalid && arready));
    #0.1;
    arvalid = 1'b0;

    repeat (pick_delay(no_delay)) @(posedge clk);
    #0.1;
    rready = 1'b1;
    do @(posedge clk); while (!(rvalid && rready));
    data = rdata;
    resp = rresp;
    #0.1;
    rready = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Timed accesses
  // --------------------------------------------------------------------------
  // Cycles of a timed group are counted in edges from its start. Every valid
  // is raised in its chosen cycle, and bready and rready stay high throughout.
  typedef struct {
    bit               is_read;
    longint unsigned  at;
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] data;
    longint unsigned  raised;
    longint unsigned  addr_cycle;
    longint unsigned  data_cycle;
    longint unsigned  resp_cycle;
    logic [1:0]       resp;
  } timed_access_t;

  localparam longint unsigned NotYet = '1;

  timed_access_t timed[$];

  function automatic void timed_add(input bit is_read, input longint unsigned at,
                                    input logic [AddrW-1:0] addr, input logic [DataW-1:0] data);
    timed_access_t access;
    access.is_read    = is_read;
    access.at         = at;
    access.addr       = addr;
    access.data       = data;
    access.raised     = NotYet;
    access.addr_cycle = NotYet;
    access.data_cycle = NotYet;
    access.resp_cycle = NotYet;
    access.resp       = '0;
    timed.push_back(access);
  endfunction

  // Address channels of the group: AW for writes, AR for reads
  task automatic timed_address(input bit is_read, input int unsigned slots[$],
                               input longint unsigned limit);
    int unsigned next;
    bit hit;
    next = 0;
    for (longint unsigned k = 0; next < slots.size() && k < limit; k++) begin
      if (timed[slots[next]].raised == NotYet && timed[slots[next]].at <= k) begin
        timed[slots[next]].raised = k;
        if (is_read) begin
          arvalid = 1'b1;
          araddr  = timed[slots[next]].addr;
          arprot  = '0;
        end else begin
          awvalid = 1'b1;
          awaddr  = timed[slots[next]].addr;
          awprot  = '0;
        end
      end
      @(posedge clk);
      hit = is_read ? arvalid && arready : awvalid && awready;
      #0.1;
      if (hit) begin
        timed[slots[next]].addr_cycle = k;
        next++;
        if (is_read) arvalid = 1'b0;
        else awvalid = 1'b0;
      end
    end
    if (is_read) arvalid = 1'b0;
    else awvalid = 1'b0;
  endtask

  task automatic timed_data(input int unsigned slots[$], input longint unsigned limit);
    int unsigned next;
    bit raised;
    bit hit;
    next   = 0;
    raised = 1'b0;
    for (longint unsigned k = 0; next < slots.size() && k < limit; k++) begin
      if (!raised && timed[slots[next]].at <= k) begin
        raised = 1'b1;
        wvalid = 1'b1;
        wdata  = timed[slots[next]].data;
        wstrb  = '1;
      end
      @(posedge clk);
      hit = wvalid && wready;
      #0.1;
      if (hit) begin
        timed[slots[next]].data_cycle = k;
        next++;
        raised = 1'b0;
        wvalid = 1'b0;
      end
    end
    wvalid = 1'b0;
  endtask

  // Responses return in order, B for writes and R for reads
  task automatic timed_response(input bit is_read, input int unsigned slots[$],
                                input longint unsigned limit);
    int unsigned next;
    bit hit;
    logic [1:0] resp;
    logic [DataW-1:0] data;
    next = 0;
    if (is_read) rready = 1'b1;
    else bready = 1'b1;
    for (longint unsigned k = 0; next < slots.size() && k < limit; k++) begin
      @(posedge clk);
      hit  = is_read ? rvalid && rready : bvalid && bready;
      resp = is_read ? rresp : bresp;
      data = rdata;
      #0.1;
      if (hit) begin
        timed[slots[next]].resp_cycle = k;
        timed[slots[next]].resp       = resp;
        if (is_read) timed[slots[next]].data = data;
        next++;
      end
    end
    if (is_read) rready = 1'b0;
    else bready = 1'b0;
  endtask

  // Runs the queued group from the next edge; returns 0 when some access
  // did not complete within the limit
  task automatic timed_run(input longint unsigned limit, output bit complete);
    int unsigned writes[$];
    int unsigned reads [$];
    foreach (timed[i]) begin
      if (timed[i].is_read) reads.push_back(i);
      else writes.push_back(i);
    end
    @(posedge clk);
    #0.1;
    fork
      timed_address(1'b0, writes, limit);
      timed_data(writes, limit);
      timed_response(1'b0, writes, limit);
      timed_address(1'b1, reads, limit);
      timed_response(1'b1, reads, limit);
    join
    complete = 1'b1;
    foreach (timed[i]) begin
      if (timed[i].resp_cycle == NotYet) complete = 1'b0;
    end
  endtask

endmodule
