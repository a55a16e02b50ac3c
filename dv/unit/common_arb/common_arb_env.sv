// ============================================================================
// common_arb_env.sv
// One arbiter instance with its driver and reference model
// ============================================================================

module common_arb_env #(
    parameter int unsigned N           = 4,
    parameter bit          PRIORITY    = 1'b0,
    parameter int unsigned SEED_OFFSET = 0,
    parameter string       TEST_NAME   = "common_arb"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned accept_count,
    output logic        goals_met
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic [         N-1:0] req;
  logic [         N-1:0] req_high;
  logic                  grant_accept;
  logic [         N-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic                  grant_valid;

  if (PRIORITY) begin : g_prio
    scn_prio_rr_arb #(
        .N(N)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (req),
        .req_high    (req_high),
        .grant_accept(grant_accept),
        .grant       (grant),
        .grant_index (grant_index),
        .grant_valid (grant_valid)
    );
  end else begin : g_plain
    scn_rr_arb #(
        .N(N)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (req),
        .grant_accept(grant_accept),
        .grant       (grant),
        .grant_index (grant_index),
        .grant_valid (grant_valid)
    );
  end

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------

  // Next requester at or after the class pointer, cyclically; -1 when none
  function automatic int pick(input logic [N-1:0] candidates, input int unsigned pointer);
    for (int step = 0; step < int'(N); step++) begin
      int unsigned position = (pointer + step) % N;
      if (candidates[position]) return int'(position);
    end
    return -1;
  endfunction

  int unsigned high_pointer;
  int unsigned low_pointer;

  task automatic fail(input string reason);
    $display("TEST %s FAIL: arbiter N=%0d prio=%0d: %s", TEST_NAME, N, PRIORITY, reason);
    $fatal(1);
  endtask

  // ----------------------------------------------------------------------------
  // Driver and checks
  // ----------------------------------------------------------------------------

  initial begin
    int unsigned         seed;
    int unsigned         density;
    int unsigned         accept_percent;
    int unsigned         since_release;
    int unsigned         reset_seen;
    int unsigned         first_cycle_grant;
    logic        [N-1:0] granted_once;
    logic        [N-1:0] high_req;
    logic        [N-1:0] low_req;
    int                  expected;
    bit                  high_class;
    bit                  accepted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + SEED_OFFSET);

    req               = '0;
    req_high          = '0;
    grant_accept      = 1'b0;
    accept_count      = 0;
    goals_met         = 1'b0;
    density           = 0;
    accept_percent    = 0;
    since_release     = 0;
    reset_seen        = 0;
    first_cycle_grant = 0;
    granted_once      = '0;
    high_pointer      = 0;
    low_pointer       = 0;
    accepted          = 1'b0;

    forever begin
      @(negedge clk);

      if ($urandom_range(0, 149) == 0 || density == 0) begin
        density        = $urandom_range(1, 4) * 25;
        accept_percent = $urandom_range(1, 4) * 25;
      end

      // Requests mostly stay up until accepted
      for (int i = 0; i < int'(N); i++) begin
        if (!(req[i] && !(accepted && expected == i) && $urandom_range(0, 9) != 0)) begin
          req[i] = ($urandom_range(1, 100) <= density);
        end
      end
      if ($urandom_range(0, 31) == 0) begin
        for (int i = 0; i < int'(N); i++) req_high[i] = $urandom_range(0, 3) == 0;
      end
      grant_accept = ($urandom_range(1, 100) <= accept_percent);

      // Offer during reset and in the first cycles after it ends
      if (!rst_n || since_release < 2) begin
        req          = '1;
        grant_accept = 1'b1;
      end

      #1;
      if (!rst_n) begin
        high_pointer = 0;
        low_pointer  = 0;
      end
      high_req   = PRIORITY ? (req & req_high) : '0;
      low_req    = PRIORITY ? (req & ~req_high) : req;
      high_class = (high_req != '0);
      expected   = high_class ? pick(high_req, high_pointer) : pick(low_req, low_pointer);

      if (grant_valid !== (req != '0))
        fail($sformatf("grant_valid %b for req %h", grant_valid, req));
      if (expected < 0) begin
        if (grant !== '0) fail($sformatf("grant %h with no request", grant));
      end else begin
        if (grant !== (N'(1) << expected)) begin
          fail($sformatf(
               "grant %h for req %h high %h, expected requester %0d (pointers %0d %0d, t=%0t)",
               grant,
               req,
               req_high,
               expected,
               high_pointer,
               low_pointer,
               $time
               ));
        end
        if (grant_index !== IndexWidth'(expected)) begin
          fail($sformatf("grant_index %0d, expected %0d", grant_index, expected));
        end
      end
      // Reset may be released before the edge, so the edge decides
      accepted = (expected >= 0) && grant_accept;

      @(posedge clk);
      if (!rst_n) begin
        high_pointer  = 0;
        low_pointer   = 0;
        accepted      = 1'b0;
        since_release = 0;
        reset_seen++;
      end else begin
        if (accepted) begin
          if (high_class) high_pointer = (expected + 1) % N;
          else low_pointer = (expected + 1) % N;
          granted_once[expected] = 1'b1;
          accept_count++;
          if (since_release == 0) first_cycle_grant++;
        end
        since_release++;
      end

      goals_met = (granted_once == '1) && (reset_seen > 0) && (first_cycle_grant > 0);
    end
  end

endmodule
