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

endmodule
