// ============================================================================
// tb_common_fifo.sv
// Random traffic test of scn_fifo
// ============================================================================

module tb_common_fifo;

  localparam string TestName = "common_fifo";
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned EnvCount = 4;
  localparam int unsigned MinPops = 2000;

  logic                       clk;
  logic                       rst_n;
  int unsigned                pop_count [EnvCount];
  logic        [EnvCount-1:0] goals_met;

  // ----------------------------------------------------------------------------
  // Instances
  // ----------------------------------------------------------------------------

  common_fifo_env #(
      .WIDTH      (16),
      .DEPTH      (4),
      .AFULL_LEVEL(3),
      .SEED_OFFSET(11),
      .TEST_NAME  (TestName)
  ) u_env_pow2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .pop_count(pop_count[0]),
      .goals_met(goals_met[0])
  );

  common_fifo_env #(
      .WIDTH      (9),
      .DEPTH      (5),
      .AFULL_LEVEL(2),
      .SEED_OFFSET(23),
      .TEST_NAME  (TestName)
  ) u_env_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .pop_count(pop_count[1]),
      .goals_met(goals_met[1])
  );

  common_fifo_env #(
      .WIDTH      (33),
      .DEPTH      (1),
      .SEED_OFFSET(37),
      .TEST_NAME  (TestName)
  ) u_env_single (
      .clk      (clk),
      .rst_n    (rst_n),
      .pop_count(pop_count[2]),
      .goals_met(goals_met[2])
  );

  common_fifo_env #(
      .WIDTH      (64),
      .DEPTH      (16),
      .AFULL_LEVEL(12),
      .SEED_OFFSET(41),
      .TEST_NAME  (TestName)
  ) u_env_deep (
      .clk      (clk),
      .rst_n    (rst_n),
      .pop_count(pop_count[3]),
      .goals_met(goals_met[3])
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
    $display("TEST %s FAIL: watchdog expired", TestName);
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
      if (pop_count[env] < MinPops) begin
        $display("TEST %s FAIL: env %0d moved only %0d words", TestName, env, pop_count[env]);
        $fatal(1);
      end
    end
    if (goals_met != '1) begin
      $display("TEST %s FAIL: stimulus goals missed (%b)", TestName, goals_met);
      $fatal(1);
    end

    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
