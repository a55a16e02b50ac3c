// ============================================================================
// scn_fault_ctr_rd.sv
// Addressed read port for syndromes and counters
// ============================================================================

module scn_fault_ctr_rd
  import scn_pkg::*;
  import scn_host_if_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input logic clk,
    input logic rst_n,

    // Request and answer
    input  logic                  host_fault_rd_valid,
    input  logic [      CtxW-1:0] host_fault_rd_ctx,
    input  logic [FaultWordW-1:0] host_fault_rd_word,
    output logic                  fault_host_rd_valid,
    output logic [ HostDataW-1:0] fault_host_rd_data,

    // Registers of the unit
    input scn_fault_t [NUM_CTX-1:0]               syndrome,
    input logic       [NUM_CTX-1:0]               overflow,
    input logic       [NUM_CTX-1:0][CounterW-1:0] busy_cycles,
    input logic       [NUM_CTX-1:0][CounterW-1:0] stall_cycles,
    input logic       [NUM_CTX-1:0][CounterW-1:0] read_bytes,
    input logic       [NUM_CTX-1:0][CounterW-1:0] write_bytes
);

  // ----------------------------------------------------------------------------
  // Request register
  // ----------------------------------------------------------------------------

  logic                  req_valid_s1;
  logic [      CtxW-1:0] req_ctx_s1;
  logic [FaultWordW-1:0] req_word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
    end else begin
      req_valid_s1 <= host_fault_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ctx_s1  <= '0;
      req_word_s1 <= '0;
    end else if (host_fault_rd_valid) begin
      req_ctx_s1  <= host_fault_rd_ctx;
      req_word_s1 <= host_fault_rd_word;
    end
  end

  // ----------------------------------------------------------------------------
  // Word select
  // ----------------------------------------------------------------------------

  logic [  NUM_CTX-1:0][HostDataW-1:0] ctx_word;
  logic [HostDataW-1:0]                word_s1;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_comb begin
      ctx_word[c] = '0;
      case (req_word_s1)
        FaultWordCause: begin
          ctx_word[c] = {
            4'b0, syndrome[c].desc_idx, 7'b0, overflow[c], syndrome[c].unit, syndrome[c].cause
          };
        end
        FaultWordAddrLo:  ctx_word[c] = syndrome[c].addr[31:0];
        FaultWordAddrHi:  ctx_word[c] = {16'b0, syndrome[c].addr[MemAddrW-1:32]};
        FaultWordBusyLo:  ctx_word[c] = busy_cycles[c][HostDataW-1:0];
        FaultWordBusyHi:  ctx_word[c] = {16'b0, busy_cycles[c][CounterW-1:HostDataW]};
        FaultWordStallLo: ctx_word[c] = stall_cycles[c][HostDataW-1:0];
        FaultWordStallHi: ctx_word[c] = {16'b0, stall_cycles[c][CounterW-1:HostDataW]};
        FaultWordReadLo:  ctx_word[c] = read_bytes[c][HostDataW-1:0];
        FaultWordReadHi:  ctx_word[c] = {16'b0, read_bytes[c][CounterW-1:HostDataW]};
        FaultWordWriteLo: ctx_word[c] = write_bytes[c][HostDataW-1:0];
        FaultWordWriteHi: ctx_word[c] = {16'b0, write_bytes[c][CounterW-1:HostDataW]};
        default:          ctx_word[c] = '0;
      endcase
    end
  end

  assign word_s1 = ctx_word[req_ctx_s1];

  // ----------------------------------------------------------------------------
  // Answer register
  // ----------------------------------------------------------------------------

  logic                 answer_valid_s2;
  logic [HostDataW-1:0] answer_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_s2 <= 1'b0;
    end else begin
      answer_valid_s2 <= req_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_data_s2 <= '0;
    end else if (req_valid_s1) begin
      answer_data_s2 <= word_s1;
    end
  end

  // The answer register is the second stage of the port
  if (FaultReadLatency != 2) begin : g_latency_check
    $error("scn_fault_ctr_rd answers two cycles after a request");
  end

  assign fault_host_rd_valid = answer_valid_s2;
  assign fault_host_rd_data  = answer_data_s2;

  // The context of a syndrome is implied by the page read
  logic [NUM_CTX-1:0][CtxW-1:0] unused_ctx;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_unused
    assign unused_ctx[c] = syndrome[c].ctx;
  end

endmodule
