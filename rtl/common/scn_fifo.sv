// ============================================================================
// scn_fifo.sv
// Synchronous FIFO with registered flags
// ============================================================================

module scn_fifo #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 4,
    parameter  int unsigned AFULL_LEVEL = DEPTH,
    localparam int unsigned PTR_WIDTH   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count,
    output logic                   almost_full
);

  // ----------------------------------------------------------------------------
  // Parameter checks
  // ----------------------------------------------------------------------------

  // Flop storage only. Anything larger belongs in a RAM macro, which the
  // layout flow requires for arrays past this size.
  localparam int unsigned MaxFlopBits = 4096;

  if (DEPTH < 1) begin : g_depth_check
    $error("scn_fifo: DEPTH must be at least 1");
  end

  if (WIDTH * DEPTH > MaxFlopBits) begin : g_size_check
    $error("scn_fifo: %0d x %0d bits exceeds the flop storage limit", DEPTH, WIDTH);
  end

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------

  localparam logic [PTR_WIDTH-1:0] LastEntry = PTR_WIDTH'(DEPTH - 1);

  logic                   in_ready_q;
  logic                   out_valid_q;
  logic                   almost_full_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [COUNT_WIDTH-1:0] count_d;
  logic [  PTR_WIDTH-1:0] write_ptr_q;
  logic [  PTR_WIDTH-1:0] read_ptr_q;
  logic                   push;
  logic                   pop;

  assign push = in_valid & in_ready_q;
  assign pop  = out_valid_q & out_ready;

  always_comb begin
    count_d = count_q;
    if (push & ~pop) begin
      count_d = count_q + COUNT_WIDTH'(1);
    end else if (pop & ~push) begin
      count_d = count_q - COUNT_WIDTH'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Pointers and count
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + PTR_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + PTR_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push ^ pop) begin
      count_q <= count_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Registered flags
  // ----------------------------------------------------------------------------

  // in_ready stays low for one cycle after reset, so nothing is accepted
  // while the FIFO is held in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q    <= 1'b0;
      out_valid_q   <= 1'b0;
      almost_full_q <= 1'b0;
    end else begin
      in_ready_q    <= (count_d != COUNT_WIDTH'(DEPTH));
      out_valid_q   <= (count_d != '0);
      almost_full_q <= (count_d >= COUNT_WIDTH'(AFULL_LEVEL));
    end
  end

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------

  logic [WIDTH-1:0] storage_q[DEPTH];

  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  assign in_ready    = in_ready_q;
  assign out_valid   = out_valid_q;
  assign out_data    = storage_q[read_ptr_q];
  assign count       = count_q;
  assign almost_full = almost_full_q;

endmodule
