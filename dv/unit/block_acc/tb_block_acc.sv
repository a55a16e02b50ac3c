// ============================================================================
// tb_block_acc.sv
// Block accumulator group test against reference vectors
// ============================================================================

module tb_block_acc;
  import scn_pkg::*;
  import scn_mac_pkg::*;

  // ----------------------------------------------------------------------------
  // Settings
  // ----------------------------------------------------------------------------

  localparam int unsigned Group = PeGroup;
  localparam int unsigned KindBeat = 0;
  localparam int unsigned KindReset = 1;
  localparam int unsigned KindEnd = 2;
  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned MaxDropped = 2;
  localparam int unsigned DrainWait = 48;

  typedef struct {
    logic        check;
    logic [31:0] expect_bits;
    logic        restore;
    logic [31:0] restore_bits;
  } exchange_t;

  typedef struct packed {
    logic [31:0] a_data;
    logic [31:0] b_data;
    logic [31:0] a_scale;
    logic [31:0] b_scale;
    logic [63:0] b_sig;
    logic [31:0] b_exp;
    logic [31:0] expect_bits;
    logic [31:0] restore_bits;
  } column_t;

  typedef struct packed {
    logic [31:0]         ctl;
    column_t [Group-1:0] column;
  } line_t;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------

  logic                          clk;
  logic                          rst_n;
  scn_a_lane_t [Group-1:0]       a_lane;
  scn_b_lane_t [Group-1:0]       b_lane;
  logic        [Group-1:0][31:0] active_q;
  logic        [Group-1:0]       bacc_pe_acc_valid;
  logic        [Group-1:0][31:0] bacc_pe_acc;
  logic        [Group-1:0]       bacc_pe_exchange;
  logic        [Group-1:0]       bacc_pe_restore;
  logic        [Group-1:0][31:0] bacc_pe_final;
  logic        [Group-1:0]       span_valid;
  scn_span_t   [Group-1:0]       span;
  logic        [Group-1:0]       tag_valid;
  logic        [Group-1:0]       path_acc_valid;
  logic        [     31:0]       path_acc;
  logic        [Group-1:0]       path_exchange;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar pe = 0; pe < Group; pe++) begin : g_pe
    scn_block_acc dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .pe_bacc_a_p1        (a_lane[pe]),
        .pe_bacc_b_p1        (b_lane[pe]),
        .pe_bacc_acc         (active_q[pe]),
        .bacc_path_span_valid(span_valid[pe]),
        .bacc_path_span      (span[pe]),
        .bacc_path_tag_valid (tag_valid[pe]),
        .path_bacc_acc_valid (path_acc_valid[pe]),
        .path_bacc_acc       (path_acc),
        .path_bacc_exchange  (path_exchange[pe]),
        .bacc_pe_acc_valid   (bacc_pe_acc_valid[pe]),
        .bacc_pe_acc         (bacc_pe_acc[pe]),
        .bacc_pe_exchange    (bacc_pe_exchange[pe]),
        .bacc_pe_restore     (bacc_pe_restore[pe]),
        .bacc_pe_final       (bacc_pe_final[pe])
    );
  end

  scn_block_acc_path #(
      .GROUP(Group)
  ) dut_path (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bacc_path_span_valid(span_valid),
      .bacc_path_span      (span),
      .bacc_path_tag_valid (tag_valid),
      .pe_path_acc         (active_q),
      .path_bacc_acc_valid (path_acc_valid),
      .path_bacc_acc       (path_acc),
      .path_bacc_exchange  (path_exchange)
  );

  // ----------------------------------------------------------------------------
  // Failure
  // ----------------------------------------------------------------------------

  task automatic fail(input string reason);
    $display("TEST block_acc FAIL: %s", reason);
    $fatal(1, reason);
  endtask

  // ----------------------------------------------------------------------------
  // Accumulator registers and result check
  // ----------------------------------------------------------------------------

  // The testbench holds each PE's active accumulator as the PE does and
  // checks the value that each exchange moves out.
  exchange_t   pending          [Group][$];
  int unsigned checked;
  int unsigned dropped;
  int unsigned cycles;
  int unsigned same_cycle_spans;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles) begin
      fail("watchdog expired");
    end
    if ($countones(span_valid) > 1) begin
      same_cycle_spans <= same_cycle_spans + 1;
    end
    for (int pe = 0; pe < Group; pe++) begin
      if (!rst_n) begin
        active_q[pe] <= $urandom();
      end else begin
        if (bacc_pe_exchange[pe] && bacc_pe_acc_valid[pe]) begin
          fail($sformatf("PE %0d: exchange and accumulator update in one cycle", pe));
        end
        if (bacc_pe_exchange[pe]) begin
          exchange_t entry;
          if (pending[pe].size() == 0) begin
            fail($sformatf("PE %0d: exchange without a boundary", pe));
          end
          entry = pending[pe].pop_front();
          if (bacc_pe_restore[pe] !== entry.restore) begin
            fail($sformatf(
                 "PE %0d: restore flag %0b, expected %0b", pe, bacc_pe_restore[pe], entry.restore));
          end
          if (entry.check) begin
            if (bacc_pe_final[pe] !== entry.expect_bits) begin
              fail($sformatf(
                   "PE %0d block %0d: result %08h, expected %08h",
                   pe,
                   checked,
                   bacc_pe_final[pe],
                   entry.expect_bits
                   ));
            end
            checked <= checked + 1;
          end
          active_q[pe] <= entry.restore ? entry.restore_bits : 32'h0;
        end else if (bacc_pe_acc_valid[pe]) begin
          active_q[pe] <= bacc_pe_acc[pe];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  // PE j sees each line j cycles after PE 0, as the skew of an array row
  // gives it.
  line_t history[Group];

  function automatic line_t idle_line();
    return '0;
  endfunction

  task automatic drive(input line_t line);
    for (int pe = Group - 1; pe > 0; pe--) begin
      history[pe] = history[pe-1];
    end
    history[0] = line;
    for (int pe = 0; pe < Group; pe++) begin
      logic    [31:0] ctl;
      column_t        column;
      ctl    = history[pe].ctl;
      column = history[pe].column[pe];
      a_lane[pe]            <= '0;
      a_lane[pe].valid      <= ctl[0];
      a_lane[pe].span_start <= ctl[1];
      a_lane[pe].half_start <= ctl[13];
      a_lane[pe].boundary   <= ctl[2];
      a_lane[pe].restore    <= ctl[3];
      a_lane[pe].fmt        <= scn_elem_fmt_e'(ctl[7:5]);
      a_lane[pe].scale_mode <= scn_scale_mode_e'(ctl[12:11]);
      a_lane[pe].data       <= 16'(column.a_data);
      a_lane[pe].scale      <= 8'(column.a_scale);
      b_lane[pe]            <= '0;
      b_lane[pe].valid      <= ctl[0];
      b_lane[pe].span_start <= ctl[1];
      b_lane[pe].half_start <= ctl[13];
      b_lane[pe].boundary   <= ctl[2];
      b_lane[pe].fmt        <= scn_elem_fmt_e'(ctl[10:8]);
      b_lane[pe].scale_mode <= scn_scale_mode_e'(ctl[12:11]);
      b_lane[pe].data       <= 16'(column.b_data);
      b_lane[pe].scale      <= 8'(column.b_scale);
      b_lane[pe].scale_sign <= ctl[14];
      b_lane[pe].scale_nan  <= ctl[15];
      b_lane[pe].scale_exp  <= 11'(column.b_exp);
      b_lane[pe].scale_sig  <= 52'(column.b_sig);
      if (ctl[2]) begin
        pending[pe].push_back('{ctl[4], column.expect_bits, ctl[3], column.restore_bits});
      end
    end
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n <= 1'b0;
    for (int pe = 0; pe < Group; pe++) begin
      history[pe] = idle_line();
    end
    a_lane <= '0;
    b_lane <= '0;
    repeat (length) @(posedge clk);
    for (int pe = 0; pe < Group; pe++) begin
      dropped += pending[pe].size();
      if (pending[pe].size() > MaxDropped) begin
        fail($sformatf("PE %0d: %0d exchanges lost in reset", pe, pending[pe].size()));
      end
      pending[pe].delete();
    end
    rst_n <= 1'b1;
  endtask

  initial begin
    string       path;
    int          file;
    int          fields;
    int unsigned columns;
    int unsigned kind;
    line_t       line;
    int unsigned beats;

    checked          = 0;
    dropped          = 0;
    cycles           = 0;
    same_cycle_spans = 0;
    beats            = 0;
    rst_n            = 1'b0;
    a_lane           = '0;
    b_lane           = '0;
    for (int pe = 0; pe < Group; pe++) begin
      history[pe] = idle_line();
    end
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors file given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
    end
    if ($fscanf(file, "%d\n", columns) != 1 || columns != Group) begin
      fail($sformatf("vectors are for %0d columns, the group has %0d", columns, Group));
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      line   = '0;
      fields = $fscanf(file, "%h %h", kind, line.ctl);
      for (int column = 0; column < Group; column++) begin
        int unsigned        a_data;
        int unsigned        b_data;
        int unsigned        a_scale;
        int unsigned        b_scale;
        logic        [63:0] b_sig;
        int unsigned        b_exp;
        int unsigned        expect_bits;
        int unsigned        restore_bits;
        fields += $fscanf(
            file,
            "%h %h %h %h %h %h %h %h",
            a_data,
            b_data,
            a_scale,
            b_scale,
            b_sig,
            b_exp,
            expect_bits,
            restore_bits
        );
        line.column[column] = '{
            a_data,
            b_data,
            a_scale,
            b_scale,
            b_sig,
            b_exp,
            expect_bits,
            restore_bits
        };
      end
      if (fields != 2 + 8 * Group) begin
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
      drive(line);
      beats++;
      @(posedge clk);
    end

    repeat (DrainWait + Group) begin
      drive(idle_line());
      @(posedge clk);
    end
    $fclose(file);
    for (int pe = 0; pe < Group; pe++) begin
      if (pending[pe].size() != 0) begin
        fail($sformatf("PE %0d: %0d exchanges never happened", pe, pending[pe].size()));
      end
    end
    if (checked == 0) begin
      fail("no block was checked");
    end
    $display("checked %0d blocks in %0d PEs over %0d cycles, %0d dropped by reset", checked, Group,
             beats, dropped);
    $display("TEST block_acc PASS");
    $finish;
  end

endmodule
