// ============================================================================
// common_fifo_env.sv
// One scn_fifo instance with its driver and scoreboard
// ============================================================================

module common_fifo_env #(
    parameter int unsigned WIDTH       = 16,
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned AFULL_LEVEL = DEPTH,
    parameter int unsigned SEED_OFFSET = 0,
    parameter string       TEST_NAME   = "common_fifo"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned pop_count,
    output logic        goals_met
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;
  logic                   almost_full;

  scn_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .AFULL_LEVEL(AFULL_LEVEL)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .count      (count),
      .almost_full(almost_full)
  );

  // ----------------------------------------------------------------------------
  // Scoreboard state
  // ----------------------------------------------------------------------------

  logic        [WIDTH-1:0] expected         [$];
  bit                      ready_armed;
  bit                      held;
  int unsigned             since_release;
  int unsigned             full_seen;
  int unsigned             stall_seen;
  int unsigned             reset_seen;
  int unsigned             first_cycle_push;
  int unsigned             push_percent;
  int unsigned             pop_percent;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: fifo %0dx%0d: %s", TEST_NAME, DEPTH, WIDTH, reason);
    $fatal(1);
  endtask

  task automatic model_reset();
    expected.delete();
    ready_armed   = 1'b0;
    held          = 1'b0;
    since_release = 0;
  endtask

  // ----------------------------------------------------------------------------
  // Driver and checks
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    bit push;
    bit pop;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + SEED_OFFSET);

    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pop_count = 0;
    goals_met = 1'b0;
    full_seen = 0;
    stall_seen = 0;
    reset_seen = 0;
    first_cycle_push = 0;
    model_reset();

    forever begin
      @(negedge clk);

      // Traffic mix changes every 200 cycles
      if ($urandom_range(0, 199) == 0 || push_percent == 0) begin
        push_percent = $urandom_range(1, 4) * 25;
        pop_percent  = $urandom_range(1, 4) * 25;
      end

      // Hold an offer that was not taken
      if (!held) begin
        in_valid = ($urandom_range(1, 100) <= push_percent);
        in_data  = WIDTH'({$urandom, $urandom});
      end
      out_ready = ($urandom_range(1, 100) <= pop_percent);

      // Offer during reset and in the first cycles after it ends
      if (!rst_n || since_release < 2) begin
        in_valid  = 1'b1;
        out_ready = 1'b1;
      end

      #1;
      if (!rst_n) begin
        if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("ready or valid high in reset");
        model_reset();
        push = 1'b0;
        pop  = 1'b0;
      end else begin
        if (in_ready !== (ready_armed && expected.size() < DEPTH)) begin
          fail($sformatf("in_ready %b with %0d held", in_ready, expected.size()));
        end
        if (out_valid !== (expected.size() != 0)) begin
          fail($sformatf("out_valid %b with %0d held", out_valid, expected.size()));
        end
        if (count !== COUNT_WIDTH'(expected.size())) begin
          fail($sformatf("count %0d, expected %0d", count, expected.size()));
        end
        if (almost_full !== (expected.size() >= AFULL_LEVEL)) begin
          fail($sformatf("almost_full %b with %0d held", almost_full, expected.size()));
        end
        if (out_valid && out_data !== expected[0]) begin
          fail($sformatf("out_data %h, expected %h", out_data, expected[0]));
        end
        push = in_valid && in_ready;
        pop  = out_valid && out_ready;
        if (expected.size() == DEPTH) full_seen++;
        if (out_valid && !out_ready) stall_seen++;
        if (push && since_release == 1) first_cycle_push++;
      end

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

      goals_met = (full_seen > 0) && (stall_seen > 0) && (reset_seen > 0) && (first_cycle_push > 0);
    end
  end

endmodule
