// ============================================================================
// tb_block_acc.sv
// Block accumulator test against reference vectors
// ============================================================================

module tb_block_acc;
  import scn_pkg::*;

  // ----------------------------------------------------------------------------
  // Settings
  // ----------------------------------------------------------------------------

  localparam int unsigned KindBeat = 0;
  localparam int unsigned KindReset = 1;
  localparam int unsigned KindEnd = 2;
  localparam int unsigned MaxCycles = 2_000_000;
  localparam int unsigned MaxDropped = 2;
  localparam int unsigned DrainWait = 40;

  typedef struct {
    logic        check;
    logic [31:0] expect_bits;
    logic        restore;
    logic [31:0] restore_bits;
  } exchange_t;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------

  logic               clk;
  logic               rst_n;
  scn_a_lane_t        a_lane;
  scn_b_lane_t        b_lane;
  logic        [31:0] active_q;
  logic               bacc_pe_acc_valid;
  logic        [31:0] bacc_pe_acc;
  logic               bacc_pe_exchange;
  logic               bacc_pe_restore;
  logic        [31:0] bacc_pe_final;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  scn_block_acc dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pe_bacc_a_p1     (a_lane),
      .pe_bacc_b_p1     (b_lane),
      .pe_bacc_acc      (active_q),
      .bacc_pe_acc_valid(bacc_pe_acc_valid),
      .bacc_pe_acc      (bacc_pe_acc),
      .bacc_pe_exchange (bacc_pe_exchange),
      .bacc_pe_restore  (bacc_pe_restore),
      .bacc_pe_final    (bacc_pe_final)
  );

  // ----------------------------------------------------------------------------
  // Failure
  // ----------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST block_acc FAIL: %s", reason);
    $fatal(1, reason);
  endtask

  // ----------------------------------------------------------------------------
  // Accumulator register and result check
  // ----------------------------------------------------------------------------

  // The testbench holds the active accumulator as the PE does and checks the
  // value that each exchange moves out.
  exchange_t   pending [$];
  int unsigned checked;
  int unsigned dropped;
  int unsigned cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) begin
      fail("watchdog expired");
    end
    if (!rst_n) begin
      active_q <= $urandom();
    end else begin
      if (bacc_pe_exchange && bacc_pe_acc_valid) begin
        fail("exchange and accumulator update in one cycle");
      end
      if (bacc_pe_exchange) begin
        exchange_t entry;
        if (pending.size() == 0) begin
          fail("exchange without a boundary");
        end
        entry = pending.pop_front();
        if (bacc_pe_restore !== entry.restore) begin
          fail($sformatf("restore flag %0b, expected %0b", bacc_pe_restore, entry.restore));
        end
        if (entry.check) begin
          if (bacc_pe_final !== entry.expect_bits) begin
            fail($sformatf(
                 "block %0d result %08h, expected %08h", checked, bacc_pe_final, entry.expect_bits
                 ));
          end
          checked <= checked + 1;
        end
        active_q <= entry.restore ? entry.restore_bits : 32'h0;
      end else if (bacc_pe_acc_valid) begin
        active_q <= bacc_pe_acc;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  task automatic idle_lanes();
    a_lane <= '0;
    b_lane <= '0;
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n <= 1'b0;
    idle_lanes();
    repeat (length) @(posedge clk);
    dropped += pending.size();
    if (pending.size() > MaxDropped) begin
      fail($sformatf("%0d exchanges lost in reset", pending.size()));
    end
    pending.delete();
    rst_n <= 1'b1;
  endtask

  initial begin
    string              path;
    int                 file;
    int                 fields;
    int unsigned        kind;
    int unsigned        ctl;
    int unsigned        a_data;
    int unsigned        b_data;
    int unsigned        a_scale;
    int unsigned        b_scale;
    logic        [63:0] b_sig;
    int unsigned        b_exp;
    int unsigned        expect_bits;
    int unsigned        restore_bits;
    int unsigned        beats;

    checked = 0;
    dropped = 0;
    cycles  = 0;
    beats   = 0;
    rst_n   = 1'b0;
    a_lane  = '0;
    b_lane  = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors file given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h\n",
          kind,
          ctl,
          a_data,
          b_data,
          a_scale,
          b_scale,
          b_sig,
          b_exp,
          expect_bits,
          restore_bits
      );
      if (fields != 10) begin
        fail("malformed vector line");
      end
      if (kind == KindEnd) begin
        break;
      end
      if (kind == KindReset) begin
        apply_reset(2 + $urandom_range(0, 3));
        continue;
      end
      if (kind != KindBeat) begin
        fail("unknown vector kind");
      end

      // Drive one beat
      a_lane.valid      <= ctl[0];
      a_lane.span_start <= ctl[1];
      a_lane.half_start <= ctl[13];
      a_lane.boundary   <= ctl[2];
      a_lane.restore    <= ctl[3];
      a_lane.fmt        <= scn_elem_fmt_e'(ctl[7:5]);
      a_lane.scale_mode <= scn_scale_mode_e'(ctl[12:11]);
      a_lane.data       <= 16'(a_data);
      a_lane.scale      <= 8'(a_scale);
      b_lane            <= '0;
      b_lane.valid      <= ctl[0];
      b_lane.span_start <= ctl[1];
      b_lane.half_start <= ctl[13];
      b_lane.boundary   <= ctl[2];
      b_lane.fmt        <= scn_elem_fmt_e'(ctl[10:8]);
      b_lane.scale_mode <= scn_scale_mode_e'(ctl[12:11]);
      b_lane.data       <= 16'(b_data);
      b_lane.scale      <= 8'(b_scale);
      b_lane.scale_sign <= ctl[14];
      b_lane.scale_nan  <= ctl[15];
      b_lane.scale_exp  <= 11'(b_exp);
      b_lane.scale_sig  <= 52'(b_sig);
      if (ctl[2]) begin
        pending.push_back('{ctl[4], expect_bits, ctl[3], restore_bits});
      end
      beats++;
      @(posedge clk);
    end

    idle_lanes();
    repeat (DrainWait) @(posedge clk);
    $fclose(file);
    if (pending.size() != 0) begin
      fail($sformatf("%0d exchanges never happened", pending.size()));
    end
    if (checked == 0) begin
      fail("no block was checked");
    end
    $display("checked %0d blocks over %0d cycles, %0d dropped by reset", checked, beats, dropped);
    $display("TEST block_acc PASS");
    $finish;
  end

endmodule
