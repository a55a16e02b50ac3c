// ============================================================================
// tb_probes.sv
// Observers bound to unit boundary ports
// ============================================================================

// Tile commits and cancels at the stager's boundary (stg_all_commit_*,
// stg_all_cancel_*)
module tb_tile_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       commit_valid,
    input logic [2:0] commit_ctx,
    input logic       cancel_valid,
    input logic [2:0] cancel_ctx
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (commit_valid === 1'b1) tb_tile_pkg::tile_commit(int'(commit_ctx));
      if (cancel_valid === 1'b1) tb_tile_pkg::tile_cancel(int'(cancel_ctx));
    end
  end

endmodule

// End of a context reset at the fault unit's boundary (fault_all_clear)
module tb_reset_probe (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] clear
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int ctx = 0; ctx < 8; ctx++) begin
        if (clear[ctx] === 1'b1) tb_tile_pkg::reset_done(ctx);
      end
    end
  end

endmodule

// Restore path at the stager: tiles taken (cmd_stg_tile_*), save
// acknowledges (quant_stg_save_ack_*), the two restore lanes and their bank
// waits (stg_spad_req_valid, spad_stg_req_ready) and restore rows into the
// chain (stg_arr_restore_valid, arr_stg_restore_ready)
module tb_restore_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       tile_valid,
    input logic       tile_ready,
    input logic [2:0] tile_ctx,
    input logic       ack_valid,
    input logic [2:0] ack_ctx,
    input logic [1:0] req_valid,
    input logic [1:0] req_ready,
    input logic       row_valid,
    input logic       row_ready
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (tile_valid === 1'b1 && tile_ready === 1'b1) tb_tile_pkg::stager_take(int'(tile_ctx));
      if (ack_valid === 1'b1) tb_tile_pkg::save_acknowledge(int'(ack_ctx));
      if (req_valid !== 2'b00) tb_tile_pkg::restore_read();
      if ((req_valid & ~req_ready) !== 2'b00) tb_tile_pkg::restore_waits++;
      if (row_valid === 1'b1 && row_ready === 1'b1) tb_tile_pkg::restore_row();
    end
  end

endmodule

// Grants of array tiles at the scheduler's boundary (sched_cmd_grant_*)
module tb_grant_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       grant_valid,
    input logic [2:0] grant_ctx
);

  always @(posedge clk) begin
    if (rst_n === 1'b1 && grant_valid === 1'b1) tb_tile_pkg::tile_grant(int'(grant_ctx));
  end

endmodule

// Cycles in which the tile generator's descriptor read waits, because a
// landing fetch beat takes the descriptor RAM (tile_ram_read_req,
// ram_tile_read_gnt)
module tb_fetch_probe (
    input logic clk,
    input logic rst_n,
    input logic read_req,
    input logic read_gnt
);

  always @(posedge clk) begin
    if (rst_n === 1'b1 && read_req === 1'b1 && read_gnt !== 1'b1) begin
      tb_tile_pkg::fetch_waits++;
    end
  end

endmodule

// Readiness, slot, grants, array owner and counter pulses at the scheduler's
// boundary (cmd_sched_tile_ready, stg_sched_slot_free,
// stg_sched_pending_valid, sched_cmd_grant_valid, cmd_sched_tile_valid,
// stg_sched_owner_*, sched_fault_busy_inc, sched_fault_stall_inc)
module tb_sched_probe (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] tile_ready,
    input logic       owner_valid,
    input logic [2:0] owner_ctx,
    input logic       pending_valid,
    input logic       slot_free,
    input logic       grant_valid,
    input logic       tile_valid,
    input logic [7:0] busy_inc,
    input logic [7:0] stall_inc
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      tb_tile_pkg::sched_sample(tile_ready, owner_valid === 1'b1, int'(owner_ctx),
                                pending_valid === 1'b1, slot_free === 1'b1, grant_valid === 1'b1,
                                tile_valid === 1'b1, busy_inc, stall_inc);
    end
  end

endmodule

// Byte counts that the DMA engine reports to the fault unit
// (dma_fault_read_bytes_*, dma_fault_write_bytes_*)
module tb_bytes_probe (
    input logic       clk,
    input logic       rst_n,
    input logic       read_valid,
    input logic [2:0] read_ctx,
    input logic [6:0] read_bytes,
    input logic       write_valid,
    input logic [2:0] write_ctx,
    input logic [6:0] write_bytes
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (read_valid === 1'b1) tb_tile_pkg::read_reported[read_ctx] += read_bytes;
      if (write_valid === 1'b1) tb_tile_pkg::write_reported[write_ctx] += write_bytes;
    end
  end

endmodule

bind scn_operand_stager tb_restore_probe u_tb_restore_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .tile_valid(cmd_stg_tile_valid),
    .tile_ready(cmd_stg_tile_ready),
    .tile_ctx  (cmd_stg_tile.blk.ctx),
    .ack_valid (quant_stg_save_ack_valid),
    .ack_ctx   (quant_stg_save_ack_ctx),
    .req_valid (stg_spad_req_valid[RestoreLane+:2]),
    .req_ready (spad_stg_req_ready[RestoreLane+:2]),
    .row_valid (stg_arr_restore_valid),
    .row_ready (arr_stg_restore_ready)
);

bind scn_operand_stager tb_tile_probe u_tb_tile_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit_valid(stg_all_commit_valid),
    .commit_ctx  (stg_all_commit_ctx),
    .cancel_valid(stg_all_cancel_valid),
    .cancel_ctx  (stg_all_cancel_ctx)
);

bind scn_ctx_sched tb_grant_probe u_tb_grant_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .grant_valid(sched_cmd_grant_valid),
    .grant_ctx  (sched_cmd_grant_ctx)
);

bind scn_cmd_tile_gen tb_fetch_probe u_tb_fetch_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .read_req(tile_ram_read_req),
    .read_gnt(ram_tile_read_gnt)
);

bind scn_fault_ctr tb_reset_probe u_tb_reset_probe (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(fault_all_clear)
);

bind scn_ctx_sched tb_sched_probe u_tb_sched_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .tile_ready   (cmd_sched_tile_ready),
    .owner_valid  (stg_sched_owner_valid),
    .owner_ctx    (stg_sched_owner_ctx),
    .pending_valid(stg_sched_pending_valid),
    .slot_free    (stg_sched_slot_free),
    .grant_valid  (sched_cmd_grant_valid),
    .tile_valid   (cmd_sched_tile_valid),
    .busy_inc     (sched_fault_busy_inc),
    .stall_inc    (sched_fault_stall_inc)
);

bind scn_fault_ctr tb_bytes_probe u_tb_bytes_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_valid (dma_fault_read_bytes_valid),
    .read_ctx   (dma_fault_read_bytes_ctx),
    .read_bytes (dma_fault_read_bytes),
    .write_valid(dma_fault_write_bytes_valid),
    .write_ctx  (dma_fault_write_bytes_ctx),
    .write_bytes(dma_fault_write_bytes)
);
