// ============================================================================
// scn_quant_delay.sv
// Delay line in two single-port RAM banks
// ============================================================================

module scn_quant_delay #(
    parameter int unsigned WIDTH = 1024,
    parameter int unsigned DEPTH = 20
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             quant_delay_enable,
    input  logic [WIDTH-1:0] quant_delay_data_s0,
    output logic [WIDTH-1:0] delay_quant_data_sn
);

  // Entries alternate between the banks, so the write of one advance and the
  // read of the entry due next always fall in different banks. An odd depth
  // adds one output register behind a RAM delay of DEPTH - 1.
  localparam bit OddDepth = (DEPTH % 2) == 1;
  localparam int unsigned RamDepth = OddDepth ? DEPTH - 1 : DEPTH;
  localparam int unsigned BankWords = RamDepth / 2;
  localparam int unsigned SlotW = (BankWords > 1) ? $clog2(BankWords) : 1;

  if (RamDepth < 2) begin : g_depth_check
    $error("scn_quant_delay: a depth of at least 2 is needed");
  end

  // ----------------------------------------------------------------------------
  // Bank pointers
  // ----------------------------------------------------------------------------

  logic             phase_q;
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] slot_next;

  assign slot_next = (slot_q == SlotW'(BankWords - 1)) ? '0 : slot_q + SlotW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      slot_q  <= '0;
    end else if (quant_delay_enable) begin
      phase_q <= !phase_q;
      if (phase_q) begin
        slot_q <= slot_next;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Banks
  // ----------------------------------------------------------------------------

  // In phase 1 the row due next sits one slot ahead in bank 0
  logic [      1:0][WIDTH-1:0] bank_rdata;
  logic [WIDTH-1:0]            ram_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic             bank_write;
    logic [SlotW-1:0] bank_addr;

    assign bank_write = phase_q == 1'(bank);
    assign bank_addr  = (bank_write || !phase_q) ? slot_q : slot_next;

    scn_sram_sp #(
        .WORDS(BankWords),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (quant_delay_enable),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(quant_delay_data_s0),
        .rdata(bank_rdata[bank])
    );
  end

  // The bank read by the last advance is the one not written then
  assign ram_data = bank_rdata[phase_q];

  // ----------------------------------------------------------------------------
  // Output
  // ----------------------------------------------------------------------------

  if (OddDepth) begin : g_odd
    logic [WIDTH-1:0] data_q;

    always_ff @(posedge clk) begin
      if (quant_delay_enable) begin
        data_q <= ram_data;
      end
    end

    assign delay_quant_data_sn = data_q;
  end else begin : g_even
    assign delay_quant_data_sn = ram_data;
  end

endmodule
