// ============================================================================
// tb_quantizer.sv
// Quantizer and write-back unit testbench
// ============================================================================

module tb_quantizer;
  import scn_pkg::*;

  localparam int unsigned Lanes = VecLanes;
  localparam int unsigned PhaseCycleLimit = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------

  logic                                      vec_quant_row_valid;
  logic                                      vec_quant_row_ready;
  scn_acc_row_t                              vec_quant_row;
  logic          [SpadWordBits-1:0]          vec_quant_values;
  logic                                      arr_quant_save_valid;
  logic                                      arr_quant_save_ready;
  scn_acc_row_t                              arr_quant_save;
  logic          [WbWrLanes-1:0]             wb_spad_req_valid;
  scn_spad_req_t [WbWrLanes-1:0]             wb_spad_req;
  logic          [WbWrLanes-1:0]             spad_wb_req_ready;
  logic                                      quant_cmd_blk_done_valid;
  scn_blk_info_t                             quant_cmd_blk_done;
  logic                                      quant_stg_save_ack_valid;
  logic          [     CtxW-1:0]             quant_stg_save_ack_ctx;
  logic          [   NumCtx-1:0][EpochW-1:0] fault_all_epoch;
  logic          [   NumCtx-1:0]             quant_fault_busy;

  scn_quantizer u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .vec_quant_row_valid     (vec_quant_row_valid),
      .vec_quant_row_ready     (vec_quant_row_ready),
      .vec_quant_row           (vec_quant_row),
      .vec_quant_values        (vec_quant_values),
      .arr_quant_save_valid    (arr_quant_save_valid),
      .arr_quant_save_ready    (arr_quant_save_ready),
      .arr_quant_save          (arr_quant_save),
      .wb_spad_req_valid       (wb_spad_req_valid),
      .wb_spad_req             (wb_spad_req),
      .spad_wb_req_ready       (spad_wb_req_ready),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_cmd_blk_done      (quant_cmd_blk_done),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx  (quant_stg_save_ack_ctx),
      .fault_all_epoch         (fault_all_epoch),
      .quant_fault_busy        (quant_fault_busy)
  );

  // ----------------------------------------------------------------------------
  // Result
  // ----------------------------------------------------------------------------

  function automatic void fail(input string reason);
    $display("TEST quantizer FAIL: %s", reason);
    $fatal(1, reason);
  endfunction

  // ----------------------------------------------------------------------------
  // Phase data
  // ----------------------------------------------------------------------------

  scn_acc_row_t                     rows_q          [2]                         [$];
  logic         [ SpadWordBits-1:0] values_q        [$];
  logic         [ SpadWordBits-1:0] expect_mem      [logic [SpadWordAddrW-1:0]];
  int unsigned                      write_count     [logic [SpadWordAddrW-1:0]];
  logic         [  CtxW+JobIdW-1:0] done_q          [$];
  logic         [         CtxW-1:0] ack_q           [$];
  bit                               values_expected [logic [SpadWordAddrW-1:0]];
  logic         [SpadWordAddrW-1:0] abort_lo;
  logic         [SpadWordAddrW-1:0] abort_hi;
  int unsigned                      ready_percent;
  bit                               abort_phase;
  bit                               in_reset_window;
  int unsigned                      total_writes;
  int unsigned                      total_dones;
  int unsigned                      value_writes;

  // Epoch change of one context in mid-phase
  logic         [ SpadWordBits-1:0] optional_mem    [logic [SpadWordAddrW-1:0]];
  bit                               optional_seen   [logic [SpadWordAddrW-1:0]];
  logic         [  CtxW+JobIdW-1:0] optional_done_q [$];
  int unsigned                      optional_acks;
  bit                               change_phase;
  bit                               change_armed;
  bit                               change_pending;
  bit                               change_active;
  logic         [         CtxW-1:0] change_ctx;
  logic         [       EpochW-1:0] change_epoch;
  int unsigned                      change_after;
  int unsigned                      change_writes;
  int unsigned                      changes_met;
  int unsigned                      stall_cycles;

  // ----------------------------------------------------------------------------
  // Scratchpad lanes and monitors
  // ----------------------------------------------------------------------------

  // The epoch changes while a request of the context waits, and every lane
  // is then refused for two cycles, as under bank contention
  always @(negedge clk) begin
    if (rst_n && change_armed && change_writes >= change_after) begin
      for (int lane = 0; lane < WbWrLanes; lane++) begin
        if (change_armed && wb_spad_req_valid[lane] && wb_spad_req[lane].ctx == change_ctx) begin
          fault_all_epoch[change_ctx] = change_epoch;
          change_armed = 0;
          change_pending = 1;
          stall_cycles = 2;
          changes_met++;
        end
      end
    end
    for (int lane = 0; lane < WbWrLanes; lane++) begin
      spad_wb_req_ready[lane] <= (stall_cycles == 0) && ($urandom_range(99) < ready_percent);
    end
    if (stall_cycles > 0) stall_cycles--;
  end

  // The reset flops settle at the first edge in reset, so checking starts
  // one edge later
  bit reset_settled = 0;

  always @(posedge clk) begin
    reset_settled <= !rst_n;
    if (!rst_n && reset_settled) begin
      if (vec_quant_row_ready || arr_quant_save_ready || (|wb_spad_req_valid)
          || quant_cmd_blk_done_valid || quant_stg_save_ack_valid) begin
        fail("activity while in reset");
      end
    end else if (rst_n) begin
      for (int lane = 0; lane < WbWrLanes; lane++) begin
        if (wb_spad_req_valid[lane] && spad_wb_req_ready[lane]) begin
          automatic logic [SpadWordAddrW-1:0] addr = wb_spad_req[lane].word_addr;
          if (!wb_spad_req[lane].write) fail("write lane issued a read");
          total_writes++;
          if (change_armed && wb_spad_req[lane].ctx == change_ctx) change_writes++;
          if (abort_phase || in_reset_window) begin
            if (addr < abort_lo || addr >= abort_hi) begin
              fail($sformatf("aborted phase wrote word %h outside its region", addr));
            end
          end else if (optional_mem.exists(addr)) begin
            if (optional_seen.exists(addr)) begin
              fail($sformatf("word %h written twice", addr));
            end
            optional_seen[addr] = 1;
            if (wb_spad_req[lane].wdata !== optional_mem[addr]) begin
              fail($sformatf(
                   "word %h got %h expected %h", addr, wb_spad_req[lane].wdata, optional_mem[addr]));
            end
          end else if (!expect_mem.exists(addr)) begin
            fail($sformatf("unexpected write to word %h", addr));
          end else begin
            if (write_count.exists(addr)) begin
              fail($sformatf("word %h written twice", addr));
            end
            write_count[addr] = 1;
            if (values_expected.exists(addr)) value_writes++;
            if (wb_spad_req[lane].wdata !== expect_mem[addr]) begin
              fail($sformatf(
                   "word %h got %h expected %h", addr, wb_spad_req[lane].wdata, expect_mem[addr]));
            end
          end
        end
      end
      if (quant_cmd_blk_done_valid && change_phase && quant_cmd_blk_done.ctx == change_ctx) begin
        if (change_active) fail("block completed after its epoch changed");
        if (optional_done_q.size() == 0
            || {quant_cmd_blk_done.ctx, quant_cmd_blk_done.job_id} !== optional_done_q[0]) begin
          fail($sformatf(
               "block completion %h/%h out of order", quant_cmd_blk_done.ctx, quant_cmd_blk_done.job_id
               ));
        end
        void'(optional_done_q.pop_front());
        total_dones++;
      end else if (quant_cmd_blk_done_valid && !abort_phase && !in_reset_window) begin
        if (done_q.size() == 0) fail("unexpected block completion");
        if ({quant_cmd_blk_done.ctx, quant_cmd_blk_done.job_id} !== done_q[0]) begin
          fail($sformatf(
               "block completion %h/%h, expected %h",
               quant_cmd_blk_done.ctx,
               quant_cmd_blk_done.job_id,
               done_q[0]
               ));
        end
        void'(done_q.pop_front());
        total_dones++;
      end
      if (quant_stg_save_ack_valid && change_phase && quant_stg_save_ack_ctx == change_ctx) begin
        if (change_active) fail("save acknowledged after its epoch changed");
        if (optional_acks == 0) fail("unexpected save acknowledge");
        optional_acks--;
        total_dones++;
      end else if (quant_stg_save_ack_valid && !abort_phase && !in_reset_window) begin
        if (ack_q.size() == 0) fail("unexpected save acknowledge");
        if (quant_stg_save_ack_ctx !== ack_q[0]) fail("save acknowledge of the wrong context");
        void'(ack_q.pop_front());
        total_dones++;
      end
    end
  end

  // Lane requests hold until granted, also across an epoch change. Once the
  // change has been seen, no request of the context starts.
  logic          [WbWrLanes-1:0] last_valid;
  logic          [WbWrLanes-1:0] last_ready;
  scn_spad_req_t [WbWrLanes-1:0] last_req;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < WbWrLanes; lane++) begin
        if (last_valid[lane] && !last_ready[lane]
            && (!wb_spad_req_valid[lane] || wb_spad_req[lane] !== last_req[lane])) begin
          fail($sformatf("lane %0d dropped or changed a request before its grant", lane));
        end
        if (change_active && wb_spad_req_valid[lane] && wb_spad_req[lane].ctx == change_ctx
            && !(last_valid[lane] && !last_ready[lane])) begin
          fail($sformatf("lane %0d issued a stale row after its epoch changed", lane));
        end
      end
    end
    if (change_pending) begin
      change_pending = 0;
      change_active <= 1'b1;
    end
    last_valid <= rst_n ? wb_spad_req_valid : '0;
    last_ready <= spad_wb_req_ready;
    last_req   <= wb_spad_req;
  end

  // ----------------------------------------------------------------------------
  // Row drivers
  // ----------------------------------------------------------------------------

  // Handshakes are sampled at the rising edge and acted on at the falling
  // edge, so the drivers never race the design's flops.
  logic [1:0] row_fire;

  always @(posedge clk) begin
    row_fire <= {
      arr_quant_save_valid && arr_quant_save_ready, vec_quant_row_valid && vec_quant_row_ready
    };
  end

  task automatic drive_stream(input int stream);
    while (rows_q[stream].size() > 0) begin
      @(negedge clk);
      while ($urandom_range(9) < 2) @(negedge clk);
      if (stream == 0) begin
        vec_quant_row_valid = 1'b1;
        vec_quant_row       = rows_q[stream][0];
        vec_quant_values    = values_q[0];
      end else begin
        arr_quant_save_valid = 1'b1;
        arr_quant_save       = rows_q[stream][0];
      end
      do @(negedge clk); while (!row_fire[stream]);
      void'(rows_q[stream].pop_front());
      if (stream == 0) begin
        void'(values_q.pop_front());
        vec_quant_row_valid = 1'b0;
        vec_quant_values    = {$urandom, $urandom, $urandom, $urandom};
      end else begin
        arr_quant_save_valid = 1'b0;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string                           path;
    int                              file;
    string                           kind;
    int                              fields;
    int unsigned                     value        [49];
    int unsigned                     abort_cycles;
    int unsigned                     seed;
    int unsigned                     phases;
    int unsigned                     rows_total;
    int unsigned                     cycles;
    scn_acc_row_t                    row;
    logic         [SpadWordBits-1:0] data;
    logic         [SpadWordBits-1:0] row_values;

    vec_quant_row_valid  = 1'b0;
    vec_quant_values     = '0;
    arr_quant_save_valid = 1'b0;
    vec_quant_row        = '0;
    arr_quant_save       = '0;
    fault_all_epoch      = '0;
    ready_percent        = 100;
    abort_phase          = 0;
    in_reset_window      = 0;
    abort_lo             = '0;
    abort_cycles         = 0;
    abort_hi             = '0;
    phases               = 0;
    rows_total           = 0;
    total_writes         = 0;
    total_dones          = 0;
    value_writes         = 0;
    change_phase         = 0;
    change_armed         = 0;
    change_pending       = 0;
    change_active        = 0;
    change_ctx           = '0;
    change_epoch         = '0;
    change_after         = 0;
    change_writes        = 0;
    changes_met          = 0;
    stall_cycles         = 0;
    optional_acks        = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors file given");
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      fields = $fscanf(file, "%s", kind);
      if (fields != 1) fail("vector file ends without Q");
      if (kind == "Q") break;
      case (kind)
        "P": begin
          void'($fscanf(file, "%h %h %h", value[0], value[1], value[2]));
          abort_phase   = value[0] != 0;
          ready_percent = value[1];
          abort_cycles  = value[2];
          expect_mem.delete();
          write_count.delete();
          values_expected.delete();
          optional_mem.delete();
          optional_seen.delete();
          optional_done_q.delete();
          optional_acks  = 0;
          change_phase   = 0;
          change_armed   = 0;
          change_active <= 1'b0;
        end
        "C": begin
          void'($fscanf(file, "%h %h %h", value[0], value[1], value[2]));
          change_phase  = 1;
          change_armed  = 1;
          change_ctx    = CtxW'(value[0]);
          change_epoch  = EpochW'(value[1]);
          change_after  = value[2];
          change_writes = 0;
        end
        "O": begin
          void'($fscanf(file, "%h %h", value[0], data));
          optional_mem[SpadWordAddrW'(value[0])] = data;
        end
        "d": begin
          void'($fscanf(file, "%h %h", value[0], value[1]));
          optional_done_q.push_back({CtxW'(value[0]), JobIdW'(value[1])});
        end
        "s": begin
          void'($fscanf(file, "%h", value[0]));
          optional_acks++;
        end
        "E": begin
          void'($fscanf(file, "%h %h", value[0], value[1]));
          fault_all_epoch[value[0]] = EpochW'(value[1]);
        end
        "R": begin
          for (int index = 0; index < 17; index++) begin
            void'($fscanf(file, "%h", value[index]));
          end
          void'($fscanf(file, "%h", row_values));
          for (int index = 17; index < 17 + Lanes; index++) begin
            void'($fscanf(file, "%h", value[index]));
          end
          row                        = '0;
          row.info.ctx               = CtxW'(value[1]);
          row.info.epoch             = EpochW'(value[2]);
          row.info.high_prio         = value[3][0];
          row.info.save              = value[0] == 1;
          row.info.job_id            = JobIdW'(value[4]);
          row.info.last_block        = value[5][0];
          row.info.out_fmt           = scn_out_fmt_e'(value[6]);
          row.info.m_valid           = 6'(value[7]);
          row.info.n_valid           = 6'(value[8]);
          row.info.out_addr          = SpadAddrW'(value[9]);
          row.info.out_pitch16       = Pitch16W'(value[10]);
          row.info.out_scale_addr    = SpadAddrW'(value[11]);
          row.info.out_scale_pitch16 = Pitch16W'(value[12]);
          row.row                    = 5'(value[13]);
          row.last_row               = value[14][0];
          row.info.attn.op           = scn_epi_op_e'(value[15]);
          row.info.attn.scratch_addr = SpadAddrW'(value[16]);
          for (int lane = 0; lane < Lanes; lane++) row.data[lane] = value[17+lane];
          rows_q[value[0]].push_back(row);
          if (value[0] == 0) values_q.push_back(row_values);
          if (!row.info.save && row.info.attn.op == EPI_ATTN_S) begin
            values_expected[SpadWordAddrW'((value[16] + 32'h600) >> 4) + SpadWordAddrW'(value[13])] = 1;
          end
          rows_total++;
        end
        "W": begin
          void'($fscanf(file, "%h %h", value[0], data));
          expect_mem[SpadWordAddrW'(value[0])] = data;
        end
        "D": begin
          void'($fscanf(file, "%h %h", value[0], value[1]));
          done_q.push_back({CtxW'(value[0]), JobIdW'(value[1])});
        end
        "S": begin
          void'($fscanf(file, "%h", value[0]));
          ack_q.push_back(CtxW'(value[0]));
        end
        "X": begin
          void'($fscanf(file, "%h %h", value[0], value[1]));
          abort_lo = SpadWordAddrW'(value[0]);
          abort_hi = SpadWordAddrW'(value[1]);
        end
        "Z": begin
          phases++;
          if (abort_phase) begin
            // Reset in mid-traffic, then offer a row in the first cycle after it
            fork
              drive_stream(0);
              drive_stream(1);
              begin
                repeat (abort_cycles) @(posedge clk);
              end
            join_any
            disable fork;
            in_reset_window = 1;
            @(negedge clk);
            rst_n = 1'b0;
            vec_quant_row_valid = 1'b0;
            arr_quant_save_valid = 1'b0;
            rows_q[0].delete();
            rows_q[1].delete();
            values_q.delete();
            repeat (3) @(posedge clk);
            if (quant_fault_busy != '0) fail("busy held through reset");
            @(negedge clk);
            rst_n = 1'b1;
            in_reset_window = 0;
            abort_phase = 0;
          end else begin
            cycles = 0;
            fork
              drive_stream(0);
              drive_stream(1);
              begin
                while (rows_q[0].size() + rows_q[1].size() > 0 || done_q.size() > 0
                       || ack_q.size() > 0 || quant_fault_busy != '0
                       || write_count.num() != expect_mem.num()) begin
                  @(posedge clk);
                  cycles++;
                  if (cycles > PhaseCycleLimit) begin
                    fail($sformatf(
                         "phase %0d stuck: %0d writes of %0d, %0d completions left",
                         phases,
                         write_count.num(),
                         expect_mem.num(),
                         done_q.size() + ack_q.size()
                         ));
                  end
                end
              end
            join
            repeat (20) @(posedge clk);
            if (write_count.num() != expect_mem.num()) fail("writes missing at phase end");
            if (change_armed) fail($sformatf("phase %0d ended before its epoch change", phases));
          end
        end
        default: fail($sformatf("bad line kind %s", kind));
      endcase
    end
    if (phases < 8 || total_writes == 0 || total_dones == 0 || value_writes == 0) begin
      fail("too little traffic ran");
    end
    if (changes_met < 3) fail("an epoch change never met a waiting request");
    $display("quantizer: %0d phases, %0d rows, %0d writes (%0d row values), %0d completions", phases,
             rows_total, total_writes, value_writes, total_dones);
    $display("quantizer: %0d epoch changes met a waiting request", changes_met);
    $display("TEST quantizer PASS");
    $finish;
  end

endmodule
