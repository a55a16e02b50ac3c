// ============================================================================
// scn_mac_drain.sv
// Shadow chain control, drain buffer and output rows
// ============================================================================

module scn_mac_drain
  import scn_pkg::*;
#(
    parameter  int unsigned ROWS          = ArrayRows,
    parameter  int unsigned COLS          = ArrayCols,
    parameter  int unsigned EXCHANGE_WAIT = ROWS + COLS + 10,
    localparam int unsigned RowW          = $clog2(ROWS),
    localparam int unsigned CountW        = $clog2(ROWS + 1),
    localparam int unsigned WaitW         = $clog2(EXCHANGE_WAIT + 1)
) (
    input logic clk,
    input logic rst_n,

    // Boundary wavefront entering PE[0][0]
    input  logic          stg_arr_boundary,
    input  logic          stg_arr_blk_valid,
    input  scn_blk_info_t stg_arr_blk,
    output logic          arr_stg_chain_ready,

    // Restore rows
    input  logic stg_arr_restore_valid,
    output logic arr_stg_restore_ready,

    // Shadow chain
    output logic [ROWS-1:0]       drain_pe_shift,
    input  logic [COLS-1:0][31:0] pe_drain_row,

    // Output rows
    output logic         arr_vec_row_valid,
    input  logic         arr_vec_row_ready,
    output scn_acc_row_t arr_vec_row,
    output logic         arr_quant_save_valid,
    input  logic         arr_quant_save_ready,
    output scn_acc_row_t arr_quant_save,

    // Context occupancy
    output logic [NumCtx-1:0] arr_fault_busy
);

  // ----------------------------------------------------------------------------
  // Chain states
  // ----------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CHAIN_IDLE     = 3'd0,
    CHAIN_EXCHANGE = 3'd1,
    CHAIN_WAIT     = 3'd2,
    CHAIN_DRAIN    = 3'd3,
    CHAIN_RESTORE  = 3'd4
  } chain_state_e;

  chain_state_e               state_q;
  chain_state_e               state_d;
  logic          [ WaitW-1:0] wait_q;
  logic          [ WaitW-1:0] wait_d;
  logic          [CountW-1:0] pass_left_q;
  logic          [CountW-1:0] pass_left_d;
  logic                       blk_valid_q;
  scn_blk_info_t              blk_q;
  logic                       capture_blk;
  logic                       start_drain;
  logic                       buffer_room;

  // ----------------------------------------------------------------------------
  // Chain sequencing
  // ----------------------------------------------------------------------------

  always_comb begin
    state_d     = state_q;
    wait_d      = wait_q;
    pass_left_d = pass_left_q;
    capture_blk = 1'b0;
    start_drain = 1'b0;
    unique case (state_q)
      CHAIN_IDLE: begin
        if (stg_arr_boundary) begin
          state_d     = CHAIN_EXCHANGE;
          wait_d      = WaitW'(EXCHANGE_WAIT);
          capture_blk = 1'b1;
        end else if (stg_arr_restore_valid) begin
          state_d     = CHAIN_RESTORE;
          pass_left_d = CountW'(ROWS);
        end
      end
      CHAIN_EXCHANGE: begin
        if (wait_q != '0) begin
          wait_d = wait_q - WaitW'(1);
        end else if (!blk_valid_q) begin
          state_d = CHAIN_IDLE;
        end else if (buffer_room) begin
          state_d     = CHAIN_DRAIN;
          pass_left_d = CountW'(ROWS);
          start_drain = 1'b1;
        end else begin
          state_d = CHAIN_WAIT;
        end
      end
      CHAIN_WAIT: begin
        if (buffer_room) begin
          state_d     = CHAIN_DRAIN;
          pass_left_d = CountW'(ROWS);
          start_drain = 1'b1;
        end
      end
      CHAIN_DRAIN, CHAIN_RESTORE: begin
        pass_left_d = pass_left_q - CountW'(1);
        if (pass_left_q == CountW'(1)) begin
          state_d = CHAIN_IDLE;
        end
      end
      default: begin
        state_d = CHAIN_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CHAIN_IDLE;
      wait_q      <= '0;
      pass_left_q <= '0;
      blk_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      wait_q      <= wait_d;
      pass_left_q <= pass_left_d;
      if (capture_blk) begin
        blk_valid_q <= stg_arr_blk_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_blk && stg_arr_blk_valid) begin
      blk_q <= stg_arr_blk;
    end
  end

  // ----------------------------------------------------------------------------
  // Stager handshakes and shift enables
  // ----------------------------------------------------------------------------

  // Each PE row gets its own copy of the shift enable to avoid one net that
  // reaches every PE.
  logic            chain_ready_q;
  logic            restore_ready_q;
  logic [ROWS-1:0] shift_q;
  logic            pass_next;

  assign pass_next = (state_d == CHAIN_DRAIN) || (state_d == CHAIN_RESTORE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_ready_q   <= 1'b0;
      restore_ready_q <= 1'b0;
      shift_q         <= '0;
    end else begin
      chain_ready_q   <= (state_d == CHAIN_IDLE);
      restore_ready_q <= pass_next;
      shift_q         <= {ROWS{pass_next}};
    end
  end

  assign arr_stg_chain_ready   = chain_ready_q;
  assign arr_stg_restore_ready = restore_ready_q;
  assign drain_pe_shift        = shift_q;

  // ----------------------------------------------------------------------------
  // Drain buffer
  // ----------------------------------------------------------------------------

  // One block at most is held, so its description sits in one register. A
  // drain pass starts only when the whole block fits.
  logic          [      31:0] buffer_q      [COLS][ROWS];
  logic          [  RowW-1:0] write_ptr_q;
  logic          [  RowW-1:0] read_ptr_q;
  logic          [CountW-1:0] used_q;
  scn_blk_info_t              buffer_info_q;
  logic                       buffer_push;
  logic                       buffer_pop;

  assign buffer_room = (CountW'(ROWS) - used_q) >= CountW'(ROWS);
  assign buffer_push = (state_q == CHAIN_DRAIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      used_q      <= '0;
    end else begin
      if (buffer_push) begin
        write_ptr_q <= (write_ptr_q == RowW'(ROWS - 1)) ? '0 : write_ptr_q + RowW'(1);
      end
      if (buffer_pop) begin
        read_ptr_q <= (read_ptr_q == RowW'(ROWS - 1)) ? '0 : read_ptr_q + RowW'(1);
      end
      used_q <= used_q + CountW'(buffer_push) - CountW'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push) begin
      for (int col = 0; col < COLS; col++) begin
        buffer_q[col][write_ptr_q] <= pe_drain_row[col];
      end
    end
    if (start_drain) begin
      buffer_info_q <= blk_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Output register
  // ----------------------------------------------------------------------------

  // Rows leave in chain order, bottom row first. The row index is rebuilt
  // from the read position, since every block fills the buffer from a fixed
  // offset of the pointers.
  logic                    vec_valid_q;
  logic                    save_valid_q;
  scn_acc_row_t            out_q;
  scn_acc_row_t            out_d;
  logic                    out_free;
  logic         [RowW-1:0] row_index_q;

  assign out_free   = (!vec_valid_q && !save_valid_q) ||
                      (vec_valid_q && arr_vec_row_ready) ||
                      (save_valid_q && arr_quant_save_ready);
  assign buffer_pop = out_free && (used_q != '0);

  always_comb begin
    out_d          = '0;
    out_d.info     = buffer_info_q;
    out_d.row      = 5'(row_index_q);
    out_d.last_row = (row_index_q == '0);
    for (int col = 0; col < COLS; col++) begin
      out_d.data[col] = buffer_q[col][read_ptr_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q  <= 1'b0;
      save_valid_q <= 1'b0;
      row_index_q  <= RowW'(ROWS - 1);
    end else begin
      if (out_free) begin
        vec_valid_q  <= buffer_pop && !buffer_info_q.save;
        save_valid_q <= buffer_pop && buffer_info_q.save;
      end
      if (buffer_pop) begin
        row_index_q <= (row_index_q == '0) ? RowW'(ROWS - 1) : row_index_q - RowW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      out_q <= out_d;
    end
  end

  assign arr_vec_row_valid    = vec_valid_q;
  assign arr_vec_row          = out_q;
  assign arr_quant_save_valid = save_valid_q;
  assign arr_quant_save       = out_q;

  // ----------------------------------------------------------------------------
  // Context occupancy
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] busy_q;
  logic              chain_holds_blk;

  assign chain_holds_blk = blk_valid_q && ((state_q == CHAIN_EXCHANGE) || (state_q == CHAIN_WAIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        busy_q[ctx] <= (chain_holds_blk && (blk_q.ctx == CtxW'(ctx))) ||
                       (((state_q == CHAIN_DRAIN) || (used_q != '0)) &&
                        (buffer_info_q.ctx == CtxW'(ctx))) ||
                       ((vec_valid_q || save_valid_q) && (out_q.info.ctx == CtxW'(ctx)));
      end
    end
  end

  assign arr_fault_busy = busy_q;

endmodule
