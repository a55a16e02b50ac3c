// ============================================================================
// scn_cmd_dma_issue.sv
// DMA job selection and descriptor readout
// ============================================================================

module scn_cmd_dma_issue
  import scn_pkg::*;
  import scn_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  scn_ctx_cfg_t [ NUM_CTX-1:0]               host_all_ctx_cfg,
    input  logic         [ NUM_CTX-1:0][  EpochW-1:0] fault_all_epoch,
    input  logic         [ NUM_CTX-1:0]               ctx_issue_dma_ready,
    input  logic         [ NUM_CTX-1:0][RingPtrW-1:0] ctx_issue_dma_ptr,
    input  logic         [ NUM_CTX-1:0]               dma_cmd_slot_free,
    output logic         [ NUM_CTX-1:0]               issue_ctx_dma_take,
    output logic         [ NUM_CTX-1:0]               issue_ctx_busy,
    output logic                                      issue_ram_read_req,
    output logic         [RamAddrW-1:0]               issue_ram_read_addr,
    input  logic                                      ram_issue_read_gnt,
    input  logic         [DescBits-1:0]               ram_issue_rdata,
    output logic                                      cmd_dma_job_valid,
    input  logic                                      cmd_dma_job_ready,
    output scn_dma_cmd_t                              cmd_dma_job
);

  logic [ NUM_CTX-1:0] arb_req;
  logic [ NUM_CTX-1:0] arb_grant;
  logic [    CtxW-1:0] arb_index;
  logic                arb_valid;
  logic                select;
  logic                sel_valid_q;
  logic [    CtxW-1:0] sel_ctx_q;
  logic [RingPtrW-1:0] sel_ptr_q;
  logic [  EpochW-1:0] sel_epoch_q;
  logic                read_valid_q;
  logic                idle;

  // One job at a time: selection waits until the output register drains
  assign idle    = !sel_valid_q && !read_valid_q && !cmd_dma_job_valid;
  assign arb_req = ctx_issue_dma_ready & dma_cmd_slot_free;
  assign select  = arb_valid && idle;

  scn_rr_arb #(
      .N(NUM_CTX)
  ) u_issue_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (arb_req),
      .grant_accept(select),
      .grant       (arb_grant),
      .grant_index (arb_index),
      .grant_valid (arb_valid)
  );

  assign issue_ctx_dma_take  = select ? arb_grant : '0;
  assign issue_ram_read_req  = sel_valid_q;
  assign issue_ram_read_addr = {sel_ctx_q, sel_ptr_q[SlotW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_ctx_q    <= '0;
      sel_ptr_q    <= '0;
      sel_epoch_q  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      if (select) begin
        sel_valid_q <= 1'b1;
        sel_ctx_q   <= arb_index;
        sel_ptr_q   <= ctx_issue_dma_ptr[arb_index];
        sel_epoch_q <= fault_all_epoch[arb_index];
      end else if (ram_issue_read_gnt) begin
        sel_valid_q <= 1'b0;
      end
      read_valid_q <= sel_valid_q && ram_issue_read_gnt;
    end
  end

  // --------------------------------------------------------------------------
  // Job build
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_desc_dma_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  scn_dma_cmd_t  job;

  assign desc = scn_desc_dma_t'(ram_issue_rdata);

  always_comb begin
    job                   = '0;
    job.ctx               = sel_ctx_q;
    job.epoch             = sel_epoch_q;
    job.high_prio         = host_all_ctx_cfg[sel_ctx_q].high_prio;
    job.store             = desc.hdr.opcode == OP_DMA_STORE;
    job.desc_idx          = ring_index(sel_ptr_q, host_all_ctx_cfg[sel_ctx_q].ring_log2);
    job.mem_addr          = {desc.mem_addr_hi, desc.mem_addr_lo};
    job.spad_addr         = desc.spad_addr;
    job.row_bytes         = desc.row_bytes;
    job.rows              = desc.rows;
    job.planes            = desc.planes;
    job.mem_row_stride    = desc.mem_row_stride;
    job.mem_plane_stride  = desc.mem_plane_stride;
    job.spad_row_stride   = desc.spad_row_stride;
    job.spad_plane_stride = desc.spad_plane_stride;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_dma_job_valid <= 1'b0;
      cmd_dma_job       <= '0;
    end else begin
      if (read_valid_q) begin
        cmd_dma_job_valid <= 1'b1;
        cmd_dma_job       <= job;
      end else if (cmd_dma_job_ready) begin
        cmd_dma_job_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    issue_ctx_busy = '0;
    if (sel_valid_q || read_valid_q) begin
      issue_ctx_busy[sel_ctx_q] = 1'b1;
    end
    if (cmd_dma_job_valid) begin
      issue_ctx_busy[cmd_dma_job.ctx] = 1'b1;
    end
  end

endmodule
