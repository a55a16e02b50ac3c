// ============================================================================
// tb_mem.sv
// AXI4 memory model with reordering and error ranges
// ============================================================================

module tb_mem
  import tb_top_pkg::*;
#(
    parameter int unsigned IdW   = 5,
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 512
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input  logic               awvalid,
    output logic               awready,
    input  logic [    IdW-1:0] awid,
    input  logic [  AddrW-1:0] awaddr,
    input  logic [        7:0] awlen,
    input  logic               wvalid,
    output logic               wready,
    input  logic [  DataW-1:0] wdata,
    input  logic [DataW/8-1:0] wstrb,
    input  logic               wlast,
    output logic               bvalid,
    input  logic               bready,
    output logic [    IdW-1:0] bid,
    output logic [        1:0] bresp,
    input  logic               arvalid,
    output logic               arready,
    input  logic [    IdW-1:0] arid,
    input  logic [  AddrW-1:0] araddr,
    input  logic [        7:0] arlen,
    output logic               rvalid,
    input  logic               rready,
    output logic [    IdW-1:0] rid,
    output logic [  DataW-1:0] rdata,
    output logic [        1:0] rresp,
    output logic               rlast
);

  localparam int unsigned StrbW = DataW / 8;

  typedef struct {
    int unsigned     serial;
    logic [IdW-1:0]  id;
    longint unsigned line;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
  } burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0]      resp;
  } err_range_t;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic            [DataW-1:0] lines                 [longint unsigned];
  bit                          written               [longint unsigned];
  err_range_t                  err_ranges            [$];

  // --------------------------------------------------------------------------
  // Latency profile
  // --------------------------------------------------------------------------
  string                       profile = "fast";
  int unsigned                 ready_pct = 100;
  int unsigned                 wready_pct = 100;
  int unsigned                 read_lat_min = 2;
  int unsigned                 read_lat_max = 6;
  int unsigned                 write_lat_min = 2;
  int unsigned                 write_lat_max = 6;
  int unsigned                 gap_pct = 0;
  bit                          interleave = 1'b1;
  bit                          wready_open = 1'b0;

  // Statistics that self-tests and coverage goals read
  int unsigned                 reads_reordered = 0;
  int unsigned                 reads_interleaved = 0;
  int unsigned                 writes_reordered = 0;
  int unsigned                 err_beats = 0;
  longint unsigned             read_beats = 0;
  longint unsigned             write_beats = 0;

  function automatic bit set_profile(input string name);
    case (name)
      "fast": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 2;
        read_lat_max = 6;
        write_lat_min = 2;
        write_lat_max = 6;
        gap_pct = 0;
        interleave = 1'b1;
        wready_open = 1'b0;
      end
      "random": begin
        ready_pct = 75;
        wready_pct = 75;
        read_lat_min = 5;
        read_lat_max = 60;
        write_lat_min = 5;
        write_lat_max = 60;
        gap_pct = 20;
        interleave = 1'b1;
        wready_open = 1'b0;
      end
      "backpressure": begin
        ready_pct = 30;
        wready_pct = 30;
        read_lat_min = 20;
        read_lat_max = 150;
        write_lat_min = 20;
        write_lat_max = 150;
        gap_pct = 50;
        interleave = 1'b1;
        wready_open = 1'b0;
      end
      "fixed200": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 200;
        read_lat_max = 200;
        write_lat_min = 200;
        write_lat_max = 200;
        gap_pct = 0;
        interleave = 1'b0;
        wready_open = 1'b0;
      end
      "fixed60": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 60;
        read_lat_max = 60;
        write_lat_min = 60;
        write_lat_max = 60;
        gap_pct = 0;
        interleave = 1'b0;
        wready_open = 1'b0;
      end
      "fast12": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 2;
        read_lat_max = 12;
        write_lat_min = 2;
        write_lat_max = 12;
        gap_pct = 0;
        interleave = 1'b1;
        wready_open = 1'b0;
      end
      "wready10": begin
        ready_pct = 100;
        wready_pct = 10;
        read_lat_min = 2;
        read_lat_max = 6;
        write_lat_min = 2;
        write_lat_max = 20;
        gap_pct = 0;
        interleave = 1'b1;
        wready_open = 1'b0;
      end
      // wready stays high while no write address waits, so a W beat offered
      // with its own AW is taken at once
      "fast12_b20": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 2;
        read_lat_max = 12;
        write_lat_min = 2;
        write_lat_max = 20;
        gap_pct = 0;
        interleave = 1'b1;
        wready_open = 1'b1;
      end
      "fast12_b250": begin
        ready_pct = 100;
        wready_pct = 100;
        read_lat_min = 2;
        read_lat_max = 12;
        write_lat_min = 150;
        write_lat_max = 250;
        gap_pct = 0;
        interleave = 1'b1;
        wready_open = 1'b1;
      end
      default: return 1'b0;
    endcase
    profile = name;
    return 1'b1;
  endfunction

  function automatic void add_error(input longint unsigned low, input longint unsigned high,
                                    input logic [1:0] resp);
    err_range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    err_ranges.push_back(range);
  endfunction

  function automatic logic [1:0] line_resp(input longint unsigned line);
    longint unsigned first;
    longint unsigned last;
    first = line * LineBytes;
    last  = first + LineBytes - 1;
    foreach (err_ranges[i]) begin
      if (first <= err_ranges[i].high && last >= err_ranges[i].low) return err_ranges[i].resp;
    end
    return RespOkay;
  endfunction

  function automatic void load_line(input longint unsigned addr, input logic [DataW-1:0] data);
    lines[addr/LineBytes] = data;
  endfunction

  function automatic logic [DataW-1:0] read_line(input longint unsigned addr);
    longint unsigned line;
    line = addr / LineBytes;
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function automatic bit was_written(input longint unsigned addr);
    return written.exists(addr / LineBytes);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int unsigned pick_latency(input int unsigned low, input int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  burst_t      read_q               [$];
  int unsigned read_serial = 0;
  int          read_current = -1;
  int unsigned last_read_serial = 0;

  // Oldest burst of each ID whose latency has passed
  function automatic void read_candidates(output int unsigned pick[$]);
    bit [2**IdW-1:0] seen;
    seen = '0;
    pick.delete();
    foreach (read_q[i]) begin
      if (!seen[read_q[i].id] && read_q[i].due <= cycle) pick.push_back(i);
      seen[read_q[i].id] = 1'b1;
    end
  endfunction

  function automatic int find_read(input int unsigned serial);
    foreach (read_q[i]) if (read_q[i].serial == serial) return i;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q.delete();
      read_current = -1;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      int index;
      int unsigned pick[$];
      bit hold;

      // Beat accepted
      hold = rvalid && !rready;
      if (rvalid && rready) begin
        index = find_read(read_current);
        read_beats++;
        if (index >= 0) begin
          read_q[index].beat++;
          if (read_q[index].beat > read_q[index].len) begin
            read_q.delete(index);
            read_current = -1;
          end
        end
      end

      // Address accepted
      if (arvalid && arready) begin
        burst_t burst;
        burst.serial = ++read_serial;
        burst.id     = arid;
        burst.line   = araddr / LineBytes;
        burst.len    = arlen;
        burst.beat   = 0;
        burst.due    = cycle + pick_latency(read_lat_min, read_lat_max) - 1;
        burst.resp   = RespOkay;
        read_q.push_back(burst);
      end
      arready <= chance(ready_pct);

      // Next beat
      if (!hold) begin
        rvalid <= 1'b0;
        index = -1;
        if (read_current >= 0 && !interleave) index = find_read(read_current);
        if (index < 0) begin
          read_candidates(pick);
          if (pick.size() > 0) begin
            index = interleave ? pick[$urandom_range(pick.size()-1, 0)] : pick[0];
          end
        end
        if (index >= 0 && !chance(gap_pct)) begin
          longint unsigned line;
          if (read_current >= 0 && read_q[index].serial != read_current) reads_interleaved++;
          if (read_q[index].beat == 0 && read_q[index].serial < last_read_serial) begin
            reads_reordered++;
          end
          if (read_q[index].beat == 0) last_read_serial = read_q[index].serial;
          read_current = read_q[index].serial;
          line = read_q[index].line + read_q[index].beat;
          rvalid <= 1'b1;
          rid    <= read_q[index].id;
          rresp  <= line_resp(line);
          rdata  <= lines.exists(line) ? lines[line] : '0;
          rlast  <= read_q[index].beat == read_q[index].len;
          if (line_resp(line) != RespOkay) err_beats++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  burst_t      aw_q                  [$];
  burst_t      b_q                   [$];
  int unsigned write_serial = 0;
  int unsigned last_write_serial = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      int unsigned pick[$];
      bit [2**IdW-1:0] seen;

      // Response accepted
      if (bvalid && bready) void'(b_q.pop_front());

      // Address accepted
      if (awvalid && awready) begin
        burst_t burst;
        burst.serial = ++write_serial;
        burst.id     = awid;
        burst.line   = awaddr / LineBytes;
        burst.len    = awlen;
        burst.beat   = 0;
        burst.due    = 0;
        burst.resp   = RespOkay;
        aw_q.push_back(burst);
      end

      // Data beat, merged under its strobes unless the line is an error range
      if (wvalid && wready && aw_q.size() > 0) begin
        longint unsigned line;
        logic [1:0] resp;
        logic [DataW-1:0] word;
        line = aw_q[0].line + aw_q[0].beat;
        resp = line_resp(line);
        write_beats++;
        if (resp == RespOkay) begin
          word = lines.exists(line) ? lines[line] : '0;
          for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
            if (wstrb[byte_index]) word[8*byte_index+:8] = wdata[8*byte_index+:8];
          end
          lines[line]   = word;
          written[line] = 1'b1;
        end else if (aw_q[0].resp == RespOkay) begin
          aw_q[0].resp = resp;
        end
        aw_q[0].beat++;
        if (wlast || aw_q[0].beat > aw_q[0].len) begin
          aw_q[0].due = cycle + pick_latency(write_lat_min, write_lat_max) - 1;
          b_q.push_back(aw_q[0]);
          void'(aw_q.pop_front());
        end
      end
      awready <= chance(ready_pct);
      wready  <= (aw_q.size() > 0 || wready_open) && chance(wready_pct);

      // Response order is free across IDs and kept within one ID
      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        seen = '0;
        pick.delete();
        foreach (b_q[i]) begin
          if (!seen[b_q[i].id] && b_q[i].due <= cycle) pick.push_back(i);
          seen[b_q[i].id] = 1'b1;
        end
        if (pick.size() > 0 && !chance(gap_pct)) begin
          int unsigned index;
          burst_t chosen;
          index  = interleave ? pick[$urandom_range(pick.size()-1, 0)] : pick[0];
          chosen = b_q[index];
          if (chosen.serial < last_write_serial) writes_reordered++;
          last_write_serial = chosen.serial;
          b_q.delete(index);
          b_q.push_front(chosen);
          bvalid <= 1'b1;
          bid    <= chosen.id;
          bresp  <= chosen.resp;
        end
      end
    end
  end

endmodule
