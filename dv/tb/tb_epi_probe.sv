// ============================================================================
// tb_epi_probe.sv
// Epilogue and attention order observer at unit ports
// ============================================================================

module tb_epi_probe
  import scn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          arr_vec_row_valid,
    input logic                          arr_vec_row_ready,
    input scn_acc_row_t                  arr_vec_row,
    input logic                          vec_quant_row_valid,
    input logic                          vec_quant_row_ready,
    input scn_acc_row_t                  vec_quant_row,
    input logic                          cmd_stg_tile_valid,
    input logic                          cmd_stg_tile_ready,
    input scn_tile_cmd_t                 cmd_stg_tile,
    input logic                          stg_all_commit_valid,
    input logic          [     CtxW-1:0] stg_all_commit_ctx,
    input logic                          stg_all_cancel_valid,
    input logic          [     CtxW-1:0] stg_all_cancel_ctx,
    input logic          [WbWrLanes-1:0] wb_spad_req_valid,
    input scn_spad_req_t [WbWrLanes-1:0] wb_spad_req,
    input logic          [WbWrLanes-1:0] spad_wb_req_ready,
    input logic                          arr_stg_chain_ready,
    input logic          [   NumCtx-1:0] fault_all_clear
);
  import tb_top_pkg::fail;

  localparam int unsigned ScratchWords = 128;
  localparam int unsigned ScaleWord = 'h400 / 16;
  localparam int unsigned ValuesWord = 'h600 / 16;

  typedef struct {
    int unsigned     job_id;
    int unsigned     epoch;
    scn_epi_op_e     op;
    int unsigned     o_addr;
    longint unsigned entered;
  } attn_block_t;

  function automatic int unsigned class_of(input scn_blk_info_t info);
    case (info.attn.op)
      EPI_ATTN_S:    return tb_epi_pkg::ClassAttnS;
      EPI_ATTN_PV:   return tb_epi_pkg::ClassAttnPv;
      EPI_ATTN_LAST: return tb_epi_pkg::ClassAttnLast;
      default:       return info.gelu ? tb_epi_pkg::ClassGelu : tb_epi_pkg::ClassGemm;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Block rate at the epilogue input
  // --------------------------------------------------------------------------
  // A block's cycles run from the handshake of its first row to that of its
  // last, less the cycles in which the array offered no row, and are divided
  // by its rows. Eight per row is the architecture's bound.
  bit              in_open;
  longint unsigned in_first;
  longint unsigned in_starved;
  int unsigned     in_rows;
  scn_blk_info_t   in_info;

  initial in_open = 1'b0;

  task automatic close_input_block(input longint unsigned now);
    int unsigned cls;
    real rate;
    real span;
    cls  = class_of(in_info);
    span = real'(now - in_first - in_starved);
    rate = span / real'(in_rows);
    tb_epi_pkg::blocks[cls]++;
    if (rate > 8.0) begin
      $display(
          "EPI_SLOW context %0d job %0d %s block of %0d rows from %0d held the input %0.0f cycles, %0d more starved",
          in_info.ctx, in_info.job_id, tb_epi_pkg::class_name(cls), in_rows, in_first, span,
          in_starved);
    end
    if (rate > tb_epi_pkg::worst_rate[cls]) begin
      tb_epi_pkg::worst_rate[cls] = rate;
      tb_epi_pkg::worst_span[cls] = span;
      tb_epi_pkg::worst_at[cls]   = in_first;
    end
    in_open = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Attention blocks in input order, per context
  // --------------------------------------------------------------------------
  attn_block_t attn_queue[NumCtx][$];
  bit          out_open;

  initial out_open = 1'b0;

  task automatic check_output_order(input scn_blk_info_t info, input longint unsigned now);
    int unsigned ctx;
    int found;
    ctx   = int'(info.ctx);
    found = -1;
    for (int index = 0; index < attn_queue[ctx].size(); index++) begin
      if (found < 0 && attn_queue[ctx][index].job_id == int'(info.job_id)
          && attn_queue[ctx][index].epoch == int'(info.epoch)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "attention block of context %0d job %0d left the epilogue without entering it",
           ctx,
           info.job_id
           ));
      return;
    end
    if (attn_queue[ctx][found].op != info.attn.op
        || attn_queue[ctx][found].o_addr != int'(info.attn.o_addr)) begin
      fail($sformatf(
           {
             "attention blocks of context %0d job %0d left out of tile order: ",
             "%s block for %h expected, %s block for %h observed at cycle %0d"
           },
           ctx,
           info.job_id,
           attn_queue[ctx][found].op.name(),
           attn_queue[ctx][found].o_addr,
           info.attn.op.name(),
           info.attn.o_addr,
           now
           ));
    end
    attn_queue[ctx].delete(found);
    tb_epi_pkg::attn_blocks_ordered++;
  endtask

  // --------------------------------------------------------------------------
  // P write-back ahead of PV tiles, per context
  // --------------------------------------------------------------------------
  bit                               pending_valid[NumCtx];
  scn_tile_cmd_t                    pending_tile [NumCtx];
  bit                               s_open       [NumCtx];
  int unsigned                      s_scratch    [NumCtx];
  int unsigned                      s_rows       [NumCtx];
  bit            [ScratchWords-1:0] s_written    [NumCtx];

  function automatic int first_missing_word(input int unsigned ctx);
    for (int row = 0; row < int'(s_rows[ctx]); row++) begin
      if (!s_written[ctx][2*row]) return 2 * row;
      if (!s_written[ctx][2*row+1]) return 2 * row + 1;
      if (!s_written[ctx][ValuesWord+row]) return ValuesWord + row;
    end
    if (!s_written[ctx][ScaleWord]) return ScaleWord;
    if (!s_written[ctx][ScaleWord+1]) return ScaleWord + 1;
    return -1;
  endfunction

  initial begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      pending_valid[ctx] = 1'b0;
      s_open[ctx]        = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Per-cycle observation
  // --------------------------------------------------------------------------
  longint unsigned chain_low;
  initial chain_low = 0;

  always @(posedge clk) begin
    longint unsigned now;
    now = tb_tile_pkg::now_cycle;
    if (rst_n === 1'b1) begin
      // Shadow chain held off
      if (arr_stg_chain_ready !== 1'b1) begin
        chain_low++;
        if (chain_low > tb_epi_pkg::chain_wait_worst) begin
          tb_epi_pkg::chain_wait_worst = chain_low;
          tb_epi_pkg::chain_wait_at    = now;
        end
      end else begin
        chain_low = 0;
      end

      // Epilogue input
      if (in_open && arr_vec_row_valid !== 1'b1) in_starved++;
      if (arr_vec_row_valid === 1'b1 && arr_vec_row_ready === 1'b1) begin
        tb_epi_pkg::rows_in[arr_vec_row.info.ctx]++;
        if (!in_open) begin
          in_open    = 1'b1;
          in_first   = now;
          in_starved = 0;
          in_rows    = 0;
          in_info    = arr_vec_row.info;
          if (arr_vec_row.info.attn.op != EPI_GEMM) begin
            attn_block_t entry;
            entry.job_id  = int'(arr_vec_row.info.job_id);
            entry.epoch   = int'(arr_vec_row.info.epoch);
            entry.op      = arr_vec_row.info.attn.op;
            entry.o_addr  = int'(arr_vec_row.info.attn.o_addr);
            entry.entered = now;
            attn_queue[arr_vec_row.info.ctx].push_back(entry);
          end
        end
        in_rows++;
        if (arr_vec_row.last_row) close_input_block(now);
      end

      // Epilogue output
      if (vec_quant_row_valid === 1'b1 && vec_quant_row_ready !== 1'b1) begin
        tb_epi_pkg::quant_stall[vec_quant_row.info.ctx]++;
        tb_epi_pkg::quant_stall_cls[class_of(vec_quant_row.info)]++;
      end
      if (vec_quant_row_valid === 1'b1 && vec_quant_row_ready === 1'b1) begin
        tb_epi_pkg::rows_out[vec_quant_row.info.ctx]++;
        if (!out_open && vec_quant_row.info.attn.op != EPI_GEMM) begin
          check_output_order(vec_quant_row.info, now);
        end
        out_open = !vec_quant_row.last_row;
      end

      // Tiles: commit and cancel of the pending tile, then a new tile
      if (stg_all_commit_valid === 1'b1 && pending_valid[stg_all_commit_ctx]) begin
        int unsigned ctx;
        ctx = int'(stg_all_commit_ctx);
        if (pending_tile[ctx].blk.attn.op == EPI_ATTN_S && pending_tile[ctx].last_k
            && !pending_tile[ctx].blk.save) begin
          s_open[ctx]    = 1'b1;
          s_scratch[ctx] = int'(pending_tile[ctx].blk.attn.scratch_addr) / 16;
          s_rows[ctx]    = int'(pending_tile[ctx].blk.m_valid);
          s_written[ctx] = '0;
        end
        pending_valid[ctx] = 1'b0;
      end
      if (stg_all_cancel_valid === 1'b1) pending_valid[stg_all_cancel_ctx] = 1'b0;
      if (cmd_stg_tile_valid === 1'b1 && cmd_stg_tile_ready === 1'b1) begin
        int unsigned ctx;
        int missing;
        ctx = int'(cmd_stg_tile.blk.ctx);
        if (cmd_stg_tile.blk.attn.op inside {EPI_ATTN_PV, EPI_ATTN_LAST} && s_open[ctx]) begin
          missing = first_missing_word(ctx);
          if (missing >= 0) begin
            fail($sformatf(
                 {
                   "PV tile of context %0d job %0d issued at cycle %0d before the ",
                   "write-back of its P tile: scratch word %h (offset %h) not written"
                 },
                 ctx,
                 cmd_stg_tile.blk.job_id,
                 now,
                 s_scratch[ctx] + missing,
                 16 * missing
                 ));
          end
          tb_epi_pkg::pv_checked++;
        end
        pending_valid[ctx] = 1'b1;
        pending_tile[ctx]  = cmd_stg_tile;
      end

      // Write-back words of the scratch area, and write-back waits
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        for (int lane = 0; lane < WbWrLanes; lane++) begin
          if (wb_spad_req_valid[lane] === 1'b1 && spad_wb_req_ready[lane] !== 1'b1
              && int'(wb_spad_req[lane].ctx) == ctx) begin
            tb_epi_pkg::wb_wait[ctx]++;
            break;
          end
        end
      end
      for (int lane = 0; lane < WbWrLanes; lane++) begin
        if (wb_spad_req_valid[lane] === 1'b1 && spad_wb_req_ready[lane] === 1'b1
            && wb_spad_req[lane].write) begin
          int unsigned ctx;
          int offset;
          ctx = int'(wb_spad_req[lane].ctx);
          offset = int'(wb_spad_req[lane].word_addr) - int'(s_scratch[ctx]);
          if (s_open[ctx] && offset >= 0 && offset < ScratchWords) s_written[ctx][offset] = 1'b1;
        end
      end

      // End of a context reset
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (fault_all_clear[ctx] === 1'b1) begin
          pending_valid[ctx] = 1'b0;
          s_open[ctx]        = 1'b0;
          attn_queue[ctx].delete();
          tb_epi_pkg::clear_ctx(ctx);
        end
      end
    end
  end

endmodule

bind scn_npu_top tb_epi_probe u_tb_epi_probe (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .arr_vec_row_valid   (arr_vec_row_valid),
    .arr_vec_row_ready   (arr_vec_row_ready),
    .arr_vec_row         (arr_vec_row),
    .vec_quant_row_valid (vec_quant_row_valid),
    .vec_quant_row_ready (vec_quant_row_ready),
    .vec_quant_row       (vec_quant_row),
    .cmd_stg_tile_valid  (cmd_stg_tile_valid),
    .cmd_stg_tile_ready  (cmd_stg_tile_ready),
    .cmd_stg_tile        (cmd_stg_tile),
    .stg_all_commit_valid(stg_all_commit_valid),
    .stg_all_commit_ctx  (stg_all_commit_ctx),
    .stg_all_cancel_valid(stg_all_cancel_valid),
    .stg_all_cancel_ctx  (stg_all_cancel_ctx),
    .wb_spad_req_valid   (wb_spad_req_valid),
    .wb_spad_req         (wb_spad_req),
    .spad_wb_req_ready   (spad_wb_req_ready),
    .arr_stg_chain_ready (arr_stg_chain_ready),
    .fault_all_clear     (fault_all_clear)
);
