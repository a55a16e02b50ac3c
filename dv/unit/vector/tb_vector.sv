// ============================================================================
// tb_vector.sv
// Vector epilogue unit testbench
// ============================================================================

module tb_vector
  import scn_pkg::*;
#(
    parameter int unsigned LANES    = VecLanes,
    parameter string       TestName = "vector"
);

  localparam int unsigned Columns = ArrayCols;
  localparam int unsigned PhaseCycleLimit = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------

  logic                                               cmd_vec_job_valid;
  logic                                               cmd_vec_job_ready;
  scn_vec_cmd_t                                       cmd_vec_job;
  logic                                               arr_vec_row_valid;
  logic                                               arr_vec_row_ready;
  scn_acc_row_t                                       arr_vec_row;
  logic                                               vec_quant_row_valid;
  logic                                               vec_quant_row_ready;
  scn_acc_row_t                                       vec_quant_row;
  logic          [SpadWordBits-1:0]                   vec_quant_values;
  logic          [  VecRdLanes-1:0]                   vec_spad_req_valid;
  scn_spad_req_t [  VecRdLanes-1:0]                   vec_spad_req;
  logic          [  VecRdLanes-1:0]                   spad_vec_req_ready;
  logic          [  VecRdLanes-1:0]                   spad_vec_rdata_valid;
  logic          [  VecRdLanes-1:0][SpadWordBits-1:0] spad_vec_rdata;
  logic          [      NumCtx-1:0][      EpochW-1:0] fault_all_epoch;
  logic          [      NumCtx-1:0]                   vec_fault_busy;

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
      .vec_quant_values    (vec_quant_values),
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
  // Function lanes
  // ----------------------------------------------------------------------------

  localparam int unsigned NumFunctions = 4;
  localparam int unsigned FunctionLatency[NumFunctions] = '{
      scn_vec_func_pkg::VecExpStages,
      scn_vec_func_pkg::VecRecipStages,
      scn_vec_stage_pkg::GeluStages,
      scn_vec_func_pkg::VecRsqrtStages
  };
  localparam string FunctionName[NumFunctions] = '{"exp", "recip", "gelu", "rsqrt"};

  logic [Fp32W-1:0] function_x[NumFunctions];
  logic [Fp32W-1:0] function_y[NumFunctions];
  logic [Fp32W-1:0] function_input_q[NumFunctions][$];
  logic [Fp32W-1:0] function_expect_q[NumFunctions][$];
  int unsigned function_checked;
  int unsigned function_checked_each[NumFunctions];

  scn_vec_exp u_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (1'b1),
      .exp_x_s0      (function_x[0]),
      .exp_result_s10(function_y[0])
  );

  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (1'b1),
      .recip_x_s0     (function_x[1]),
      .recip_result_s9(function_y[1])
  );

  scn_vec_gelu u_gelu (
      .clk        (clk),
      .rst_n      (rst_n),
      .gelu_enable(1'b1),
      .gelu_x_s0  (function_x[2]),
      .gelu_result(function_y[2])
  );

  scn_vec_rsqrt u_rsqrt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsqrt_enable    (1'b1),
      .rsqrt_x_s0      (function_x[3]),
      .rsqrt_result_s10(function_y[3])
  );

  // Every lane takes one input per cycle and is checked its latency later
  task automatic run_functions();
    int unsigned count[NumFunctions];
    int unsigned longest;
    logic [Fp32W-1:0] sent[NumFunctions][$];
    longest = 0;
    for (int function_index = 0; function_index < NumFunctions; function_index++) begin
      count[function_index] = function_input_q[function_index].size();
      if (count[function_index] > longest) longest = count[function_index];
    end
    for (int cycle = 0; cycle < longest + 200; cycle++) begin
      @(negedge clk);
      for (int function_index = 0; function_index < NumFunctions; function_index++) begin
        if (cycle >= FunctionLatency[function_index]
            && cycle - FunctionLatency[function_index] < count[function_index]) begin
          automatic logic [Fp32W-1:0] expect_y = function_expect_q[function_index].pop_front();
          automatic logic [Fp32W-1:0] input_x = sent[function_index].pop_front();
          if (function_y[function_index] !== expect_y) begin
            fail($sformatf(
                 "%s(%h) gave %h expected %h",
                 FunctionName[function_index],
                 input_x,
                 function_y[function_index],
                 expect_y
                 ));
          end
          function_checked++;
          function_checked_each[function_index]++;
        end
        if (cycle < count[function_index]) begin
          function_x[function_index] = function_input_q[function_index].pop_front();
          sent[function_index].push_back(function_x[function_index]);
        end else begin
          function_x[function_index] = $urandom;
        end
      end
    end
  endtask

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
          fail($sformatf("read of unset word %h", vec_spad_req[lane].word_addr));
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
  // Scale and row words on one read lane
  // ----------------------------------------------------------------------------

  // Below 16 lanes the scale word of an MX tile shares a read lane with row
  // words of the tile, and the lane's first row word waits until the scale
  // word is granted. The wait is counted when the scale word was refused at
  // least once before its grant and a row word of the same tile followed on
  // that lane. Tiles are numbered from 1 in file order.
  int unsigned scale_word_tile[logic [SpadWordAddrW-1:0]];
  int unsigned row_word_tile[logic [SpadWordAddrW-1:0]];
  bit scale_refused[VecRdLanes] = '{default: 1'b0};
  bit scale_waited[VecRdLanes] = '{default: 1'b0};
  int unsigned scale_granted_tile[VecRdLanes] = '{default: 0};
  int unsigned shared_lane_tiles = 0;
  int unsigned scale_waits = 0;

  always @(posedge clk) begin
    for (int lane = 0; lane < VecRdLanes; lane++) begin
      if (rst_n && vec_spad_req_valid[lane]) begin
        automatic logic [SpadWordAddrW-1:0] word_addr = vec_spad_req[lane].word_addr;
        automatic bit row_word = 1'b0;
        if (row_word_tile.exists(word_addr)) begin
          row_word = row_word_tile[word_addr] == scale_granted_tile[lane];
        end
        if (scale_word_tile.exists(word_addr)) begin
          if (!spad_vec_req_ready[lane]) begin
            scale_refused[lane] = 1'b1;
          end else begin
            scale_granted_tile[lane] = scale_word_tile[word_addr];
            scale_waited[lane]       = scale_refused[lane];
            scale_refused[lane]      = 1'b0;
          end
        end else if (spad_vec_req_ready[lane] && row_word) begin
          shared_lane_tiles++;
          if (scale_waited[lane]) scale_waits++;
          scale_granted_tile[lane] = 0;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Expected rows and monitor
  // ----------------------------------------------------------------------------

  logic         [Columns-1:0][Fp32W-1:0] expect_q               [$];
  scn_acc_row_t                          sent_q                 [$];
  scn_acc_row_t                          rows_q                 [$];
  int unsigned                           checked;
  int unsigned                           cycle_count = 0;
  int unsigned                           last_out_cycle = 0;
  int unsigned                           gelu_rows_in_block = 0;
  int unsigned                           gelu_rate_checked = 0;

  always @(posedge clk) cycle_count++;

  // ----------------------------------------------------------------------------
  // Row latency
  // ----------------------------------------------------------------------------

  // The latency of each kind of array row runs from the cycle it is taken
  // to the cycle it is first presented. A row that is taken while the unit
  // holds no other row or tile, and meets no scratchpad read request before
  // it is presented, must take exactly the latency of the interface
  // specification, section 6.13, after a row of its own path, and at most
  // PathChangeCycles more after a row of the other path. No row may take
  // less.
  localparam int unsigned LatencyKinds = 4;
  localparam int unsigned LatencyPlain = 0;
  localparam int unsigned LatencyGelu = 1;
  localparam int unsigned LatencyScore = 2;
  localparam int unsigned LatencyOutput = 3;
  localparam int unsigned SpecLatency[LatencyKinds] = '{22, 95, 85, 85};
  localparam bit KindOnAttention[LatencyKinds] = '{1'b0, 1'b0, 1'b1, 1'b1};
  localparam int unsigned PathChangeCycles = 2;
  localparam string LatencyName[LatencyKinds] = '{"plain", "GELU", "S", "PV or LAST"};
  localparam string PathName[2] = '{"array or tile", "attention"};

  typedef struct {
    int unsigned cycle;
    int unsigned read_cycles;
    bit          idle;
    bit          after_attention;
  } row_entry_t;

  row_entry_t row_in_q[$];
  row_entry_t attn_in_q[$];
  int unsigned rows_inside = 0;
  int unsigned tiles_inside = 0;
  int unsigned read_cycles = 0;
  bit last_out_attention = 1'b0;
  logic out_presented_q = 1'b0;
  int unsigned out_present_cycle = 0;
  int unsigned out_present_reads = 0;
  int unsigned shortest_latency[LatencyKinds] = '{default: 32'hFFFF_FFFF};

  // Rows of the exact latency, by kind and by the path of the row before them
  int unsigned idle_rows[LatencyKinds][2] = '{default: '{default: 0}};
  int unsigned idle_shortest[LatencyKinds][2] = '{default: '{default: 32'hFFFF_FFFF}};
  int unsigned idle_longest[LatencyKinds][2] = '{default: '{default: 0}};

  always @(posedge clk) begin
    automatic bit out_fire = rst_n && vec_quant_row_valid && vec_quant_row_ready;
    automatic bit job_take = rst_n && cmd_vec_job_valid && cmd_vec_job_ready;
    if (rst_n && vec_quant_row_valid && !out_presented_q) begin
      out_present_cycle = cycle_count;
      out_present_reads = read_cycles;
    end
    out_presented_q <= rst_n && vec_quant_row_valid && !vec_quant_row_ready;

    if (rst_n && arr_vec_row_valid && arr_vec_row_ready) begin
      automatic row_entry_t entry;
      entry.cycle = cycle_count;
      entry.read_cycles = read_cycles;
      entry.idle = rows_inside == 0 && tiles_inside == 0 && !out_fire && !job_take;
      entry.after_attention = last_out_attention;
      if (arr_vec_row.info.attn.op != EPI_GEMM) attn_in_q.push_back(entry);
      else row_in_q.push_back(entry);
      rows_inside++;
    end
    if (job_take) tiles_inside++;

    if (out_fire && vec_quant_row.info.job_id[JobIdW-1]) begin
      if (vec_quant_row.last_row) tiles_inside--;
      last_out_attention = 1'b0;
    end else if (out_fire) begin
      automatic int unsigned kind;
      automatic int unsigned latency;
      automatic row_entry_t  entry;
      if (vec_quant_row.info.attn.op == EPI_ATTN_S) begin
        kind  = LatencyScore;
        entry = attn_in_q.pop_front();
      end else if (vec_quant_row.info.attn.op != EPI_GEMM) begin
        kind  = LatencyOutput;
        entry = attn_in_q.pop_front();
      end else begin
        kind  = vec_quant_row.info.gelu ? LatencyGelu : LatencyPlain;
        entry = row_in_q.pop_front();
      end
      latency = out_present_cycle - entry.cycle;
      if (latency < shortest_latency[kind]) shortest_latency[kind] = latency;
      if (entry.idle && out_present_reads == entry.read_cycles) begin
        idle_rows[kind][entry.after_attention]++;
        if (latency < idle_shortest[kind][entry.after_attention]) begin
          idle_shortest[kind][entry.after_attention] = latency;
        end
        if (latency > idle_longest[kind][entry.after_attention]) begin
          idle_longest[kind][entry.after_attention] = latency;
        end
      end
      rows_inside--;
      last_out_attention = vec_quant_row.info.attn.op != EPI_GEMM;
    end

    if (rst_n && vec_spad_req_valid != '0) read_cycles++;
  end

  // ELEMENTWISE tiles carry job ids with the top bit set
  scn_vec_cmd_t job_q[$];
  scn_acc_row_t tile_expect_q[$];
  int unsigned tile_rows_checked = 0;
  int unsigned tile_rows_of_op[8] = '{default: 0};
  scn_vec_op_e tile_op_q[$];
  int unsigned tile_rows_in_block = 0;
  int unsigned last_tile_out_cycle = 0;
  int unsigned norm_rate_checked = 0;

  // Attention rows leave in their own order, and rows past m_valid carry no
  // checked values because the write-back drops them
  typedef struct packed {
    logic                          checked;
    logic [SpadWordBits-1:0]       values;
    logic [Columns-1:0][Fp32W-1:0] data;
  } attn_expect_t;

  attn_expect_t attn_expect_q[$];
  scn_acc_row_t attn_sent_q[$];
  int unsigned attn_checked = 0;
  int unsigned attn_rows_of_op[4] = '{default: 0};
  int unsigned attn_rows_in_block = 0;
  int unsigned attn_last_out_cycle = 0;
  int unsigned attn_rate_checked = 0;

  always @(posedge clk) begin
    if (rst_n && vec_quant_row_valid && vec_quant_row_ready
        && vec_quant_row.info.attn.op != EPI_GEMM) begin
      if (attn_expect_q.size() == 0 || attn_sent_q.size() == 0) fail("unexpected attention row");
      if (vec_quant_row.info !== attn_sent_q[0].info || vec_quant_row.row !== attn_sent_q[0].row
          || vec_quant_row.last_row !== attn_sent_q[0].last_row) begin
        fail($sformatf(
             "attention row %0d lost its description (got row %0d, info %h vs %h)",
             attn_sent_q[0].row,
             vec_quant_row.row,
             vec_quant_row.info,
             attn_sent_q[0].info
             ));
      end
      if (attn_expect_q[0].checked) begin
        for (int lane = 0; lane < Columns; lane++) begin
          if (vec_quant_row.data[lane] !== attn_expect_q[0].data[lane]) begin
            fail($sformatf(
                 "attention op %0d row %0d lane %0d got %h expected %h (input %h)",
                 vec_quant_row.info.attn.op,
                 attn_sent_q[0].row,
                 lane,
                 vec_quant_row.data[lane],
                 attn_expect_q[0].data[lane],
                 attn_sent_q[0].data[lane]
                 ));
          end
        end
        if (vec_quant_values !== attn_expect_q[0].values) begin
          fail($sformatf(
               "attention op %0d row %0d values %h expected %h",
               vec_quant_row.info.attn.op,
               attn_sent_q[0].row,
               vec_quant_values,
               attn_expect_q[0].values
               ));
        end
      end
      // An attention row takes at most eight cycles once its block is
      // streaming
      if (ready_percent == 100 && out_ready_percent == 100 && attn_rows_in_block >= 3) begin
        if (cycle_count - attn_last_out_cycle > 8) begin
          fail($sformatf(
               "attention row %0d took %0d cycles",
               attn_sent_q[0].row,
               cycle_count - attn_last_out_cycle
               ));
        end
        attn_rate_checked++;
      end
      attn_rows_in_block  = vec_quant_row.last_row ? 0 : attn_rows_in_block + 1;
      attn_last_out_cycle = cycle_count;
      attn_rows_of_op[vec_quant_row.info.attn.op]++;
      void'(attn_expect_q.pop_front());
      void'(attn_sent_q.pop_front());
      attn_checked++;
    end else if (rst_n && vec_quant_row_valid && vec_quant_row_ready
        && vec_quant_row.info.job_id[JobIdW-1]) begin
      if (tile_expect_q.size() == 0) fail("unexpected tile row");
      if (vec_quant_row.info !== tile_expect_q[0].info || vec_quant_row.row !== tile_expect_q[0].row
          || vec_quant_row.last_row !== tile_expect_q[0].last_row) begin
        fail($sformatf(
             "tile row %0d lost its description (got row %0d, info %h vs %h)",
             tile_expect_q[0].row,
             vec_quant_row.row,
             vec_quant_row.info,
             tile_expect_q[0].info
             ));
      end
      for (int lane = 0; lane < Columns; lane++) begin
        if (vec_quant_row.data[lane] !== tile_expect_q[0].data[lane]) begin
          fail($sformatf(
               "tile %h row %0d lane %0d got %h expected %h",
               tile_expect_q[0].info.job_id,
               tile_expect_q[0].row,
               lane,
               vec_quant_row.data[lane],
               tile_expect_q[0].data[lane]
               ));
        end
      end
      // A SOFTMAX or LAYERNORM row takes at most eight cycles once its tile
      // is streaming
      if (tile_op_q[0] inside {VOP_SOFTMAX, VOP_LAYERNORM} && ready_percent == 100
          && out_ready_percent == 100 && tile_rows_in_block >= 2) begin
        if (cycle_count - last_tile_out_cycle > 8) begin
          fail($sformatf(
               "tile %h row %0d took %0d cycles",
               tile_expect_q[0].info.job_id,
               tile_expect_q[0].row,
               cycle_count - last_tile_out_cycle
               ));
        end
        norm_rate_checked++;
      end
      tile_rows_in_block  = vec_quant_row.last_row ? 0 : tile_rows_in_block + 1;
      last_tile_out_cycle = cycle_count;
      void'(tile_expect_q.pop_front());
      void'(tile_op_q.pop_front());
      tile_rows_checked++;
    end else if (rst_n && vec_quant_row_valid && vec_quant_row_ready) begin
      if (expect_q.size() == 0 || sent_q.size() == 0) fail("unexpected output row");
      if (vec_quant_row.info !== sent_q[0].info || vec_quant_row.row !== sent_q[0].row
          || vec_quant_row.last_row !== sent_q[0].last_row) begin
        fail($sformatf(
             "row %0d lost its description (got row %0d, info %h vs %h)",
             sent_q[0].row,
             vec_quant_row.row,
             vec_quant_row.info,
             sent_q[0].info
             ));
      end
      for (int lane = 0; lane < Columns; lane++) begin
        if (vec_quant_row.data[lane] !== expect_q[0][lane]) begin
          fail($sformatf(
               "row %0d lane %0d got %h expected %h (input %h)",
               sent_q[0].row,
               lane,
               vec_quant_row.data[lane],
               expect_q[0][lane],
               sent_q[0].data[lane]
               ));
        end
      end
      // A GELU row takes at most eight cycles once its block is streaming
      if (vec_quant_row.info.gelu && gelu_rows_in_block >= 2 && ready_percent == 100
          && out_ready_percent == 100 && cycle_count - last_out_cycle > 8) begin
        fail($sformatf(
             "GELU row %0d took %0d cycles", vec_quant_row.row, cycle_count - last_out_cycle));
      end
      gelu_rows_in_block = vec_quant_row.last_row ? 0 : gelu_rows_in_block + 1;
      last_out_cycle = cycle_count;
      if (vec_quant_row.info.gelu && ready_percent == 100 && out_ready_percent == 100) begin
        gelu_rate_checked++;
      end
      void'(expect_q.pop_front());
      void'(sent_q.pop_front());
      checked++;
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

  logic row_fire;

  always @(posedge clk) row_fire <= arr_vec_row_valid && arr_vec_row_ready;

  logic job_fire;

  always @(posedge clk) job_fire <= cmd_vec_job_valid && cmd_vec_job_ready;

  task automatic drive_jobs();
    while (job_q.size() > 0) begin
      @(negedge clk);
      while ($urandom_range(9) < 3) @(negedge clk);
      cmd_vec_job_valid = 1'b1;
      cmd_vec_job       = job_q[0];
      do @(negedge clk); while (!job_fire);
      void'(job_q.pop_front());
      cmd_vec_job_valid = 1'b0;
    end
  endtask

  task automatic drive_rows();
    while (rows_q.size() > 0) begin
      @(negedge clk);
      while ($urandom_range(9) < 1) @(negedge clk);
      arr_vec_row_valid = 1'b1;
      arr_vec_row       = rows_q[0];
      do @(negedge clk); while (!row_fire);
      if (rows_q[0].info.attn.op != EPI_GEMM) begin
        attn_sent_q.push_back(rows_q.pop_front());
      end else begin
        sent_q.push_back(rows_q.pop_front());
      end
      arr_vec_row_valid = 1'b0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Latency results
  // ----------------------------------------------------------------------------

  // Every difference is listed before the test fails, so that one run shows
  // each kind and path
  task automatic check_latency();
    string differences = "";
    for (int kind = 0; kind < LatencyKinds; kind++) begin
      // The exact latency needs a row after a row of the kind's own path
      if (idle_rows[kind][KindOnAttention[kind]] == 0) begin
        differences = {
          differences,
          $sformatf(
              "; no %s row entered an idle unit without a read after %s rows",
              LatencyName[kind],
              PathName[KindOnAttention[kind]]
          )
        };
      end
      for (int path = 0; path < 2; path++) begin
        automatic
        int unsigned
        longest_extra = (path == int'(KindOnAttention[kind])) ? 0 : PathChangeCycles;
        if (idle_rows[kind][path] == 0) continue;
        $display(
            "%s: %s rows after %s rows, entering idle without a read: %0d rows, %0d to %0d cycles, specified %0d",
            TestName, LatencyName[kind], PathName[path], idle_rows[kind][path],
            idle_shortest[kind][path], idle_longest[kind][path], SpecLatency[kind]);
        if (idle_shortest[kind][path] < SpecLatency[kind]
            || idle_longest[kind][path] > SpecLatency[kind] + longest_extra) begin
          differences = {
            differences,
            $sformatf(
                "; %s row after %s rows took %0d to %0d cycles, specified %0d",
                LatencyName[kind],
                PathName[path],
                idle_shortest[kind][path],
                idle_longest[kind][path],
                SpecLatency[kind]
            )
          };
        end
      end
      if (shortest_latency[kind] < SpecLatency[kind]) begin
        differences = {
          differences,
          $sformatf(
              "; a %s row took %0d cycles, specified %0d",
              LatencyName[kind],
              shortest_latency[kind],
              SpecLatency[kind]
          )
        };
      end
    end
    if (differences != "") fail({"row latency:", differences.substr(1, differences.len() - 1)});
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string                                       path;
    int                                          file;
    string                                       kind;
    int unsigned                                 value         [48];
    logic         [       JobIdW-1:0]            block_job;
    scn_out_fmt_e                                block_fmt;
    logic                                        block_high;
    logic         [              5:0]            block_n_valid;
    scn_vec_cmd_t                                job;
    bit                                          block_done;
    int unsigned                                 seed;
    int unsigned                                 phases;
    int unsigned                                 tiles_read;
    logic         [SpadWordAddrW-1:0]            word_addr;
    int unsigned                                 cycles;
    logic         [ SpadWordBits-1:0]            data;
    scn_acc_row_t                                row;
    logic         [      Columns-1:0][Fp32W-1:0] expect_row;

    arr_vec_row_valid = 1'b0;
    arr_vec_row       = '0;
    cmd_vec_job_valid = 1'b0;
    cmd_vec_job       = '0;
    fault_all_epoch   = '0;
    ready_percent     = 100;
    out_ready_percent = 100;
    phases            = 0;
    tiles_read        = 0;
    checked           = 0;
    reads             = 0;
    for (int stage = 0; stage < SpadRdLatency; stage++) return_valid[stage] = '0;
    function_checked = 0;
    function_checked_each = '{default: 0};
    block_job = '0;
    block_done = 1;
    for (int function_index = 0; function_index < NumFunctions; function_index++) begin
      function_x[function_index] = '0;
    end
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
        "F": begin
          void'($fscanf(file, "%h %h %h", value[0], value[1], value[2]));
          function_input_q[value[0]].push_back(value[1]);
          function_expect_q[value[0]].push_back(value[2]);
        end
        "P": begin
          if (function_input_q[0].size() + function_input_q[1].size()
              + function_input_q[2].size() + function_input_q[3].size() > 0) begin
            run_functions();
          end
          void'($fscanf(file, "%h %h", ready_percent, out_ready_percent));
        end
        "M": begin
          void'($fscanf(file, "%h %h", value[0], data));
          mem[SpadWordAddrW'(value[0])] = data;
        end
        "R": begin
          for (int index = 0; index < 10 + Columns; index++) begin
            void'($fscanf(file, "%h", value[index]));
          end
          row                     = '0;
          row.info.ctx            = CtxW'(value[0]);
          row.info.int_acc        = value[1][0];
          row.info.col_scale_en   = value[2][0];
          row.info.bias_en        = value[3][0];
          row.info.relu           = value[4][0];
          row.info.gelu           = value[5][0];
          row.info.col_scale_addr = SpadAddrW'(value[6]);
          row.info.bias_addr      = SpadAddrW'(value[7]);
          // Every row of a block carries the same description
          if (block_done) block_job = JobIdW'($urandom) & ~(JobIdW'(1) << (JobIdW - 1));
          block_done      = value[9][0];
          row.info.job_id = block_job;
          row.row         = 5'(value[8]);
          row.last_row    = value[9][0];
          for (int lane = 0; lane < Columns; lane++) row.data[lane] = value[10+lane];
          rows_q.push_back(row);
        end
        "J": begin
          for (int index = 0; index < 16; index++) void'($fscanf(file, "%h", value[index]));
          job                  = '0;
          job.op               = scn_vec_op_e'(value[14]);
          job.blk.ctx          = CtxW'(value[0]);
          job.in_fmt           = 4'(value[1]);
          job.in_addr          = SpadAddrW'(value[2]);
          job.in_pitch16       = Pitch16W'(value[3]);
          job.in_scale_addr    = SpadAddrW'(value[4]);
          job.cols_valid       = 6'(value[5]);
          job.blk.n_valid      = 6'(value[5]);
          job.blk.m_valid      = 6'(value[6]);
          job.scale_en         = value[7][0];
          job.param_a_addr     = SpadAddrW'(value[8]);
          job.param_b_addr     = SpadAddrW'(value[9]);
          job.blk.bias_en      = value[10][0];
          job.blk.relu         = value[11][0];
          job.blk.gelu         = value[12][0];
          job.blk.job_id       = JobIdW'(value[13]);
          job.blk.out_addr     = SpadAddrW'($urandom);
          job.blk.out_pitch16  = Pitch16W'($urandom);
          job.blk.last_block   = 1'($urandom);
          job.blk.col_scale_en = 1'($urandom);
          job.eps              = value[15];
          job_q.push_back(job);
          tiles_read++;
          // Scale run and row words of an MX tile
          if (job.in_fmt != 0) begin
            word_addr                    = SpadWordAddrW'(job.in_scale_addr >> 4);
            scale_word_tile[word_addr]   = tiles_read;
            scale_word_tile[word_addr+1] = tiles_read;
            for (int row_index = 0; row_index < int'(job.blk.m_valid); row_index++) begin
              word_addr = SpadWordAddrW'((job.in_addr >> 4) + row_index * job.in_pitch16);
              row_word_tile[word_addr] = tiles_read;
              row_word_tile[word_addr+1] = tiles_read;
            end
          end
        end
        "V": begin
          void'($fscanf(file, "%h", value[0]));
          row                     = '0;
          row.info                = job.blk;
          row.info.col_scale_en   = job.scale_en;
          row.info.col_scale_addr = job.param_a_addr;
          row.info.bias_addr      = job.param_b_addr;
          if (job.op != VOP_ELEMENTWISE) begin
            row.info.col_scale_en = job.op == VOP_LAYERNORM;
            row.info.bias_en      = job.op == VOP_LAYERNORM;
            row.info.relu         = 1'b0;
            row.info.gelu         = 1'b0;
          end
          row.row      = 5'(value[0]);
          row.last_row = value[0] == 31;
          for (int lane = 0; lane < Columns; lane++) void'($fscanf(file, "%h", row.data[lane]));
          tile_expect_q.push_back(row);
          tile_rows_of_op[job.op]++;
          tile_op_q.push_back(job.op);
        end
        "A": begin
          for (int index = 0; index < 11 + Columns; index++) begin
            void'($fscanf(file, "%h", value[index]));
          end
          row                         = '0;
          row.info.ctx                = CtxW'(value[0]);
          row.info.attn.op            = scn_epi_op_e'(value[1]);
          row.info.attn.first_key     = value[2][0];
          row.info.attn.keys_valid    = 6'(value[3]);
          row.info.m_valid            = 6'(value[4]);
          row.info.attn.softmax_scale = value[5];
          row.info.attn.scratch_addr  = SpadAddrW'(value[6]);
          row.info.attn.o_addr        = SpadAddrW'(value[7]);
          row.info.attn.o_pitch16     = Pitch16W'(value[8]);
          if (block_done) begin
            block_job     = JobIdW'($urandom) & ~(JobIdW'(1) << (JobIdW - 1));
            block_fmt     = scn_out_fmt_e'($urandom_range(5));
            block_high    = 1'($urandom);
            block_n_valid = 6'($urandom_range(1, 32));
          end
          row.info.out_fmt   = block_fmt;
          row.info.high_prio = block_high;
          row.info.n_valid   = block_n_valid;
          block_done         = value[10][0];
          row.info.job_id    = block_job;
          row.row            = 5'(value[9]);
          row.last_row       = value[10][0];
          for (int lane = 0; lane < Columns; lane++) row.data[lane] = value[11+lane];
          rows_q.push_back(row);
        end
        "B": begin
          attn_expect_t expect_attn;
          void'($fscanf(file, "%h %h", value[0], data));
          expect_attn.checked = value[0][0];
          expect_attn.values  = data;
          for (int lane = 0; lane < Columns; lane++) begin
            void'($fscanf(file, "%h", value[1]));
            expect_attn.data[lane] = value[1];
          end
          attn_expect_q.push_back(expect_attn);
        end
        "O": begin
          for (int lane = 0; lane < Columns; lane++) begin
            void'($fscanf(file, "%h", value[0]));
            expect_row[lane] = value[0];
          end
          expect_q.push_back(expect_row);
        end
        "Z": begin
          phases++;
          cycles = 0;
          fork
            drive_rows();
            drive_jobs();
            begin
              while (rows_q.size() > 0 || expect_q.size() > 0 || job_q.size() > 0
                     || tile_expect_q.size() > 0 || attn_expect_q.size() > 0) begin
                @(posedge clk);
                cycles++;
                if (cycles > PhaseCycleLimit) begin
                  fail($sformatf(
                       "phase %0d stuck with %0d rows, %0d tiles, %0d tile rows, %0d attention rows left",
                       phases,
                       expect_q.size(),
                       job_q.size(),
                       tile_expect_q.size(),
                       attn_expect_q.size()
                       ));
                end
              end
            end
          join
          repeat (10) @(posedge clk);
          if (vec_fault_busy != '0) fail("busy left set when idle");
        end
        default: fail($sformatf("bad line kind %s", kind));
      endcase
    end
    if (checked == 0 || reads == 0 || function_checked == 0 || gelu_rate_checked == 0
        || tile_rows_checked == 0) begin
      fail("no traffic ran");
    end
    // Every phase waits until its expected tile rows are all checked
    if (tile_rows_of_op[VOP_ELEMENTWISE] == 0 || tile_rows_of_op[VOP_SOFTMAX] == 0
        || tile_rows_of_op[VOP_LAYERNORM] == 0 || norm_rate_checked == 0) begin
      fail("a VECTOR operation ran no tile");
    end
    for (int function_index = 0; function_index < NumFunctions; function_index++) begin
      if (function_checked_each[function_index] == 0) begin
        fail($sformatf("no %s values checked", FunctionName[function_index]));
      end
    end
    $display("%s: %0d function values, %0d phases, %0d rows, %0d tile rows, %0d reads", TestName,
             function_checked, phases, checked, tile_rows_checked, reads);
    $display("%s: tile rows ELEMENTWISE %0d, SOFTMAX %0d, LAYERNORM %0d, %0d timed", TestName,
             tile_rows_of_op[VOP_ELEMENTWISE], tile_rows_of_op[VOP_SOFTMAX],
             tile_rows_of_op[VOP_LAYERNORM], norm_rate_checked);
    if (attn_rows_of_op[EPI_ATTN_S] == 0 || attn_rows_of_op[EPI_ATTN_PV] == 0
        || attn_rows_of_op[EPI_ATTN_LAST] == 0 || attn_rate_checked == 0) begin
      fail("an attention epilogue ran no block");
    end
    $display("%s: attention rows S %0d, PV %0d, LAST %0d, %0d timed", TestName,
             attn_rows_of_op[EPI_ATTN_S], attn_rows_of_op[EPI_ATTN_PV],
             attn_rows_of_op[EPI_ATTN_LAST], attn_rate_checked);
    $display(
        "%s: %0d tiles with a read lane shared by scale and row words, %0d with the row word waiting",
        TestName, shared_lane_tiles, scale_waits);
    // From 16 lanes on the scale run has read lanes of its own
    // (microarchitecture document, section 3.3.3)
    if (LANES < 16 && scale_waits == 0) fail("no row word waited behind a refused scale word");
    if (LANES >= 16 && shared_lane_tiles != 0) begin
      fail($sformatf("%0d tiles read scale and row words on one lane", shared_lane_tiles));
    end
    check_latency();
    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
