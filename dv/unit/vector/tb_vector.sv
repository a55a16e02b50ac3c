// ============================================================================
// tb_vector.sv
// Vector epilogue unit testbench
// ============================================================================

module tb_vector;
  import scn_pkg::*;

  localparam int unsigned Lanes = VecLanes;
  localparam int unsigned PhaseCycleLimit = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------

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

  scn_vector u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arr_vec_row_valid   (arr_vec_row_valid),
      .arr_vec_row_ready   (arr_vec_row_ready),
      .arr_vec_row         (arr_vec_row),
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
    $display("TEST vector FAIL: %s", reason);
    $fatal(1, reason);
  endfunction

  // ----------------------------------------------------------------------------
  // Function lanes
  // ----------------------------------------------------------------------------

  localparam int unsigned NumFunctions = 3;
  localparam int unsigned FunctionLatency[NumFunctions] = '{73, 60, 179};
  localparam string FunctionName[NumFunctions] = '{"exp", "recip", "gelu"};

  logic [Fp32W-1:0] function_x[NumFunctions];
  logic [Fp32W-1:0] function_y[NumFunctions];
  logic [Fp32W-1:0] function_input_q[NumFunctions][$];
  logic [Fp32W-1:0] function_expect_q[NumFunctions][$];
  int unsigned function_checked;

  scn_vec_exp u_exp (
      .clk           (clk),
      .exp_enable    (1'b1),
      .exp_x_s0      (function_x[0]),
      .exp_result_s73(function_y[0])
  );

  scn_vec_recip u_recip (
      .clk             (clk),
      .recip_enable    (1'b1),
      .recip_x_s0      (function_x[1]),
      .recip_result_s60(function_y[1])
  );

  scn_vec_gelu u_gelu (
      .clk             (clk),
      .gelu_enable     (1'b1),
      .gelu_x_s0       (function_x[2]),
      .gelu_result_s179(function_y[2])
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
  // Expected rows and monitor
  // ----------------------------------------------------------------------------

  logic         [Lanes-1:0][Fp32W-1:0] expect_q[$];
  scn_acc_row_t                        sent_q  [$];
  scn_acc_row_t                        rows_q  [$];
  int unsigned                         checked;

  always @(posedge clk) begin
    if (rst_n && vec_quant_row_valid && vec_quant_row_ready) begin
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
      for (int lane = 0; lane < Lanes; lane++) begin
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

  task automatic drive_rows();
    while (rows_q.size() > 0) begin
      @(negedge clk);
      while ($urandom_range(9) < 1) @(negedge clk);
      arr_vec_row_valid = 1'b1;
      arr_vec_row       = rows_q[0];
      do @(negedge clk); while (!row_fire);
      sent_q.push_back(rows_q.pop_front());
      arr_vec_row_valid = 1'b0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string                                      path;
    int                                         file;
    string                                      kind;
    int unsigned                                value      [41];
    int unsigned                                seed;
    int unsigned                                phases;
    int unsigned                                cycles;
    logic         [SpadWordBits-1:0]            data;
    scn_acc_row_t                               row;
    logic         [       Lanes-1:0][Fp32W-1:0] expect_row;

    arr_vec_row_valid = 1'b0;
    arr_vec_row       = '0;
    fault_all_epoch   = '0;
    ready_percent     = 100;
    out_ready_percent = 100;
    phases            = 0;
    checked           = 0;
    reads             = 0;
    for (int stage = 0; stage < SpadRdLatency; stage++) return_valid[stage] = '0;
    function_checked = 0;
    for (int function_index = 0; function_index < NumFunctions; function_index++) begin
      function_x[function_index] = '0;
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors file given");
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));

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
              + function_input_q[2].size() > 0) begin
            run_functions();
          end
          void'($fscanf(file, "%h %h", ready_percent, out_ready_percent));
        end
        "M": begin
          void'($fscanf(file, "%h %h", value[0], data));
          mem[SpadWordAddrW'(value[0])] = data;
        end
        "R": begin
          for (int index = 0; index < 9 + Lanes; index++) void'($fscanf(file, "%h", value[index]));
          row                     = '0;
          row.info.ctx            = CtxW'(value[0]);
          row.info.int_acc        = value[1][0];
          row.info.col_scale_en   = value[2][0];
          row.info.bias_en        = value[3][0];
          row.info.relu           = value[4][0];
          row.info.col_scale_addr = SpadAddrW'(value[5]);
          row.info.bias_addr      = SpadAddrW'(value[6]);
          row.info.job_id         = JobIdW'($urandom);
          row.row                 = 5'(value[7]);
          row.last_row            = value[8][0];
          for (int lane = 0; lane < Lanes; lane++) row.data[lane] = value[9+lane];
          rows_q.push_back(row);
        end
        "O": begin
          for (int lane = 0; lane < Lanes; lane++) begin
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
            begin
              while (rows_q.size() > 0 || expect_q.size() > 0) begin
                @(posedge clk);
                cycles++;
                if (cycles > PhaseCycleLimit) begin
                  fail($sformatf("phase %0d stuck with %0d rows left", phases, expect_q.size()));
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
    if (checked == 0 || reads == 0 || function_checked == 0) fail("no traffic ran");
    $display("vector: %0d function values, %0d phases, %0d rows, %0d scratchpad reads",
             function_checked, phases, checked, reads);
    $display("TEST vector PASS");
    $finish;
  end

endmodule
