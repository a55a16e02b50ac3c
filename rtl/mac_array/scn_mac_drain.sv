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
    localparam int unsigned WaitW         = $clog2(EXCHANGE_WAIT + 1),
    localparam int unsigned Pairs         = ROWS / 2,
    localparam int unsigned PairW         = (Pairs > 1) ? $clog2(Pairs) : 1,
    localparam int unsigned BacklogW      = $clog2(Pairs + 1)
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

  if ((ROWS % 2) != 0 || ROWS < 4) begin : g_rows_check
    $error("scn_mac_drain: ROWS must be even and at least 4, not %0d", ROWS);
  end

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
    if (start_drain) begin
      buffer_info_q <= blk_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Row store
  // ----------------------------------------------------------------------------

  // The RAM holds a pair of rows in each word, so the chain writes it in
  // every other cycle of a pass and a read fits in between. The two pairs at
  // the read position are copied into slots, one per pair parity. A pair
  // enters its slot from the chain when the slot is free as the pair
  // completes, and from the RAM later otherwise. A pair read from the RAM is
  // also taken from the RAM output in the cycle that it arrives, and the even
  // row of a pair still being written comes from its staging register.
  typedef logic [COLS-1:0][31:0] row_t;
  typedef row_t [1:0] pair_t;

  row_t                 even_q;
  pair_t [         1:0] slot_q;
  logic  [         1:0] slot_held_q;
  logic  [   PairW-1:0] place_ptr_q;
  logic  [   PairW-1:0] write_pair;
  logic  [BacklogW-1:0] backlog_q;
  logic                 fetch_valid_q;
  logic                 fetch_slot_q;
  logic                 pair_write;
  logic                 ram_write_q;
  logic  [   PairW-1:0] ram_addr_q;
  pair_t                ram_wdata_q;
  logic                 direct_fill;
  logic                 fetch;
  logic                 pair_done;
  logic                 read_slot;
  pair_t                ram_wdata;
  pair_t                ram_rdata;
  pair_t                read_pair;
  row_t                 read_row;

  assign write_pair  = write_ptr_q[RowW-1:1];
  assign pair_write  = buffer_push && write_ptr_q[0];
  assign direct_fill = pair_write && (backlog_q == '0) && !slot_held_q[write_ptr_q[1]];
  assign fetch       = (backlog_q != '0) && !slot_held_q[place_ptr_q[0]] && !ram_write_q;
  assign read_slot   = read_ptr_q[1];
  assign pair_done   = buffer_pop && read_ptr_q[0];
  assign ram_wdata   = {pe_drain_row, even_q};

  // Pairs enter the slots in order, and a pair that misses its slot waits
  // in the backlog until the reader leaves the pair two places before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q   <= '0;
      place_ptr_q   <= '0;
      backlog_q     <= '0;
      fetch_valid_q <= 1'b0;
      fetch_slot_q  <= 1'b0;
    end else begin
      if (pair_done) begin
        slot_held_q[read_slot] <= 1'b0;
      end
      if (direct_fill) begin
        slot_held_q[write_ptr_q[1]] <= 1'b1;
      end
      if (fetch) begin
        slot_held_q[place_ptr_q[0]] <= 1'b1;
      end
      if (direct_fill || fetch) begin
        place_ptr_q <= (place_ptr_q == PairW'(Pairs - 1)) ? '0 : place_ptr_q + PairW'(1);
      end
      if (pair_write && !direct_fill && !fetch) begin
        backlog_q <= backlog_q + BacklogW'(1);
      end else if (fetch && !(pair_write && !direct_fill)) begin
        backlog_q <= backlog_q - BacklogW'(1);
      end
      fetch_valid_q <= fetch;
      if (fetch) begin
        fetch_slot_q <= place_ptr_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_push && !write_ptr_q[0]) begin
      even_q <= pe_drain_row;
    end
    if (direct_fill) begin
      slot_q[write_ptr_q[1]] <= ram_wdata;
    end
    if (fetch_valid_q) begin
      slot_q[fetch_slot_q] <= ram_rdata;
    end
  end

  // A completed pair is written to the RAM one cycle later from registers
  // that drive only the macro inputs. A staging register shared with the
  // slots and the output path left a macro write-data pin that hold repair
  // could not close. A fetch waits for a cycle without this write, so it
  // never reads a pair whose write is still pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= pair_write;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_write) begin
      ram_addr_q <= write_pair;
    end
  end

  // The write data register loads in every cycle and is used only in the
  // cycle after a pair completes. An enable would add 2,048 multiplexers to
  // a unit near the cell limit of a layout build, and the register toggles
  // only while the chain shifts either way.
  always_ff @(posedge clk) begin
    ram_wdata_q <= ram_wdata;
  end

  scn_sram_sp #(
      .WORDS(Pairs),
      .WIDTH($bits(pair_t))
  ) u_row_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_write_q || fetch),
      .we   (ram_write_q),
      .addr (ram_write_q ? ram_addr_q : place_ptr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  assign read_pair = (fetch_valid_q && (fetch_slot_q == read_slot)) ? ram_rdata : slot_q[read_slot];
  assign read_row = slot_held_q[read_slot] ? read_pair[read_ptr_q[0]] : even_q;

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
      out_d.data[col] = read_row[col];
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
