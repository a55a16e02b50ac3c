// ============================================================================
// tb_common_sram.sv
// Random access test of scn_sram_sp
// ============================================================================

module tb_common_sram #(
    parameter string TEST_NAME = "common_sram"
);

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Watchdog = 60000;
  localparam int unsigned EnvCount = 7;
  localparam int unsigned MinChecks = 5000;

  logic                       clk;
  logic                       rst_n;
  int unsigned                read_checks[EnvCount];
  logic        [EnvCount-1:0] goals_met;

  // ----------------------------------------------------------------------------
  // Instances
  // ----------------------------------------------------------------------------

  // Scratchpad bank shape, four macros on ASAP7
  common_sram_env #(
      .WORDS      (2048),
      .WIDTH      (128),
      .SEED_OFFSET(3),
      .TEST_NAME  (TEST_NAME)
  ) u_env_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[0]),
      .goals_met  (goals_met[0])
  );

  // One macro, full width
  common_sram_env #(
      .WORDS      (2048),
      .WIDTH      (39),
      .SEED_OFFSET(5),
      .TEST_NAME  (TEST_NAME)
  ) u_env_one_macro (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[1]),
      .goals_met  (goals_met[1])
  );

  // Four macros with spare bits
  common_sram_env #(
      .WORDS      (2048),
      .WIDTH      (150),
      .SEED_OFFSET(7),
      .TEST_NAME  (TEST_NAME)
  ) u_env_spare (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[2]),
      .goals_met  (goals_met[2])
  );

  // Small array, flops on every target
  common_sram_env #(
      .WORDS      (24),
      .WIDTH      (10),
      .SEED_OFFSET(11),
      .TEST_NAME  (TEST_NAME)
  ) u_env_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[3]),
      .goals_met  (goals_met[3])
  );

  // Descriptor RAM shape, two shallow macros on ASAP7
  common_sram_env #(
      .WORDS      (64),
      .WIDTH      (512),
      .SEED_OFFSET(13),
      .TEST_NAME  (TEST_NAME)
  ) u_env_shallow (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[4]),
      .goals_met  (goals_met[4])
  );

  // Write buffer shape, fewer words than the shallow macro
  common_sram_env #(
      .WORDS      (16),
      .WIDTH      (512),
      .SEED_OFFSET(17),
      .TEST_NAME  (TEST_NAME)
  ) u_env_partial (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[5]),
      .goals_met  (goals_met[5])
  );

  // Medium depth with spare bits
  common_sram_env #(
      .WORDS      (200),
      .WIDTH      (300),
      .SEED_OFFSET(19),
      .TEST_NAME  (TEST_NAME)
  ) u_env_medium (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_checks(read_checks[6]),
      .goals_met  (goals_met[6])
  );

  // ----------------------------------------------------------------------------
  // Clock and watchdog
  // ----------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST %s FAIL: watchdog expired", TEST_NAME);
    $fatal(1);
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;

    // Resets at random points of the traffic, asserted away from the edge
    for (int pulse = 0; pulse < 6; pulse++) begin
      repeat ($urandom_range(500, 3000)) @(negedge clk);
      if ($urandom_range(0, 1) == 1) begin
        #2 rst_n = 1'b0;
      end else begin
        @(posedge clk);
        #1 rst_n = 1'b0;
      end
      repeat ($urandom_range(1, 4)) @(negedge clk);
      #2 rst_n = 1'b1;
    end

    repeat (Cycles) @(negedge clk);

    for (int env = 0; env < int'(EnvCount); env++) begin
      if (read_checks[env] < MinChecks) begin
        $display("TEST %s FAIL: env %0d checked only %0d reads", TEST_NAME, env, read_checks[env]);
        $fatal(1);
      end
    end
    if (goals_met != '1) begin
      $display("TEST %s FAIL: stimulus goals missed (%b)", TEST_NAME, goals_met);
      $fatal(1);
    end

    $display("TEST %s PASS", TEST_NAME);
    $finish;
  end

endmodule
