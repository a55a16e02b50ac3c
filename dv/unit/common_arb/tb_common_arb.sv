// ============================================================================
// tb_common_arb.sv
// Random request test of the round-robin arbiters
// ============================================================================

module tb_common_arb;

  localparam string TestName = "common_arb";
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned EnvCount = 5;
  localparam int unsigned MinAccepts = 3000;

  logic                       clk;
  logic                       rst_n;
  int unsigned                accept_count[EnvCount];
  logic        [EnvCount-1:0] goals_met;

  // ----------------------------------------------------------------------------
  // Instances
  // ----------------------------------------------------------------------------

  common_arb_env #(
      .N          (1),
      .SEED_OFFSET(3),
      .TEST_NAME  (TestName)
  ) u_env_one (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_count(accept_count[0]),
      .goals_met   (goals_met[0])
  );

  common_arb_env #(
      .N          (5),
      .SEED_OFFSET(5),
      .TEST_NAME  (TestName)
  ) u_env_five (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_count(accept_count[1]),
      .goals_met   (goals_met[1])
  );

  common_arb_env #(
      .N          (64),
      .SEED_OFFSET(7),
      .TEST_NAME  (TestName)
  ) u_env_wide (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_count(accept_count[2]),
      .goals_met   (goals_met[2])
  );

  common_arb_env #(
      .N          (8),
      .PRIORITY   (1'b1),
      .SEED_OFFSET(11),
      .TEST_NAME  (TestName)
  ) u_env_prio (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_count(accept_count[3]),
      .goals_met   (goals_met[3])
  );

  common_arb_env #(
      .N          (33),
      .PRIORITY   (1'b1),
      .SEED_OFFSET(13),
      .TEST_NAME  (TestName)
  ) u_env_prio_wide (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept_count(accept_count[4]),
      .goals_met   (goals_met[4])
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
      if (accept_count[env] < MinAccepts) begin
        $display("TEST %s FAIL: env %0d accepted only %0d grants", TestName, env,
                 accept_count[env]);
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
