// ============================================================================
// tb_common_rst_sync.sv
// Random reset pulse test of scn_rst_sync
// ============================================================================

module tb_common_rst_sync;

  localparam string TestName = "common_rst_sync";
  localparam int unsigned Pulses = 2000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned ShortStages = 2;
  localparam int unsigned LongStages = 3;

  logic clk;
  logic rst_n;
  logic short_rst_sync_n;
  logic long_rst_sync_n;

  scn_rst_sync #(
      .STAGES(ShortStages)
  ) u_dut_short (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(short_rst_sync_n)
  );

  scn_rst_sync #(
      .STAGES(LongStages)
  ) u_dut_long (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(long_rst_sync_n)
  );

  task automatic fail(input string reason);
    $display("TEST %s FAIL: %s (t=%0t)", TestName, reason, $time);
    $fatal(1);
  endtask

  // ----------------------------------------------------------------------------
  // Clock and watchdog
  // ----------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    fail("watchdog expired");
  end

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------

  // Rising edges seen with the input released, counted from the last assert
  int unsigned edges_released;
  bit          started;

  initial begin
    edges_released = 0;
    started        = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        edges_released = 0;
        started        = 1'b1;
      end else if (clk && started) begin
        edges_released++;
      end
    end
  end

  // Compare a quarter nanosecond after every nanosecond step, never on an edge
  initial begin
    #0.25;
    forever begin
      #1;
      if (started) begin
        if (short_rst_sync_n !== (rst_n && edges_released >= ShortStages)) begin
          fail($sformatf("two-stage output %b after %0d edges", short_rst_sync_n, edges_released));
        end
        if (long_rst_sync_n !== (rst_n && edges_released >= LongStages)) begin
          fail($sformatf("three-stage output %b after %0d edges", long_rst_sync_n, edges_released));
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  // Pulses of every length from a fraction of a cycle up, placed anywhere
  // except on the rising edge itself
  task automatic wait_off_edge(input int unsigned tenths);
    real phase;
    #(tenths * 0.1);
    phase = $realtime - 10.0 * $floor($realtime / 10.0);
    if (phase >= 4.5 && phase <= 5.5) #1.5;
  endtask

  initial begin
    int unsigned seed;
    int unsigned glitches;
    int unsigned full_releases;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    glitches      = 0;
    full_releases = 0;

    rst_n         = 1'b1;
    #1 rst_n = 1'b0;

    for (int pulse = 0; pulse < int'(Pulses); pulse++) begin
      // Low time
      if ($urandom_range(0, 3) == 0) begin
        wait_off_edge($urandom_range(2, 9));
        glitches++;
      end else begin
        wait_off_edge($urandom_range(10, 400));
      end
      rst_n = 1'b1;

      // High time, sometimes shorter than the chain
      wait_off_edge($urandom_range(2, 600));
      if (edges_released >= LongStages) full_releases++;
      rst_n = 1'b0;
    end

    if (glitches == 0 || full_releases == 0) begin
      fail($sformatf("stimulus goals missed (%0d glitches, %0d releases)", glitches, full_releases
           ));
    end

    $display("TEST %s PASS", TestName);
    $finish;
  end

endmodule
