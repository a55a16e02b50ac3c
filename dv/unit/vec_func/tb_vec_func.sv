// ============================================================================
// tb_vec_func.sv
// Exp, recip and rsqrt units against the model
// ============================================================================

module tb_vec_func;
  import scn_vec_func_pkg::*;

  localparam int unsigned Units = 3;
  localparam int unsigned MaxStages = 16;
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned Resets = 3;
  localparam real BoundUlp = 1.05;
  localparam logic [63:0] OverflowF64 = 64'h47EF_FFFF_F000_0000;  // 2^128 - 2^103

  localparam int unsigned UnitStages[Units] = '{VecExpStages, VecRecipStages, VecRsqrtStages};
  localparam string UnitNames[Units] = '{"exp", "recip", "rsqrt"};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ----------------------------------------------------------------------------
  // Designs under test
  // ----------------------------------------------------------------------------

  logic [Units-1:0]               unit_enable;
  logic [Units-1:0][VecFuncW-1:0] unit_x;
  logic [Units-1:0][VecFuncW-1:0] unit_result;

  scn_vec_exp u_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .exp_enable    (unit_enable[0]),
      .exp_x_s0      (unit_x[0]),
      .exp_result_s10(unit_result[0])
  );

  scn_vec_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .recip_enable   (unit_enable[1]),
      .recip_x_s0     (unit_x[1]),
      .recip_result_s9(unit_result[1])
  );

  scn_vec_rsqrt u_rsqrt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsqrt_enable    (unit_enable[2]),
      .rsqrt_x_s0      (unit_x[2]),
      .rsqrt_result_s10(unit_result[2])
  );

  function automatic void fail(input string reason);
    $display("TEST vec_func FAIL: %s", reason);
    $fatal(1, reason);
  endfunction

  // ----------------------------------------------------------------------------
  // Vectors and in-flight operands
  // ----------------------------------------------------------------------------

  typedef struct {
    logic [VecFuncW-1:0] x;
    logic [VecFuncW-1:0] expected;
    bit                  checked;
    logic [63:0]         reference;
  } vector_t;

  typedef struct {
    bit          valid;
    int unsigned index;
  } slot_t;

  vector_t                 vectors           [Units] [        $];
  slot_t                   pipe              [Units] [MaxStages];
  int unsigned             next_index        [Units];
  int unsigned             results           [Units];
  int unsigned             bound_checks      [Units];
  real                     worst_ulp         [Units];
  logic        [     31:0] worst_x           [Units];
  bit                      result_seen       [Units] [       ];
  bit                      presented         [Units];
  int unsigned             presented_index   [Units];
  int unsigned             enable_percent;
  int unsigned             resets_in_traffic;
  logic        [Units-1:0] enable_copy;

  // Same registered copy of the enable as each unit keeps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_copy <= '0;
    end else begin
      enable_copy <= unit_enable;
    end
  end

  // A stage advance takes the operand on the port into the first stage
  always @(posedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      if (rst_n && enable_copy[unit]) begin
        for (int stage = MaxStages - 1; stage > 0; stage--) begin
          pipe[unit][stage] = pipe[unit][stage-1];
        end
        pipe[unit][0].valid = presented[unit];
        pipe[unit][0].index = presented_index[unit];
      end
    end
  end

  // A reset drops what is in flight, and those operands are presented again
  always @(negedge rst_n) begin
    for (int unit = 0; unit < Units; unit++) begin
      if (presented[unit] && presented_index[unit] < next_index[unit]) begin
        next_index[unit] = presented_index[unit];
      end
      presented[unit] = 1'b0;
      for (int stage = 0; stage < MaxStages; stage++) begin
        if (pipe[unit][stage].valid && pipe[unit][stage].index < next_index[unit]) begin
          next_index[unit] = pipe[unit][stage].index;
        end
        pipe[unit][stage].valid = 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Float64 bound
  // ----------------------------------------------------------------------------

  // 2^n for n in [-1022, 1023], built from its binary64 pattern
  function automatic real power_of_two(input int n);
    logic [10:0] biased;
    biased = 11'(n + 1023);
    return $bitstoreal({1'b0, biased, 52'd0});
  endfunction

  function automatic real f32_value(input logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 8'd0) begin
      magnitude = real'(bits[22:0]) * power_of_two(-149);
    end else begin
      magnitude = real'({1'b1, bits[22:0]}) * power_of_two(int'(bits[30:23]) - 150);
    end
    return bits[31] ? -magnitude : magnitude;
  endfunction

  // An ulp is that of the exact result in FP32, 2^-149 in the subnormal range
  function automatic real ulp_of(input logic [63:0] reference);
    int exponent;
    exponent = int'(reference[62:52]) - 1023;
    if (exponent - 23 < -149) return power_of_two(-149);
    return power_of_two(exponent - 23);
  endfunction

  task automatic check_bound(input int unit, input vector_t vector, input logic [31:0] result);
    real error;
    if (!vector.checked) return;
    bound_checks[unit]++;
    if (vector.reference[62:0] >= OverflowF64[62:0]) begin
      if (result[30:0] != 31'h7F80_0000 || result[31] != vector.reference[63]) begin
        fail(
            $sformatf(
            "%s(%08h) = %08h, exact value is past the FP32 range", UnitNames[unit], vector.x, result
            ));
      end
      return;
    end
    if (result[30:23] == 8'hFF) begin
      fail($sformatf(
           "%s(%08h) = %08h, exact value %h is finite",
           UnitNames[unit],
           vector.x,
           result,
           vector.reference
           ));
    end
    error = f32_value(result) - $bitstoreal(vector.reference);
    if (error < 0.0) error = -error;
    error = error / ulp_of(vector.reference);
    if (error > worst_ulp[unit]) begin
      worst_ulp[unit] = error;
      worst_x[unit]   = vector.x;
    end
    if (error > BoundUlp) begin
      fail($sformatf(
           "%s(%08h) = %08h is %f ulp from float64", UnitNames[unit], vector.x, result, error));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Results, checked at the output of the last stage
  // ----------------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unit = 0; unit < Units; unit++) begin
        slot_t slot;
        slot = pipe[unit][UnitStages[unit]-1];
        if (slot.valid) begin
          vector_t vector;
          vector = vectors[unit][slot.index];
          if (unit_result[unit] !== vector.expected) begin
            fail($sformatf(
                 "%s(%08h) = %08h, model %08h",
                 UnitNames[unit],
                 vector.x,
                 unit_result[unit],
                 vector.expected
                 ));
          end
          // A result is compared in every cycle that it waits, and an operand
          // presented again after a reset is counted once
          if (!result_seen[unit][slot.index]) begin
            result_seen[unit][slot.index] = 1'b1;
            results[unit]++;
            check_bound(unit, vector, unit_result[unit]);
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  // Drives the enable for the next cycle, and the operand that the copy of
  // the enable now takes
  task automatic drive();
    for (int unit = 0; unit < Units; unit++) begin
      presented[unit] = 1'b0;
      if (enable_copy[unit] && next_index[unit] < vectors[unit].size()) begin
        unit_x[unit] = vectors[unit][next_index[unit]].x;
        presented[unit] = 1'b1;
        presented_index[unit] = next_index[unit];
        next_index[unit]++;
      end else begin
        unit_x[unit] = $urandom();
      end
      unit_enable[unit] = ($urandom_range(99) < enable_percent);
    end
  endtask

  function automatic bit all_done();
    for (int unit = 0; unit < Units; unit++) begin
      if (results[unit] < vectors[unit].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned remaining();
    int unsigned count = 0;
    for (int unit = 0; unit < Units; unit++) count += vectors[unit].size() - next_index[unit];
    return count;
  endfunction

  initial begin
    string       path;
    string       kind;
    int          file;
    int unsigned seed;
    int unsigned unit;
    int unsigned checked;
    int unsigned total;
    int unsigned cycle;
    int unsigned reset_at    [Resets];
    int unsigned resets_done;
    vector_t     vector;

    unit_enable = '0;
    unit_x = '0;
    enable_percent = 100;
    resets_in_traffic = 0;
    for (int index = 0; index < Units; index++) begin
      next_index[index] = 0;
      results[index] = 0;
      bound_checks[index] = 0;
      worst_ulp[index] = 0.0;
      worst_x[index] = '0;
      presented[index] = 1'b0;
      for (int stage = 0; stage < MaxStages; stage++) pipe[index][stage].valid = 1'b0;
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors file given");
    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fscanf(file, "%s", kind) != 1) fail("vector file ends without Q");
      if (kind == "Q") break;
      if (kind != "X") fail($sformatf("bad line kind %s", kind));
      if ($fscanf(
              file, "%h %h %h %h %h", unit, vector.x, vector.expected, checked, vector.reference
          ) != 5) begin
        fail("short X line");
      end
      if (unit >= Units) fail($sformatf("bad unit %0d", unit));
      vector.checked = checked != 0;
      vectors[unit].push_back(vector);
    end
    $fclose(file);
    total = 0;
    for (int index = 0; index < Units; index++) begin
      if (vectors[index].size() == 0) fail($sformatf("no %s operands", UnitNames[index]));
      result_seen[index] = new[vectors[index].size()];
      total += vectors[index].size();
    end

    // Resets fall at random points of the traffic
    for (int index = 0; index < Resets; index++) begin
      reset_at[index] = $urandom_range(total - 1, 1) * (index + 1) / (Resets + 1);
    end

    // The enable toggles during reset, which must not move anything
    repeat (4) begin
      @(negedge clk);
      unit_enable = Units'($urandom());
      unit_x = {$urandom(), $urandom(), $urandom()};
    end
    @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    resets_done = 0;
    while (!all_done()) begin
      int unsigned sent;
      sent = total - remaining();
      // Full rate first, then sparse and bursty enables
      if (sent < total / 3) enable_percent = 100;
      else if (sent < 2 * total / 3) enable_percent = 50;
      else enable_percent = (cycle / 64) % 2 == 0 ? 90 : 10;
      drive();
      if (resets_done < Resets && sent >= reset_at[resets_done]) begin
        rst_n = 1'b0;
        resets_done++;
        resets_in_traffic++;
        repeat (2) begin
          @(negedge clk);
          unit_enable = Units'($urandom());
        end
        rst_n = 1'b1;
        // An advance in the first cycle after the reset ends
        unit_enable = '1;
      end
      @(negedge clk);
      cycle++;
      if (cycle > CycleLimit) fail("operands did not drain");
    end

    for (int index = 0; index < Units; index++) begin
      $display("vec_func: %s %0d results, %0d within %.2f ulp of float64, worst %.4f ulp at %08h",
               UnitNames[index], results[index], bound_checks[index], BoundUlp, worst_ulp[index],
               worst_x[index]);
    end
    if (resets_in_traffic != Resets) fail("resets in traffic did not run");
    $display("vec_func: %0d cycles, %0d resets in traffic", cycle, resets_in_traffic);
    $display("TEST vec_func PASS");
    $finish;
  end

endmodule
