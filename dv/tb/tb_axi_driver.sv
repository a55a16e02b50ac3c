// ============================================================================
// tb_axi_driver.sv
// Random AXI4 master with a scoreboard for memory model self-tests
// ============================================================================

module tb_axi_driver
  import tb_top_pkg::*;
#(
    parameter int unsigned IdW   = 5,
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 512
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    output logic               awvalid,
    input  logic               awready,
    output logic [    IdW-1:0] awid,
    output logic [  AddrW-1:0] awaddr,
    output logic [        7:0] awlen,
    output logic               wvalid,
    input  logic               wready,
    output logic [  DataW-1:0] wdata,
    output logic [DataW/8-1:0] wstrb,
    output logic               wlast,
    input  logic               bvalid,
    output logic               bready,
    input  logic [    IdW-1:0] bid,
    input  logic [        1:0] bresp,
    output logic               arvalid,
    input  logic               arready,
    output logic [    IdW-1:0] arid,
    output logic [  AddrW-1:0] araddr,
    output logic [        7:0] arlen,
    input  logic               rvalid,
    output logic               rready,
    input  logic [    IdW-1:0] rid,
    input  logic [  DataW-1:0] rdata,
    input  logic [        1:0] rresp,
    input  logic               rlast
);

  localparam int unsigned StrbW = DataW / 8;

  typedef struct {
    longint unsigned line;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned issued;
  } read_t;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  logic            [DataW-1:0] shadow              [longint unsigned];
  longint unsigned             err_low = 0;
  longint unsigned             err_high = 0;
  logic            [      1:0] err_resp = RespOkay;
  read_t                       reads_open          [2**IdW]           [$];
  int unsigned                 writes_open = 0;
  int unsigned                 rready_pct = 70;
  longint unsigned             beats_checked = 0;
  longint unsigned             first_latency = 0;
  longint unsigned             last_beat_cycle = 0;
  int unsigned                 err_beats_seen = 0;
  int unsigned                 err_writes_seen = 0;

  function automatic logic [1:0] expected_resp(input longint unsigned line);
    longint unsigned first;
    first = line * LineBytes;
    if (err_high != 0 && first <= err_high && first + LineBytes - 1 >= err_low) return err_resp;
    return RespOkay;
  endfunction

  function automatic logic [DataW-1:0] shadow_line(input longint unsigned line);
    return shadow.exists(line) ? shadow[line] : '0;
  endfunction

  initial begin
    awvalid = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    rready  = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  // Released two edges after rst_n, like the block it stands in for
  logic [1:0] release_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else release_q <= {release_q[0], 1'b1};
  end

  always @(posedge clk) begin
    if (release_q[1]) begin
      if (rvalid && rready) begin
        if (reads_open[rid].size() == 0) fail($sformatf("R on idle ID %0d", rid));
        else begin
          longint unsigned line;
          line = reads_open[rid][0].line + reads_open[rid][0].beat;
          if (reads_open[rid][0].beat == 0 && first_latency == 0) begin
            first_latency = cycle - reads_open[rid][0].issued;
          end
          if (rresp !== expected_resp(line)) begin
            fail($sformatf("line %h returned %s", line * LineBytes, resp_name(rresp)));
          end
          if (rresp == RespOkay && rdata !== shadow_line(line)) begin
            fail($sformatf("line %h read data differs from the scoreboard", line * LineBytes));
          end
          if (rresp != RespOkay) err_beats_seen++;
          if (rlast != (reads_open[rid][0].beat == reads_open[rid][0].len)) begin
            fail($sformatf("RLAST wrong on ID %0d", rid));
          end
          beats_checked++;
          last_beat_cycle = cycle;
          reads_open[rid][0].beat++;
          if (rlast) void'(reads_open[rid].pop_front());
        end
      end
      if (bvalid && bready) begin
        writes_open--;
        if (bresp != RespOkay) err_writes_seen++;
      end
      rready <= $urandom_range(99, 0) < rready_pct;
      bready <= $urandom_range(99, 0) < rready_pct;
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  task automatic read_burst(input logic [IdW-1:0] id, input longint unsigned line,
                            input int unsigned len);
    read_t entry;
    #0.1;
    arvalid = 1'b1;
    arid    = id;
    araddr  = AddrW'(line * LineBytes);
    arlen   = 8'(len);
    do @(posedge clk); while (!(arvalid && arready));
    entry.line   = line;
    entry.len    = len;
    entry.beat   = 0;
    entry.issued = cycle;
    reads_open[id].push_back(entry);
    #0.1;
    arvalid = 1'b0;
  endtask

  // Requests change 0.1 ns after the edge, so no process samples them in a race
  // Strobes are random, so the scoreboard merges exactly as the memory must
  task automatic write_burst(input logic [IdW-1:0] id, input longint unsigned line,
                             input int unsigned len);
    #0.1;
    awvalid = 1'b1;
    awid    = id;
    awaddr  = AddrW'(line * LineBytes);
    awlen   = 8'(len);
    do @(posedge clk); while (!(awvalid && awready));
    #0.1;
    awvalid = 1'b0;
    writes_open++;
    for (int unsigned beat = 0; beat <= len; beat++) begin
      logic [DataW-1:0] data;
      logic [StrbW-1:0] strb;
      logic [DataW-1:0] word;
      for (int part = 0; part < DataW / 32; part++) data[32*part+:32] = $urandom;
      strb   = {$urandom, $urandom};
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
      wlast  = beat == len;
      do @(posedge clk); while (!(wvalid && wready));
      #0.1;
      if (expected_resp(line + beat) == RespOkay) begin
        word = shadow_line(line + beat);
        for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
          if (strb[byte_index]) word[8*byte_index+:8] = data[8*byte_index+:8];
        end
        shadow[line+beat] = word;
      end
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
  endtask

  function automatic int unsigned reads_pending();
    int unsigned total;
    total = 0;
    foreach (reads_open[id]) total += reads_open[id].size();
    return total;
  endfunction

  task automatic drain(input longint unsigned timeout);
    longint unsigned limit;
    limit = cycle + timeout;
    while (reads_pending() != 0 || writes_open != 0) begin
      if (cycle > limit) fail("memory model left bursts unanswered");
      @(posedge clk);
    end
  endtask

endmodule
