// ============================================================================
// tb_vector_dwconv.sv
// Depthwise convolution tiles through the vector unit
// ============================================================================

module tb_vector_dwconv
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter string       TestName = "vector_dwconv"
);

  localparam int unsigned Columns = ArrayCols;
  localparam int unsigned Rows = ArrayRows;
  localparam int unsigned GroupRows = 8;
  localparam int unsigned PhaseCycleLimit = 200000;
  // Cycles from a tile's handshake to its first row at the quantizer, with
  // every lane and the output always ready, beyond its read slots
  localparam int unsigned LatencyAllowance = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------

  logic                                             cmd_vec_job_valid;
  logic                                             cmd_vec_job_ready;
  scn_vec_cmd_t                                     cmd_vec_job;
  logic                                             arr_vec_row_valid;
  logic                                             arr_vec_row_ready;
  scn_acc_row_t                                     arr_vec_row;
  logic                                             vec_quant_row_valid;
  logic                                             vec_quant_row_ready;
  scn_acc_row_t                                     vec_quant_row;
  logic          [VecRdLanes-1:0]                   vec_spad_req_valid;
  scn_spad_req_t [VecRdLanes-1:0]                   vec_spad_req;
  logic          [VecRdLanes-1:0]                   spad_vec_req_ready;
  logic          [VecRdLanes-1:0]                   spad_vec_rdata_valid;
  logic          [VecRdLanes-1:0][SpadWordBits-1:0] spad_vec_rdata;
  logic          [    NumCtx-1:0][      EpochW-1:0] fault_all_epoch;
  logic          [    NumCtx-1:0]                   vec_fault_busy;

  scn_vector #(
      .LANES(LANES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arr_vec_row_valid   (arr_vec_row_valid),
      .arr_vec_row_ready   (arr_vec_row_ready),
      .arr_vec_row         (arr_vec_row),
      .cmd_vec_job_valid   (cmd_vec_job_valid),
      .cmd_vec_job_ready   (cmd_vec_job_ready),
      .cmd_vec_job         (cmd_vec_job),
      .vec_quant_row_valid (vec_quant_row_valid),
      .vec_quant_row_ready (vec_quant_row_ready),
      .vec_quant_row       (vec_quant_row),
      .vec_spad_req_valid  (vec_spad_req_valid),
      .vec_spad_req        (vec_spad_req),
      .spad_vec_req_ready  (spad_vec_req_ready),
      .spad_vec_rdata_valid(spad_vec_rdata_valid),
      .spad_vec_rdata      (spad_vec_rdata),
      .fault_all_epoch     (fault_all_epoch),
      .vec_fault_busy      (vec_fault_busy)
  );

  function automatic void fail(input string reason);
    $display("TEST %s FAIL: %s", TestName, reason);
    $fatal(1, reason);
  endfunction

  // ----------------------------------------------------------------------------
  // Scratchpad model
  // ----------------------------------------------------------------------------

  logic [SpadWordBits-1:0] mem[logic [SpadWordAddrW-1:0]];
  int unsigned ready_percent;
  int unsigned out_ready_percent;
  logic [VecRdLanes-1:0] return_valid[SpadRdLatency];
  logic [SpadWordBits-1:0] return_data[SpadRdLatency][VecRdLanes];
  int unsigned reads;

  always @(negedge clk) begin
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      spad_vec_req_ready[lane] <= ($urandom_range(99) < ready_percent);
    end
    vec_quant_row_ready <= ($urandom_range(99) < out_ready_percent);
  end

  // A read of a word that the test never wrote fails, so a padded position
  // or a lane past the tensor that is read shows up here
  always @(posedge clk) begin
    for (int stage = SpadRdLatency - 1; stage > 0; stage--) begin
      return_valid[stage] <= return_valid[stage-1];
      return_data[stage]  <= return_data[stage-1];
    end
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      return_valid[0][lane] <= rst_n && vec_spad_req_valid[lane] && spad_vec_req_ready[lane];
      if (rst_n && vec_spad_req_valid[lane] && spad_vec_req_ready[lane]) begin
        reads++;
        if (vec_spad_req[lane].write) fail("vector lane issued a write");
        if (!mem.exists(vec_spad_req[lane].word_addr)) begin
          fail($sformatf("lane %0d read unset word %h", lane, vec_spad_req[lane].word_addr));
        end
        return_data[0][lane] <= mem[vec_spad_req[lane].word_addr];
      end
    end
  end

  always_comb begin
    spad_vec_rdata_valid = return_valid[SpadRdLatency-1];
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      spad_vec_rdata[lane] = return_data[SpadRdLatency-1][lane];
    end
  end

  // ----------------------------------------------------------------------------
  // Expected rows and monitor
  // ----------------------------------------------------------------------------

  typedef struct {
    logic [JobIdW-1:0]             job_id;
    logic [4:0]                    row;
    int unsigned                   lanes_valid;
    bit                            row_valid;
    logic [Columns-1:0][Fp32W-1:0] data;
  } expect_t;

  expect_t     expect_q          [$];
  int unsigned tile_limit_q      [$];
  int unsigned tile_start_q      [$];
  int unsigned cycle_count = 0;
  int unsigned rows_checked = 0;
  int unsigned lanes_checked = 0;
  int unsigned tiles_timed = 0;
  int unsigned nan_lanes = 0;

  always @(posedge clk) cycle_count++;

  always @(posedge clk) begin
    if (rst_n && vec_quant_row_valid && vec_quant_row_ready) begin
      if (expect_q.size() == 0) fail("unexpected output row");
      if (vec_quant_row.info.job_id !== expect_q[0].job_id || vec_quant_row.row !== expect_q[0].row
          || vec_quant_row.last_row !== (expect_q[0].row == 5'(Rows - 1))) begin
        fail($sformatf(
             "row of tile %h row %0d came as tile %h row %0d",
             expect_q[0].job_id,
             expect_q[0].row,
             vec_quant_row.info.job_id,
             vec_quant_row.row
             ));
      end
      if (expect_q[0].row_valid) begin
        for (int lane = 0; lane < int'(expect_q[0].lanes_valid); lane++) begin
          if (vec_quant_row.data[lane] !== expect_q[0].data[lane]) begin
            fail($sformatf(
                 "tile %h row %0d lane %0d got %h expected %h",
                 expect_q[0].job_id,
                 expect_q[0].row,
                 lane,
                 vec_quant_row.data[lane],
                 expect_q[0].data[lane]
                 ));
          end
          if (expect_q[0].data[lane] == 32'h7FC0_0000) nan_lanes++;
          lanes_checked++;
        end
      end
      // With every lane ready, a tile's rows leave within its read slots and
      // a fixed latency
      if (vec_quant_row.last_row) begin
        if (tile_limit_q[0] != 0 && cycle_count - tile_start_q[0] > tile_limit_q[0]) begin
          fail($sformatf(
               "tile %h took %0d cycles, limit %0d",
               expect_q[0].job_id,
               cycle_count - tile_start_q[0],
               tile_limit_q[0]
               ));
        end
        if (tile_limit_q[0] != 0) tiles_timed++;
        void'(tile_limit_q.pop_front());
        void'(tile_start_q.pop_front());
      end
      void'(expect_q.pop_front());
      rows_checked++;
    end
  end

  // Output rows hold until taken
  logic         last_out_valid;
  logic         last_out_ready;
  scn_acc_row_t last_out_row;

  always @(posedge clk) begin
    if (rst_n && last_out_valid && !last_out_ready
        && (!vec_quant_row_valid || vec_quant_row !== last_out_row)) begin
      fail("output row dropped or changed before it was taken");
    end
    last_out_valid <= rst_n && vec_quant_row_valid;
    last_out_ready <= vec_quant_row_ready;
    last_out_row   <= vec_quant_row;
  end

  // ----------------------------------------------------------------------------
  // Driver
  // ----------------------------------------------------------------------------

  scn_vec_cmd_t job_q                 [$];
  int unsigned  job_limit_q           [$];
  logic         job_fire;
  bit           abort_phase;
  int unsigned  resets_in_traffic = 0;
  int unsigned  rows_dropped = 0;

  always @(posedge clk) job_fire <= cmd_vec_job_valid && cmd_vec_job_ready;

  task automatic drive_jobs();
    while (job_q.size() > 0 && !abort_phase) begin
      @(negedge clk);
      if (ready_percent != 100) begin
        while ($urandom_range(9) < 3) @(negedge clk);
      end
      if (abort_phase) break;
      cmd_vec_job_valid = 1'b1;
      cmd_vec_job       = job_q[0];
      do @(negedge clk); while (!job_fire && !abort_phase);
      if (abort_phase) break;
      tile_start_q.push_back(cycle_count);
      tile_limit_q.push_back(job_limit_q.pop_front());
      void'(job_q.pop_front());
      cmd_vec_job_valid = 1'b0;
    end
  endtask

  // Reset away from the clock edge with tiles in flight. A tile is offered
  // through the reset and must not be taken, and the next phase offers its
  // first tile as soon as the reset ends.
  task automatic reset_mid_traffic(input int unsigned after);
    repeat (after) @(posedge clk);
    @(negedge clk);
    #0.3;
    if (expect_q.size() > 0) resets_in_traffic++;
    abort_phase       = 1'b1;
    rst_n             = 1'b0;
    cmd_vec_job_valid = 1'b1;
    rows_dropped += expect_q.size();
    job_q.delete();
    job_limit_q.delete();
    expect_q.delete();
    tile_limit_q.delete();
    tile_start_q.delete();
    repeat (3) begin
      @(posedge clk);
      #0.1;
      if (cmd_vec_job_ready || vec_quant_row_valid || vec_spad_req_valid != '0) begin
        fail("vector unit active in reset");
      end
    end
    @(negedge clk);
    #0.3;
    rst_n             = 1'b1;
    cmd_vec_job_valid = 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string                           path;
    int                              file;
    string                           kind;
    int unsigned                     value       [31];
    scn_vec_cmd_t                    job;
    int unsigned                     seed;
    int unsigned                     phases;
    int unsigned                     cycles;
    int unsigned                     tiles;
    int unsigned                     slots;
    int unsigned                     reset_after;
    logic         [SpadWordBits-1:0] data;
    expect_t                         expect_row;

    arr_vec_row_valid = 1'b0;
    arr_vec_row       = '0;
    cmd_vec_job_valid = 1'b0;
    cmd_vec_job       = '0;
    fault_all_epoch   = '0;
    ready_percent     = 100;
    out_ready_percent = 100;
    phases            = 0;
    tiles             = 0;
    reads             = 0;
    reset_after       = 0;
    abort_phase       = 1'b0;
    for (int stage = 0; stage < SpadRdLatency; stage++) return_valid[stage] = '0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors file given");
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));

    // The expected rows hold the columns past LANES as the reduced unit
    // leaves them, so the file must be made for this lane count
    if ($fscanf(file, "%s %h", kind, value[0]) != 2 || kind != "L" || value[0] != LANES) begin
      fail($sformatf("%s is not made for %0d lanes", path, LANES));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      if ($fscanf(file, "%s", kind) != 1) fail("vector file ends without Q");
      if (kind == "Q") break;
      case (kind)
        "P": begin
          void'($fscanf(file, "%h %h", ready_percent, out_ready_percent));
        end
        "X": begin
          void'($fscanf(file, "%h", reset_after));
        end
        "M": begin
          void'($fscanf(file, "%h %h", value[0], data));
          mem[SpadWordAddrW'(value[0])] = data;
        end
        "J": begin
          for (int index = 0; index < 31; index++) void'($fscanf(file, "%h", value[index]));
          job                    = '0;
          job.op                 = VOP_DWCONV;
          job.blk.ctx            = CtxW'(value[0]);
          job.in_fmt             = 4'(value[1]);
          job.in_addr            = SpadAddrW'(value[2]);
          job.in_pitch16         = Pitch16W'(value[3]);
          job.in_scale_addr      = SpadAddrW'(value[4]);
          job.in_scale_pitch16   = Pitch16W'(value[5]);
          job.cols_valid         = 6'(value[6]);
          job.blk.n_valid        = 6'(value[6]);
          job.blk.m_valid        = 6'(value[7]);
          job.scale_en           = value[8][0];
          job.param_a_addr       = SpadAddrW'(value[9]);
          job.param_b_addr       = SpadAddrW'(value[10]);
          job.blk.bias_en        = value[11][0];
          job.blk.relu           = value[12][0];
          job.blk.gelu           = value[13][0];
          job.blk.job_id         = JobIdW'(value[14]);
          job.geom.ih            = DimW'(value[15]);
          job.geom.iw            = DimW'(value[16]);
          job.geom.ow            = DimW'(value[17]);
          job.geom.kh            = 8'(value[18]);
          job.geom.kw            = 8'(value[19]);
          job.geom.stride_h      = 4'(value[20]);
          job.geom.stride_w      = 4'(value[21]);
          job.geom.dilation_h    = 4'(value[22]);
          job.geom.dilation_w    = 4'(value[23]);
          job.geom.pad_top       = 8'(value[24]);
          job.geom.pad_left      = 8'(value[25]);
          job.geom.row_pitch16   = Pitch16W'(value[3]);
          job.geom.pixel_pitch16 = Pitch16W'(value[26]);
          job.geom.oy_first      = DimW'(value[27]);
          job.geom.ox_first      = DimW'(value[28]);
          job.w_addr             = SpadAddrW'(value[29]);
          job.channel_pitch      = DimW'(value[30]);
          job.blk.out_fmt        = OUT_FP32;
          job.blk.out_addr       = SpadAddrW'($urandom);
          job.blk.out_pitch16    = Pitch16W'($urandom);
          job.blk.last_block     = 1'($urandom);
          job.blk.col_scale_en   = 1'($urandom);
          job_q.push_back(job);
          // One weight slot and eight pixel slots per kernel position of a
          // group of eight rows. GELU rows take eight cycles each.
          slots = (int'(job.blk.m_valid) + GroupRows - 1) / GroupRows * value[18] * value[19]
                * (GroupRows + 1);
          job_limit_q.push_back(
              (ready_percent == 100 && out_ready_percent == 100 && !value[13][0])
                                ? slots + LatencyAllowance : 0);
          tiles++;
        end
        "V": begin
          void'($fscanf(file, "%h %h %h", value[0], value[1], value[2]));
          expect_row.job_id      = job.blk.job_id;
          expect_row.row         = 5'(value[0]);
          expect_row.lanes_valid = value[1];
          expect_row.row_valid   = value[2][0];
          for (int lane = 0; lane < Columns; lane++) begin
            void'($fscanf(file, "%h", expect_row.data[lane]));
          end
          expect_q.push_back(expect_row);
        end
        "Z": begin
          phases++;
          cycles = 0;
          abort_phase = 1'b0;
          fork
            drive_jobs();
            if (reset_after != 0) reset_mid_traffic(reset_after);
            begin
              while (job_q.size() > 0 || expect_q.size() > 0) begin
                @(posedge clk);
                cycles++;
                if (cycles > PhaseCycleLimit) begin
                  fail($sformatf("phase %0d stuck with %0d rows left", phases, expect_q.size()));
                end
              end
            end
          join
          reset_after = 0;
          if (!abort_phase) begin
            repeat (10) @(posedge clk);
            if (vec_fault_busy != '0) fail("busy left set when idle");
          end
        end
        default: fail($sformatf("bad line kind %s", kind));
      endcase
    end
    if (rows_checked == 0 || lanes_checked == 0 || reads == 0 || tiles_timed == 0
        || resets_in_traffic == 0) begin
      fail("no traffic ran");
    end
    if (rows_checked + rows_dropped != tiles * Rows) begin
      fail($sformatf(
           "%0d rows checked and %0d dropped of %0d", rows_checked, rows_dropped, tiles * Rows));
    end
    $display(
        "%s: %0d phases, %0d tiles, %0d rows, %0d lanes (%0d NaN), %0d timed, %0d reads, %0d resets",
        TestName, phases, tiles, rows_checked, lanes_checked, nan_lanes, tiles_timed, reads,
        resets_in_traffic);
    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
