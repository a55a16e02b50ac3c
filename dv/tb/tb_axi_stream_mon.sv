// ============================================================================
// tb_axi_stream_mon.sv
// Memory port traffic per stream ID and priority class
// ============================================================================

module tb_axi_stream_mon
  import tb_top_pkg::*;
#(
    parameter int unsigned IdW   = 5,
    parameter int unsigned DataW = 512,
    parameter int unsigned UserW = 16
) (
    input logic            clk,
    input logic            rst_n,
    input longint unsigned cycle,

    input logic               awvalid,
    input logic               awready,
    input logic [    IdW-1:0] awid,
    input logic [        7:0] awlen,
    input logic [  UserW-1:0] awuser,
    input logic               wvalid,
    input logic               wready,
    input logic [DataW/8-1:0] wstrb,
    input logic               wlast,
    input logic               bvalid,
    input logic               bready,
    input logic [    IdW-1:0] bid,
    input logic               arvalid,
    input logic               arready,
    input logic [    IdW-1:0] arid,
    input logic [        7:0] arlen,
    input logic [  UserW-1:0] aruser,
    input logic               rvalid,
    input logic               rready,
    input logic [    IdW-1:0] rid,
    input logic               rlast
);

  typedef struct {
    longint unsigned cycle;
    int unsigned     bytes;
  } issue_t;

  // --------------------------------------------------------------------------
  // Per stream ID
  // --------------------------------------------------------------------------
  longint unsigned read_issued     [int unsigned];
  longint unsigned write_issued    [int unsigned];
  longint unsigned read_data_bytes [int unsigned];
  longint unsigned write_strb_bytes[int unsigned];
  int unsigned     reads_open      [int unsigned];
  int unsigned     writes_open     [int unsigned];
  issue_t          issues          [int unsigned] [$];
  longint unsigned write_addresses [int unsigned] [$];
  longint unsigned write_beats     [int unsigned] [$];
  bit              watched         [int unsigned];

  // Owner of each tag while it is outstanding, and of each AW awaiting data
  int unsigned     read_owner      [2**IdW];
  int unsigned     write_owner     [2**IdW];
  int unsigned     w_owner         [$];

  // --------------------------------------------------------------------------
  // Priority classes and tag caps
  // --------------------------------------------------------------------------
  bit              high_prio       [int unsigned];
  bit              cap_on = 1'b0;
  int unsigned     cap_read = 0;
  int unsigned     cap_write = 0;
  int unsigned     lp_reads_open = 0;
  int unsigned     lp_writes_open = 0;
  int unsigned     hp_reads_open = 0;
  int unsigned     lp_reads_max = 0;
  int unsigned     lp_writes_max = 0;

  // Stream IDs with bursts open at the first rise of each interrupt line
  int unsigned     open_at_irq     [NumLines] [$];
  bit              irq_seen        [NumLines];

  function automatic int unsigned open_of(input int unsigned user);
    int unsigned total;
    total = 0;
    if (reads_open.exists(user)) total += reads_open[user];
    if (writes_open.exists(user)) total += writes_open[user];
    return total;
  endfunction

  function automatic int unsigned open_total();
    int unsigned total;
    total = 0;
    foreach (reads_open[user]) total += reads_open[user];
    foreach (writes_open[user]) total += writes_open[user];
    return total;
  endfunction

  function automatic void note_irq(input int unsigned line);
    if (irq_seen[line]) return;
    irq_seen[line] = 1'b1;
    foreach (reads_open[user]) begin
      if (open_of(user) > 0) open_at_irq[line].push_back(user);
    end
    foreach (writes_open[user]) begin
      if (open_of(user) > 0 && !(user inside {open_at_irq[line]})) open_at_irq[line].push_back(user);
    end
  endfunction

  function automatic longint unsigned issued_between(input int unsigned user,
                                                     input longint unsigned low,
                                                     input longint unsigned high);
    longint unsigned total;
    total = 0;
    if (!issues.exists(user)) return 0;
    foreach (issues[user][i]) begin
      if (issues[user][i].cycle >= low && issues[user][i].cycle < high) begin
        total += issues[user][i].bytes;
      end
    end
    return total;
  endfunction

  function automatic int unsigned writes_between(input int unsigned user,
                                                 input longint unsigned low,
                                                 input longint unsigned high);
    int unsigned total;
    total = 0;
    if (!write_addresses.exists(user)) return 0;
    foreach (write_addresses[user][i]) begin
      if (write_addresses[user][i] >= low && write_addresses[user][i] < high) total++;
    end
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // A block reset abandons every burst in flight, so the counts restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open.delete();
      writes_open.delete();
      w_owner.delete();
      lp_reads_open  = 0;
      lp_writes_open = 0;
      hp_reads_open  = 0;
    end else begin
      if (arvalid && arready) begin
        int unsigned user;
        user = int'(aruser);
        read_owner[arid] = user;
        if (!read_issued.exists(user)) read_issued[user] = 0;
        read_issued[user] += 64 * (int'(arlen) + 1);
        if (!reads_open.exists(user)) reads_open[user] = 0;
        reads_open[user]++;
        if (high_prio.exists(user)) hp_reads_open++;
        else lp_reads_open++;
        if (watched.exists(user)) issues[user].push_back('{cycle, 64 * (int'(arlen) + 1)});
      end
      if (rvalid && rready) begin
        int unsigned user;
        user = read_owner[rid];
        if (!read_data_bytes.exists(user)) read_data_bytes[user] = 0;
        read_data_bytes[user] += DataW / 8;
        if (rlast && reads_open.exists(user) && reads_open[user] > 0) begin
          reads_open[user]--;
          if (high_prio.exists(user)) hp_reads_open--;
          else lp_reads_open--;
        end
      end

      if (awvalid && awready) begin
        int unsigned user;
        user = int'(awuser);
        write_owner[awid] = user;
        w_owner.push_back(user);
        if (!write_issued.exists(user)) write_issued[user] = 0;
        write_issued[user] += 64 * (int'(awlen) + 1);
        if (!writes_open.exists(user)) writes_open[user] = 0;
        writes_open[user]++;
        if (!high_prio.exists(user)) lp_writes_open++;
        if (watched.exists(user)) begin
          issues[user].push_back('{cycle, 64 * (int'(awlen) + 1)});
          write_addresses[user].push_back(cycle);
        end
      end
      if (wvalid && wready && w_owner.size() > 0) begin
        if (!write_strb_bytes.exists(w_owner[0])) write_strb_bytes[w_owner[0]] = 0;
        write_strb_bytes[w_owner[0]] += $countones(wstrb);
        if (watched.exists(w_owner[0])) write_beats[w_owner[0]].push_back(cycle);
        if (wlast) void'(w_owner.pop_front());
      end
      if (bvalid && bready) begin
        int unsigned user;
        user = write_owner[bid];
        if (writes_open.exists(user) && writes_open[user] > 0) begin
          writes_open[user]--;
          if (!high_prio.exists(user)) lp_writes_open--;
        end
      end

      if (lp_reads_open > lp_reads_max) lp_reads_max = lp_reads_open;
      if (lp_writes_open > lp_writes_max) lp_writes_max = lp_writes_open;
      if (cap_on && lp_reads_open > cap_read) begin
        fail($sformatf("%0d low-priority reads outstanding, cap %0d", lp_reads_open, cap_read));
      end
      if (cap_on && lp_writes_open > cap_write) begin
        fail($sformatf("%0d low-priority writes outstanding, cap %0d", lp_writes_open, cap_write));
      end
    end
  end

endmodule
