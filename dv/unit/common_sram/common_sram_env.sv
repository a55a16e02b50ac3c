// ============================================================================
// common_sram_env.sv
// One scn_sram_sp instance with its driver and scoreboard
// ============================================================================

module common_sram_env #(
    parameter int unsigned WORDS       = 2048,
    parameter int unsigned WIDTH       = 128,
    parameter int unsigned SEED_OFFSET = 0,
    parameter string       TEST_NAME   = "common_sram"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned read_checks,
    output logic        goals_met
);

  localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned HotWords = 24;

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  scn_sram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // ----------------------------------------------------------------------------
  // Scoreboard state
  // ----------------------------------------------------------------------------

  logic [WIDTH-1:0] shadow         [int unsigned];
  logic [WIDTH-1:0] rdata_expected;
  bit               rdata_known;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: sram %0dx%0d: %s", TEST_NAME, WORDS, WIDTH, reason);
    $fatal(1);
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < int'(WIDTH); bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // ----------------------------------------------------------------------------
  // Driver and checks
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned hot                [HotWords];
    int unsigned access_percent;
    int unsigned write_percent;
    int unsigned since_release;
    int unsigned reset_seen;
    int unsigned reset_writes;
    int unsigned first_cycle_checks;
    int unsigned write_read_checks;
    bit          access;
    bit          was_write;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + SEED_OFFSET);

    // Hot addresses include both ends of the array
    hot[0] = 0;
    hot[1] = WORDS - 1;
    for (int i = 2; i < int'(HotWords); i++) hot[i] = $urandom_range(0, WORDS - 1);

    ce                 = 1'b0;
    we                 = 1'b0;
    addr               = '0;
    wdata              = '0;
    read_checks        = 0;
    goals_met          = 1'b0;
    rdata_known        = 1'b0;
    access_percent     = 0;
    write_percent      = 0;
    since_release      = 0;
    reset_seen         = 0;
    reset_writes       = 0;
    first_cycle_checks = 0;
    write_read_checks  = 0;
    was_write          = 1'b0;

    forever begin
      @(negedge clk);

      if ($urandom_range(0, 149) == 0 || access_percent == 0) begin
        access_percent = $urandom_range(1, 4) * 25;
        write_percent  = $urandom_range(1, 3) * 25;
      end

      ce = ($urandom_range(1, 100) <= access_percent);
      we = ($urandom_range(1, 100) <= write_percent);
      addr = ($urandom_range(0, 4) == 0) ? AddrWidth'($urandom_range(0, WORDS - 1)) :
          AddrWidth'(hot[$urandom_range(0, HotWords-1)]);
      wdata = random_word();

      // Writes offered during reset must be dropped, and the first cycle
      // after reset carries an access
      if (!rst_n || since_release == 0) begin
        ce   = 1'b1;
        we   = !rst_n || ($urandom_range(0, 1) == 1);
        addr = AddrWidth'(hot[$urandom_range(0, HotWords-1)]);
      end

      #1;
      if (rdata_known) begin
        if (rdata !== rdata_expected) begin
          fail($sformatf("rdata %h, expected %h", rdata, rdata_expected));
        end
        read_checks++;
        if (since_release == 1) first_cycle_checks++;
        if (was_write) write_read_checks++;
      end

      @(posedge clk);
      access = ce && rst_n;
      if (!rst_n) begin
        since_release = 0;
        reset_seen++;
        if (ce && we) reset_writes++;
      end else begin
        since_release++;
      end

      // A write also returns the old word
      if (access) begin
        rdata_known = shadow.exists(32'(addr));
        if (rdata_known) rdata_expected = shadow[32'(addr)];
        if (we) shadow[32'(addr)] = wdata;
        was_write = we;
      end

      goals_met = (reset_seen > 0) && (reset_writes > 0) && (first_cycle_checks > 0) &&
          (write_read_checks > 0);
    end
  end

endmodule
