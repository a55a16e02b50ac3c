// ============================================================================
// scn_host_if_axi.sv
// AXI4-Lite slave channels of the host interface
// ============================================================================

module scn_host_if_axi
  import scn_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 4
) (
    input logic clk,
    input logic rst_n,

    // Host port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [HostAddrW-1:0] s_axil_awaddr,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [HostDataW-1:0] s_axil_wdata,
    input  logic [HostStrbW-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [HostAddrW-1:0] s_axil_araddr,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [HostDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Register file
    output logic                 axi_reg_wr_valid,
    output logic [HostAddrW-1:0] axi_reg_wr_addr,
    output logic [HostDataW-1:0] axi_reg_wr_data,
    output logic [HostStrbW-1:0] axi_reg_wr_strb,
    input  logic [          1:0] reg_axi_wr_resp,
    output logic                 axi_reg_rd_valid,
    output logic [HostAddrW-1:0] axi_reg_rd_addr,
    input  logic                 reg_axi_rd_done,
    input  logic [HostDataW-1:0] reg_axi_rd_data,
    input  logic [          1:0] reg_axi_rd_resp
);

  localparam int unsigned SettleW = $clog2(SETTLE_CYCLES + 1);

  // ----------------------------------------------------------------------------
  // Write address and data slots
  // ----------------------------------------------------------------------------

  logic                 aw_ready_q;
  logic                 aw_full_q;
  logic                 aw_full_d;
  logic [HostAddrW-1:0] aw_addr_q;
  logic                 w_ready_q;
  logic                 w_full_q;
  logic                 w_full_d;
  logic [HostDataW-1:0] w_data_q;
  logic [HostStrbW-1:0] w_strb_q;
  logic                 b_valid_q;
  logic [          1:0] b_resp_q;
  logic                 aw_accept;
  logic                 w_accept;
  logic                 b_accept;
  logic                 write_exec;
  logic                 write_waiting;

  logic [  SettleW-1:0] settle_q;
  logic                 settle_done;

  assign aw_accept = s_axil_awvalid & aw_ready_q;
  assign w_accept  = s_axil_wvalid & w_ready_q;
  assign b_accept  = b_valid_q & s_axil_bready;

  logic rd_busy_q;
  logic read_first_q;

  // A write waits for the data of a read sampled before it, and for a read
  // that was waiting when the write completed
  assign settle_done   = (settle_q == '0);
  assign write_waiting = aw_full_q & w_full_q & ~b_valid_q;
  assign write_exec    = write_waiting & settle_done & ~rd_busy_q & ~read_first_q;

  // Both slots stay full until the response is taken, so one write at a time
  assign aw_full_d     = (aw_full_q & ~b_accept) | aw_accept;
  assign w_full_d      = (w_full_q & ~b_accept) | w_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q  <= 1'b0;
      w_full_q   <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      aw_full_q  <= aw_full_d;
      w_full_q   <= w_full_d;
      aw_ready_q <= ~aw_full_d;
      w_ready_q  <= ~w_full_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
    end else if (aw_accept) begin
      aw_addr_q <= s_axil_awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (w_accept) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // ----------------------------------------------------------------------------
  // Write response
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (write_exec | b_accept) begin
      b_valid_q <= write_exec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_resp_q <= AxiRespOkay;
    end else if (write_exec) begin
      b_resp_q <= reg_axi_wr_resp;
    end
  end

  // ----------------------------------------------------------------------------
  // Settling time after a write
  // ----------------------------------------------------------------------------

  // Every write is followed by SETTLE_CYCLES cycles in which no other access
  // is executed. Side effects that other units return to this unit (ring
  // pointers, context state) are visible by then, so a later access sees them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (write_exec) begin
      settle_q <= SettleW'(SETTLE_CYCLES);
    end else if (!settle_done) begin
      settle_q <= settle_q - SettleW'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Read address slot
  // ----------------------------------------------------------------------------

  logic                 ar_ready_q;
  logic                 ar_full_q;
  logic                 ar_full_d;
  logic [HostAddrW-1:0] ar_addr_q;
  logic                 r_valid_q;
  logic [HostDataW-1:0] r_data_q;
  logic [          1:0] r_resp_q;
  logic                 ar_accept;
  logic                 r_accept;
  logic                 read_sample;

  logic                 read_waiting;
  logic                 write_complete_d;
  logic                 read_first_set;

  assign ar_accept   = s_axil_arvalid & ar_ready_q;
  assign r_accept    = r_valid_q & s_axil_rready;
  assign ar_full_d   = (ar_full_q & ~r_accept) | ar_accept;

  // A write complete by the cycle of the read's address goes first, so a
  // read and a write accepted in the same cycle return the written value.
  // A write that completes while the read waits goes after it.
  assign read_sample = read_waiting & settle_done & (read_first_q | ~write_waiting);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      ar_full_q  <= ar_full_d;
      ar_ready_q <= ~ar_full_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
    end else if (ar_accept) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // ----------------------------------------------------------------------------
  // Read and write order
  // ----------------------------------------------------------------------------

  // A read goes first when no write was complete by the cycle of its address,
  // or once the write that was has been applied
  assign write_complete_d = aw_full_d & w_full_d & ~(b_valid_q & ~b_accept) & ~write_exec;
  assign read_waiting     = ar_full_q & ~rd_busy_q & ~r_valid_q;
  assign read_first_set   = (ar_accept & ~write_complete_d) | (read_waiting & write_exec);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_first_q <= 1'b0;
    end else if (read_first_set | read_sample) begin
      read_first_q <= read_first_set;
    end
  end

  // ----------------------------------------------------------------------------
  // Read data
  // ----------------------------------------------------------------------------

  // The register file answers a sampled read after one cycle, or after the
  // fault unit's read port for the syndrome and counter words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
    end else if (read_sample | reg_axi_rd_done) begin
      rd_busy_q <= read_sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (reg_axi_rd_done | r_accept) begin
      r_valid_q <= reg_axi_rd_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_data_q <= '0;
      r_resp_q <= AxiRespOkay;
    end else if (reg_axi_rd_done) begin
      r_data_q <= reg_axi_rd_data;
      r_resp_q <= reg_axi_rd_resp;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  assign s_axil_awready   = aw_ready_q;
  assign s_axil_wready    = w_ready_q;
  assign s_axil_bvalid    = b_valid_q;
  assign s_axil_bresp     = b_resp_q;
  assign s_axil_arready   = ar_ready_q;
  assign s_axil_rvalid    = r_valid_q;
  assign s_axil_rdata     = r_data_q;
  assign s_axil_rresp     = r_resp_q;

  assign axi_reg_wr_valid = write_exec;
  assign axi_reg_wr_addr  = aw_addr_q;
  assign axi_reg_wr_data  = w_data_q;
  assign axi_reg_wr_strb  = w_strb_q;
  assign axi_reg_rd_valid = read_sample;
  assign axi_reg_rd_addr  = ar_addr_q;

endmodule
