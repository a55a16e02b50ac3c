// ============================================================================
// tb_tile_pkg.sv
// Array timeline from tile commits and the model's tiles
// ============================================================================

package tb_tile_pkg;
  import tb_top_pkg::*;

  localparam int unsigned NumCtx = 8;

  // --------------------------------------------------------------------------
  // Model tiles, one list per context in issue order
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned job;
    int unsigned cycles;
    bit          final_k;
    bit          last_of_job;
    int unsigned opcode;
    int unsigned pairing;
    int unsigned out_fmt;
    int unsigned notes;
  } tile_t;

  typedef struct {
    longint unsigned start;
    int unsigned     ctx;
    int unsigned     cycles;
  } tile_run_t;

  tile_t           tiles            [NumCtx] [$];
  int unsigned     tile_cursor      [NumCtx];
  bit              tile_unchecked   [NumCtx];

  // --------------------------------------------------------------------------
  // Observed commits
  // --------------------------------------------------------------------------
  longint unsigned now_cycle = 0;
  tile_run_t       runs             [$];
  int unsigned     commits          [NumCtx];
  int unsigned     cancels          [NumCtx];
  int unsigned     saves            [NumCtx];
  int unsigned     restores         [NumCtx];
  longint unsigned first_commit     [NumCtx];
  longint unsigned last_commit      [NumCtx];
  longint unsigned model_cycles     [NumCtx];
  bit              open_block       [NumCtx];
  bit              switched_out     [NumCtx];
  int              last_ctx = -1;
  longint unsigned reset_done_cycle [NumCtx];
  longint unsigned commit_cycles    [NumCtx] [$];
  int unsigned     commit_tiles     [NumCtx] [$];
  longint unsigned restore_gaps     [NumCtx] [$];
  int unsigned     restore_after    [NumCtx] [$];
  longint unsigned restore_waited   [NumCtx] [$];
  longint unsigned restore_late     [NumCtx] [$];
  longint unsigned restore_fetched  [NumCtx] [$];
  longint unsigned restore_held     [NumCtx] [$];
  bit              restore_unacked  [NumCtx] [$];
  longint unsigned grant_cycle      [NumCtx];
  longint unsigned restore_waits = 0;
  longint unsigned waits_at_commit = 0;
  longint unsigned fetch_waits = 0;
  longint unsigned fetch_at_commit = 0;

  // --------------------------------------------------------------------------
  // Restore path at the stager
  // --------------------------------------------------------------------------
  longint unsigned stager_entry     [NumCtx];
  longint unsigned save_ack_cycle   [NumCtx];
  bit              save_acked       [NumCtx];
  longint unsigned first_restore_read = 0;
  longint unsigned first_restore_row  = 0;

  // --------------------------------------------------------------------------
  // Scheduler boundary, sampled every cycle
  // --------------------------------------------------------------------------
  // One trace entry per cycle: [7:0] tile ready, [8] owner valid, [11:9]
  // owner, [12] pending tile, [13] slot free, [14] grant, [15] tile taken
  shortint unsigned sched_trace      [$];
  longint unsigned  sched_base = 0;
  longint unsigned  owner_cycles     [NumCtx];
  longint unsigned  ready_cycles     [NumCtx];
  longint unsigned  stall_by_owner   [NumCtx];
  longint unsigned  stall_unserved   [NumCtx];
  longint unsigned  busy_pulses      [NumCtx];
  longint unsigned  stall_pulses     [NumCtx];
  longint unsigned  read_reported    [NumCtx];
  longint unsigned  unassigned_at    [NumCtx] [$];
  longint unsigned  write_reported   [NumCtx];

  // --------------------------------------------------------------------------
  // Events for the cover points
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned number;
    int unsigned     ctx;
    tile_t           tile;
    bit              checked;
    bit              restore;
    int              saved_ctx;
    tile_t           saved_tile;
    bit              resumed_after_job_end;
  } commit_event_t;

  commit_event_t   last_event;
  longint unsigned commit_sequence = 0;
  longint unsigned cancel_sequence = 0;
  int unsigned     cancel_ctx_last;
  bit              cancel_of_restore;
  tile_t           last_tile        [NumCtx];
  bit              last_tile_known  [NumCtx];
  bit              last_restore     [NumCtx];
  bit              out_at_job_end   [NumCtx];
  longint unsigned save_cycle       [NumCtx];
  longint unsigned restore_cycle    [NumCtx];

  function automatic void clear_all();
    runs.delete();
    sched_trace.delete();
    sched_base = 0;
    last_ctx = -1;
    first_restore_read = 0;
    first_restore_row = 0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      commit_cycles[ctx].delete();
      commit_tiles[ctx].delete();
      restore_gaps[ctx].delete();
      restore_after[ctx].delete();
      restore_waited[ctx].delete();
      restore_late[ctx].delete();
      restore_fetched[ctx].delete();
      restore_held[ctx].delete();
      restore_unacked[ctx].delete();
      stager_entry[ctx] = 0;
      save_ack_cycle[ctx] = 0;
      save_acked[ctx] = 1'b0;
      grant_cycle[ctx]  = 0;
      tile_cursor[ctx]  = 0;
      commits[ctx]      = 0;
      cancels[ctx]      = 0;
      saves[ctx]        = 0;
      restores[ctx]     = 0;
      first_commit[ctx] = 0;
      last_commit[ctx]  = 0;
      model_cycles[ctx] = 0;
      open_block[ctx]   = 1'b0;
      switched_out[ctx] = 1'b0;
      last_tile_known[ctx] = 1'b0;
      last_restore[ctx] = 1'b0;
      out_at_job_end[ctx] = 1'b0;
      save_cycle[ctx]   = 0;
      restore_cycle[ctx] = 0;
      owner_cycles[ctx] = 0;
      ready_cycles[ctx] = 0;
      stall_by_owner[ctx] = 0;
      stall_unserved[ctx] = 0;
      busy_pulses[ctx] = 0;
      stall_pulses[ctx] = 0;
      read_reported[ctx] = 0;
      unassigned_at[ctx].delete();
      write_reported[ctx] = 0;
    end
  endfunction

  // Moves the cursor of a context to the first tile of a job, after a
  // context reset dropped the job in flight
  function automatic void skip_to_job(input int unsigned ctx, input int unsigned job);
    int unsigned index;
    index = 0;
    while (index < tiles[ctx].size() && tiles[ctx][index].job < job) index++;
    tile_cursor[ctx] = index;
    tile_unchecked[ctx] = 1'b0;
    open_block[ctx]  = 1'b0;
    switched_out[ctx] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Probe callbacks
  // --------------------------------------------------------------------------
  // Signed distance for the restore trace, -1 for an event not seen
  function automatic longint since(input longint unsigned at, input longint unsigned from);
    return at == 0 ? -1 : longint'(at) - longint'(from);
  endfunction

  function automatic void tile_commit(input int unsigned ctx);
    int unsigned cycles;
    cycles = 0;
    // Only a faulted context is left unchecked (TILE_FREE), because the
    // number of its tiles that commit before the fault stops it is free
    if (!tile_unchecked[ctx]) begin
      if (tile_cursor[ctx] >= tiles[ctx].size()) begin
        fail($sformatf("context %0d committed tile %0d, the model has %0d", ctx, tile_cursor[ctx],
                       tiles[ctx].size()));
      end
      cycles = tiles[ctx][tile_cursor[ctx]].cycles;
    end

    last_event.saved_ctx = -1;
    last_event.resumed_after_job_end = 1'b0;

    // A context leaving the array in mid-block must save its accumulators
    if (last_ctx >= 0 && last_ctx != int'(ctx) && open_block[last_ctx]) begin
      saves[last_ctx]++;
      switched_out[last_ctx] = 1'b1;
      save_cycle[last_ctx] = now_cycle;
      save_acked[last_ctx] = 1'b0;
      last_event.saved_ctx = last_ctx;
      last_event.saved_tile = last_tile[last_ctx];
    end
    if (last_ctx >= 0 && last_ctx != int'(ctx) && !open_block[last_ctx] &&
        last_tile_known[last_ctx] && last_tile[last_ctx].last_of_job) begin
      out_at_job_end[last_ctx] = 1'b1;
    end
    last_restore[ctx] = switched_out[ctx] && open_block[ctx];
    if (last_restore[ctx]) begin
      restores[ctx]++;
      restore_cycle[ctx] = now_cycle;
    end
    // Switch cost of a restore, from the end of the outgoing tile to this
    // commit. The grant of this tile is due in the cycle after the outgoing
    // commit, and each cycle past that is counted as a late grant. The save
    // wait runs from the tile's latest entry into the stager to the cycle
    // after the acknowledge of the context's own save, the first in which
    // its restore may start.
    if (switched_out[ctx] && open_block[ctx]) begin
      longint unsigned outgoing_start;
      longint unsigned outgoing_end;
      bit              measured;
      outgoing_start = runs.size() == 0 ? now_cycle : runs[$].start;
      outgoing_end = runs.size() == 0 ? now_cycle : runs[$].start + runs[$].cycles;
      measured = save_acked[ctx] && stager_entry[ctx] >= save_cycle[ctx];
      restore_unacked[ctx].push_back(!measured);
      restore_held[ctx].push_back(measured && save_ack_cycle[ctx] >= stager_entry[ctx] ?
                                  save_ack_cycle[ctx] + 1 - stager_entry[ctx] : 0);
      $display("RESTORE context %0d commit at cycle %0d, from the outgoing commit: grant %0d, stager entry %0d, save acknowledge %0d, first restore read %0d, first restore row %0d, commit %0d",
               ctx, now_cycle, since(grant_cycle[ctx], outgoing_start),
               since(stager_entry[ctx], outgoing_start), since(save_ack_cycle[ctx], outgoing_start),
               since(first_restore_read, outgoing_start), since(first_restore_row, outgoing_start),
               since(now_cycle, outgoing_start));
      restore_gaps[ctx].push_back(now_cycle > outgoing_end ? now_cycle - outgoing_end : 0);
      restore_after[ctx].push_back(runs.size() == 0 ? 0 : runs[$].cycles);
      restore_waited[ctx].push_back(restore_waits - waits_at_commit);
      restore_fetched[ctx].push_back(fetch_waits - fetch_at_commit);
      restore_late[ctx].push_back(grant_cycle[ctx] > outgoing_start + 1 ?
                                  grant_cycle[ctx] - outgoing_start - 1 : 0);
    end
    waits_at_commit = restore_waits;
    fetch_at_commit = fetch_waits;
    switched_out[ctx] = 1'b0;
    last_event.resumed_after_job_end = out_at_job_end[ctx];
    out_at_job_end[ctx] = 1'b0;

    if (commits[ctx] == 0) first_commit[ctx] = now_cycle;
    last_commit[ctx] = now_cycle;
    commits[ctx]++;
    model_cycles[ctx] += cycles;
    runs.push_back('{start: now_cycle, ctx: ctx, cycles: cycles});
    commit_cycles[ctx].push_back(now_cycle);
    commit_tiles[ctx].push_back(tile_cursor[ctx]);
    last_event.checked = !tile_unchecked[ctx];
    last_tile_known[ctx] = !tile_unchecked[ctx];
    if (!tile_unchecked[ctx]) begin
      last_event.tile = tiles[ctx][tile_cursor[ctx]];
      last_tile[ctx] = tiles[ctx][tile_cursor[ctx]];
      open_block[ctx] = !tiles[ctx][tile_cursor[ctx]].final_k;
      tile_cursor[ctx]++;
    end
    last_ctx = int'(ctx);
    last_event.ctx = ctx;
    last_event.restore = last_restore[ctx];
    commit_sequence++;
    last_event.number = commit_sequence;
  endfunction

  function automatic void tile_cancel(input int unsigned ctx);
    cancels[ctx]++;
    cancel_ctx_last = ctx;
    cancel_of_restore = last_restore[ctx];
    cancel_sequence++;
  endfunction

  function automatic void tile_grant(input int unsigned ctx);
    grant_cycle[ctx] = now_cycle;
  endfunction

  function automatic void stager_take(input int unsigned ctx);
    stager_entry[ctx]  = now_cycle;
    first_restore_read = 0;
    first_restore_row  = 0;
  endfunction

  function automatic void save_acknowledge(input int unsigned ctx);
    save_ack_cycle[ctx] = now_cycle;
    save_acked[ctx]     = 1'b1;
  endfunction

  function automatic void restore_read();
    if (first_restore_read == 0) first_restore_read = now_cycle;
  endfunction

  function automatic void restore_row();
    if (first_restore_row == 0) first_restore_row = now_cycle;
  endfunction

  function automatic void reset_done(input int unsigned ctx);
    reset_done_cycle[ctx] = now_cycle;
  endfunction

  function automatic void sched_sample(input logic [7:0] ready, input bit owner_valid,
                                       input int unsigned owner, input bit pending,
                                       input bit slot_free, input bit grant, input bit taken,
                                       input logic [7:0] busy_inc, input logic [7:0] stall_inc);
    if (sched_trace.size() == 0) sched_base = now_cycle;
    sched_trace.push_back(
        shortint'({taken, grant, slot_free, pending, 3'(owner), owner_valid, ready}));
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      bit served;
      served = owner_valid && owner == ctx;
      if (served) owner_cycles[ctx]++;
      if (ready[ctx] === 1'b1) begin
        ready_cycles[ctx]++;
        if (owner_valid && !served) stall_by_owner[ctx]++;
        if (!served) stall_unserved[ctx]++;
        if (!owner_valid && unassigned_at[ctx].size() < 16) unassigned_at[ctx].push_back(now_cycle);
      end
      if (busy_inc[ctx] === 1'b1) busy_pulses[ctx]++;
      if (stall_inc[ctx] === 1'b1) stall_pulses[ctx]++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  // Array cycles of a context's tiles that fall into [low, high)
  function automatic longint unsigned cycles_in(input int unsigned ctx, input longint unsigned low,
                                                input longint unsigned high);
    longint unsigned total;
    total = 0;
    foreach (runs[i]) begin
      longint unsigned first;
      longint unsigned last;
      longint unsigned stop;
      if (runs[i].ctx != ctx) continue;
      stop  = runs[i].start + runs[i].cycles;
      // A tile ends no later than the next commit
      if (i + 1 < runs.size() && runs[i+1].start < stop) stop = runs[i+1].start;
      first = runs[i].start > low ? runs[i].start : low;
      last  = stop < high ? stop : high;
      if (last > first) total += last - first;
    end
    return total;
  endfunction

  // Commit cycle of a tile of the model's list, or 0 while it has not committed
  function automatic longint unsigned tile_commit_cycle(input int unsigned ctx,
                                                        input int unsigned index);
    for (int i = commit_tiles[ctx].size() - 1; i >= 0; i--) begin
      if (commit_tiles[ctx][i] == index) return commit_cycles[ctx][i];
    end
    return 0;
  endfunction

  function automatic longint unsigned first_commit_after(input int unsigned ctx,
                                                         input longint unsigned from);
    foreach (commit_cycles[ctx][i]) if (commit_cycles[ctx][i] >= from) return commit_cycles[ctx][i];
    return 0;
  endfunction

  // Cycles of [low, high) in which no tile streams on the tile timeline
  // while some context has a tile ready at the scheduler (idle_ready), or
  // has one ready or pending in the stager (idle_waiting), with the first
  // cycle of each
  function automatic void idle_in(input longint unsigned low, input longint unsigned high,
                                  output longint unsigned idle_ready,
                                  output longint unsigned idle_waiting,
                                  output longint unsigned first_ready,
                                  output longint unsigned first_waiting);
    bit streaming[];
    idle_ready    = 0;
    idle_waiting  = 0;
    first_ready   = 0;
    first_waiting = 0;
    if (high <= low) return;
    streaming = new[high - low];
    foreach (runs[i]) begin
      longint unsigned stop;
      stop = runs[i].start + runs[i].cycles;
      if (i + 1 < runs.size() && runs[i+1].start < stop) stop = runs[i+1].start;
      for (longint unsigned at = runs[i].start; at < stop; at++) begin
        if (at >= low && at < high) streaming[at-low] = 1'b1;
      end
    end
    for (longint unsigned at = low; at < high; at++) begin
      shortint unsigned entry;
      if (at < sched_base || at - sched_base >= sched_trace.size()) continue;
      if (streaming[at-low]) continue;
      entry = sched_trace[at-sched_base];
      if (entry[7:0] != 0) begin
        if (idle_ready == 0) first_ready = at;
        idle_ready++;
      end
      if (entry[7:0] != 0 || entry[12]) begin
        if (idle_waiting == 0) first_waiting = at;
        idle_waiting++;
      end
    end
  endfunction

  // Idle scheduler cycles while a context is ready (interface specification,
  // section 6.11): the slot is free, nothing is pending and no granted tile
  // is on its way to the slot. Each run of them ends at the next grant, and
  // its length is counted from its first cycle to the grant's cycle.
  function automatic void idle_grants(input longint unsigned low, input longint unsigned high,
                                      output longint unsigned worst,
                                      output longint unsigned worst_at,
                                      output int unsigned episodes,
                                      output longint unsigned total);
    bit on_way;
    bit open;
    longint unsigned start;
    worst    = 0;
    worst_at = 0;
    episodes = 0;
    total    = 0;
    on_way   = 1'b0;
    open     = 1'b0;
    start    = 0;
    for (longint unsigned at = sched_base; at < sched_base + sched_trace.size() && at < high;
         at++) begin
      shortint unsigned entry;
      bit idle;
      entry = sched_trace[at-sched_base];
      if (entry[15] || entry[12] || !entry[13]) on_way = 1'b0;
      idle = entry[13] && !entry[12] && !on_way;
      if (!open && idle && entry[7:0] != 0 && at >= low) begin
        open  = 1'b1;
        start = at;
      end
      if (open && entry[14]) begin
        open = 1'b0;
        episodes++;
        total += at - start;
        if (at - start > worst) begin
          worst    = at - start;
          worst_at = start;
        end
      end else if (open && !(idle && entry[7:0] != 0)) begin
        open = 1'b0;
      end
      if (entry[14]) on_way = 1'b1;
    end
  endfunction

  // Waits of a context from each cycle in which its tile ready rises to its
  // next commit, in array cycles of the other contexts' tiles in between
  function automatic void ready_waits(input int unsigned ctx, input longint unsigned low,
                                      input longint unsigned high, output longint unsigned worst,
                                      output longint unsigned worst_at,
                                      output int unsigned episodes);
    bit was_ready;
    worst    = 0;
    worst_at = 0;
    episodes = 0;
    was_ready   = 1'b0;
    for (longint unsigned at = sched_base; at < sched_base + sched_trace.size() && at < high;
         at++) begin
      bit now_ready;
      now_ready = sched_trace[at-sched_base][ctx];
      if (now_ready && !was_ready && at >= low) begin
        longint unsigned commit;
        longint unsigned waited;
        commit = first_commit_after(ctx, at);
        if (commit != 0) begin
          waited = 0;
          for (int other = 0; other < NumCtx; other++) begin
            if (other != ctx) waited += cycles_in(other, at, commit);
          end
          episodes++;
          if (waited > worst) begin
            worst    = waited;
            worst_at = at;
          end
        end
      end
      was_ready = now_ready;
    end
  endfunction

  // Turns of a context between the marks, each a run of its commits with no
  // commit of another context in between, and the model's array cycles of
  // its tiles. Runs above the limit are counted, with the largest run.
  function automatic void turn_charges(input int unsigned ctx, input longint unsigned low,
                                       input longint unsigned high,
                                       input longint unsigned limit,
                                       output int unsigned turns, output int unsigned above,
                                       output longint unsigned worst,
                                       output longint unsigned worst_at);
    longint unsigned charged;
    longint unsigned first;
    bit open;
    turns    = 0;
    above    = 0;
    worst    = 0;
    worst_at = 0;
    charged  = 0;
    first    = 0;
    open     = 1'b0;
    for (int i = 0; i <= runs.size(); i++) begin
      bit mine;
      mine = i < runs.size() && runs[i].start >= low && runs[i].start < high && runs[i].ctx == ctx;
      if (mine && !open) begin
        open    = 1'b1;
        charged = 0;
        first   = runs[i].start;
      end
      if (mine) charged += runs[i].cycles;
      if (!mine && open) begin
        open = 1'b0;
        turns++;
        if (charged > limit) above++;
        if (charged > worst) begin
          worst    = charged;
          worst_at = first;
        end
      end
    end
  endfunction

  function automatic bit all_tiles_done(input int unsigned ctx);
    return tile_unchecked[ctx] || tile_cursor[ctx] == tiles[ctx].size();
  endfunction

endpackage
