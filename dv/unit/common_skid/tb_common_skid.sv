// ============================================================================
// tb_common_skid.sv
// Random traffic test of scn_skid
// ============================================================================

module tb_common_skid;

  localparam string TestName = "common_skid";
  localparam int unsigned Width = 24;
  localparam int unsigned Depth = 2;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 40000;
  localparam int unsigned MinPops = 5000;
  localparam int unsigned MinStreak = 64;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;

  scn_skid #(
      .WIDTH(Width)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // ----------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ----------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s", TestName, reason);
    $fatal(1);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail("watchdog expired");
  end

  // Resets at random points of the traffic, asserted away from the edge
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + 7);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
    for (int pulse = 0; pulse < 6; pulse++) begin
      repeat ($urandom_range(500, 2500)) @(negedge clk);
      if ($urandom_range(0, 1) == 1) begin
        #2 rst_n = 1'b0;
      end else begin
        @(posedge clk);
        #1 rst_n = 1'b0;
      end
      repeat ($urandom_range(1, 4)) @(negedge clk);
      #2 rst_n = 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Driver and scoreboard
  // ----------------------------------------------------------------------------

  logic        [Width-1:0] expected      [$];
  bit                      ready_armed;
  bit                      held;
  int unsigned             since_release;

  task automatic model_reset();
    expected.delete();
    ready_armed   = 1'b0;
    held          = 1'b0;
    since_release = 0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned push_percent;
    int unsigned pop_percent;
    int unsigned pop_count;
    int unsigned streak;
    int unsigned best_streak;
    int unsigned skid_full_seen;
    int unsigned reset_seen;
    int unsigned first_cycle_push;
    bit          push;
    bit          pop;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    in_valid         = 1'b0;
    in_data          = '0;
    out_ready        = 1'b0;
    push_percent     = 0;
    pop_percent      = 0;
    pop_count        = 0;
    streak           = 0;
    best_streak      = 0;
    skid_full_seen   = 0;
    reset_seen       = 0;
    first_cycle_push = 0;
    model_reset();

    repeat (Cycles) begin
      @(negedge clk);

      // Traffic mix changes every 200 cycles, with full-rate phases
      if ($urandom_range(0, 199) == 0 || push_percent == 0) begin
        push_percent = $urandom_range(1, 4) * 25;
        pop_percent  = $urandom_range(1, 4) * 25;
      end

      if (!held) begin
        in_valid = ($urandom_range(1, 100) <= push_percent);
        in_data  = Width'($urandom);
      end
      out_ready = ($urandom_range(1, 100) <= pop_percent);

      // Offer during reset and in the first cycles after it ends
      if (!rst_n || since_release < 2) begin
        in_valid  = 1'b1;
        out_ready = 1'b1;
      end

      #1;
      push = 1'b0;
      pop  = 1'b0;
      if (!rst_n) begin
        if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("ready or valid high in reset");
        model_reset();
      end else begin
        if (in_ready !== (ready_armed && expected.size() < Depth)) begin
          fail($sformatf("in_ready %b with %0d held", in_ready, expected.size()));
        end
        if (out_valid !== (expected.size() != 0)) begin
          fail($sformatf("out_valid %b with %0d held", out_valid, expected.size()));
        end
        if (out_valid && out_data !== expected[0]) begin
          fail($sformatf("out_data %h, expected %h", out_data, expected[0]));
        end
        push = in_valid && in_ready;
        pop  = out_valid && out_ready;
        if (expected.size() == Depth) skid_full_seen++;
        if (push && since_release == 1) first_cycle_push++;
      end

      // Full throughput means a transfer on both sides every cycle
      streak = (push && pop) ? streak + 1 : 0;
      if (streak > best_streak) best_streak = streak;

      @(posedge clk);
      if (!rst_n) begin
        model_reset();
        reset_seen++;
      end else begin
        if (pop) begin
          void'(expected.pop_front());
          pop_count++;
        end
        if (push) expected.push_back(in_data);
        held        = in_valid && !push;
        ready_armed = 1'b1;
        since_release++;
      end
    end

    if (pop_count < MinPops) fail($sformatf("only %0d words moved", pop_count));
    if (best_streak < MinStreak) fail($sformatf("longest full-rate run %0d cycles", best_streak));
    if (skid_full_seen == 0) fail("skid entry never used");
    if (reset_seen == 0) fail("no reset under traffic");
    if (first_cycle_push == 0) fail("no access right after reset");

    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
