// ============================================================================
// scn_stg_restore.sv
// Accumulator restore prefetch buffer and chain pass
// ============================================================================

module scn_stg_restore
  import scn_pkg::*;
#(
    parameter  int unsigned Rows      = ArrayRows,
    parameter  int unsigned Cols      = ArrayCols,
    localparam int unsigned Lanes     = 2,
    localparam int unsigned RowBytes  = Cols * Fp32W / 8,
    localparam int unsigned RowWords  = RowBytes / SpadWordB,
    localparam int unsigned AreaWords = Rows * RowWords,
    localparam int unsigned LaneWords = AreaWords / Lanes,
    localparam int unsigned Banks     = (RowWords > Lanes) ? RowWords : Lanes,
    localparam int unsigned LaneBanks = Banks / Lanes,
    localparam int unsigned WideRows  = Banks / RowWords,
    localparam int unsigned SlotW     = $clog2(LaneBanks),
    localparam int unsigned WideW     = $clog2(WideRows),
    localparam int unsigned BankW     = $clog2(AreaWords / Banks),
    localparam int unsigned RowW      = $clog2(Rows),
    localparam int unsigned CountW    = $clog2(LaneWords + 1)
) (
    input logic clk,
    input logic rst_n,

    // Control
    input  logic                 start_valid,
    input  logic [     CtxW-1:0] start_ctx,
    input  logic                 start_high_prio,
    input  logic [SpadAddrW-1:0] start_base,
    input  logic                 abort,
    input  logic                 consume,
    input  logic                 chain_ok,
    output logic                 restore_idle,
    output logic                 restore_busy,
    output logic [     CtxW-1:0] restore_ctx,
    output logic                 restore_loaded,
    output logic                 restore_chain_event,

    // Scratchpad lanes
    output logic          [Lanes-1:0]                   spad_req_valid,
    output scn_spad_req_t [Lanes-1:0]                   spad_req,
    input  logic          [Lanes-1:0]                   spad_req_ready,
    input  logic          [Lanes-1:0]                   spad_rdata_valid,
    input  logic          [Lanes-1:0][SpadWordBits-1:0] spad_rdata,

    // Chain
    output logic                  restore_valid,
    output logic [Cols*Fp32W-1:0] restore_row,
    input  logic                  restore_ready
);

  typedef enum logic [2:0] {
    RestoreIdle,
    RestoreFetch,
    RestoreDrain,
    RestoreFull,
    RestorePass,
    RestoreLoaded
  } restore_state_e;

  restore_state_e                                state_q;
  logic           [ CtxW-1:0]                    ctx_q;
  logic                                          high_prio_q;
  logic           [Lanes-1:0]                    walk_busy;
  logic           [Lanes-1:0]                    req_valid;
  logic           [Lanes-1:0][SpadWordAddrW-1:0] req_word_addr;
  logic           [Lanes-1:0][       CountW-1:0] returned_q;
  logic           [Lanes-1:0][       CountW-1:0] inflight_q;
  logic                                          all_returned;
  logic                                          lanes_quiet;
  logic           [   RowW:0]                    rows_read_q;
  logic           [   RowW:0]                    rows_sent_q;
  logic                                          pass_done;
  logic                                          pass_start;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  assign all_returned = (returned_q[0] == CountW'(LaneWords))
                        && (returned_q[1] == CountW'(LaneWords));
  assign lanes_quiet  = (walk_busy == '0) && (req_valid == '0)
                        && (inflight_q[0] == '0) && (inflight_q[1] == '0);
  assign pass_start = (state_q == RestoreFull) && chain_ok && !abort;
  assign pass_done    = (state_q == RestorePass) && restore_valid && restore_ready
                        && (rows_sent_q == (RowW + 1)'(Rows - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RestoreIdle;
    end else begin
      unique case (state_q)
        RestoreIdle: begin
          if (start_valid) state_q <= RestoreFetch;
        end
        RestoreFetch: begin
          if (abort) state_q <= RestoreDrain;
          else if (all_returned) state_q <= RestoreFull;
        end
        RestoreDrain: begin
          if (lanes_quiet) state_q <= RestoreIdle;
        end
        RestoreFull: begin
          if (abort) state_q <= RestoreIdle;
          else if (chain_ok) state_q <= RestorePass;
        end
        RestorePass: begin
          if (abort) state_q <= RestoreIdle;
          else if (pass_done) state_q <= RestoreLoaded;
        end
        RestoreLoaded: begin
          if (abort || consume) state_q <= RestoreIdle;
        end
        default: state_q <= RestoreIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q       <= '0;
      high_prio_q <= 1'b0;
    end else if (start_valid && (state_q == RestoreIdle)) begin
      ctx_q       <= start_ctx;
      high_prio_q <= start_high_prio;
    end
  end

  // --------------------------------------------------------------------------
  // Save area reads
  // --------------------------------------------------------------------------

  // Lane l reads the words l, l + 2, l + 4 and so on of the save area
  logic fetch_start;

  assign fetch_start = start_valid && (state_q == RestoreIdle);

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    // The restore walk needs no tags, credits or indices
    /* verilator lint_off UNUSEDSIGNAL */
    logic walk_tag;
    logic [9:0] walk_inner;
    logic walk_tag_next;
    logic [9:0] walk_inner_next;
    logic load_valid;
    logic [9:0] load_inner;
    logic req_tag;
    logic [9:0] req_inner;
    logic walk_free;
    logic req_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    scn_stg_walker #(
        .CountW(10)
    ) u_walker (
        .clk               (clk),
        .rst_n             (rst_n),
        .start_valid       (fetch_start),
        .start_tag         (1'b0),
        .start_conv        (1'b0),
        .start_base        (start_base + SpadAddrW'(SpadWordB * l)),
        .start_inner_count (10'(LaneWords)),
        .start_inner_stride(SpadAddrW'(SpadWordB * Lanes)),
        .start_outer_count (10'd1),
        .start_outer_stride('0),
        .start_conv_cfg    ('0),
        .abort_valid       (abort),
        .abort_tag         (1'b0),
        .walk_busy         (walk_busy[l]),
        .walk_free         (walk_free),
        .walk_tag          (walk_tag),
        .walk_inner        (walk_inner),
        .walk_tag_next     (walk_tag_next),
        .walk_inner_next   (walk_inner_next),
        .walk_room         (1'b1),
        .conv_cfg          ('0),
        .conv_row          ('0),
        .load_valid        (load_valid),
        .load_inner        (load_inner),
        .req_valid         (req_valid[l]),
        .req_pad           (req_pad),
        .req_word_addr     (req_word_addr[l]),
        .req_tag           (req_tag),
        .req_inner         (req_inner),
        .req_ready         (spad_req_ready[l])
    );

    always_comb begin
      spad_req[l]           = '0;
      spad_req[l].ctx       = ctx_q;
      spad_req[l].high_prio = high_prio_q;
      spad_req[l].word_addr = req_word_addr[l];
    end

    assign spad_req_valid[l] = req_valid[l];

    logic grant;

    assign grant = req_valid[l] && spad_req_ready[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[l] <= '0;
      end else if (grant ^ spad_rdata_valid[l]) begin
        inflight_q[l] <= grant ? inflight_q[l] + CountW'(1) : inflight_q[l] - CountW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        returned_q[l] <= '0;
      end else if (fetch_start) begin
        returned_q[l] <= '0;
      end else if (spad_rdata_valid[l] && (state_q == RestoreFetch)) begin
        returned_q[l] <= returned_q[l] + CountW'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Restore buffer
  // --------------------------------------------------------------------------

  // Area word a sits in bank a mod Banks, so one read returns a whole row.
  // Lane l fills the banks l, l + 2, l + 4 and so on in turn. A row narrower
  // than the two lanes leaves WideRows rows side by side in one address, and
  // the pass selects its row from them.
  logic [     Banks-1:0][SpadWordBits-1:0] bank_rdata;
  logic                                    read_issue;
  logic [      RowW-1:0]                   read_row;
  logic [     BankW-1:0]                   read_addr;
  logic [Cols*Fp32W-1:0]                   bank_row;

  assign read_addr = BankW'(read_row >> WideW);

  for (genvar w = 0; w < Banks; w++) begin : g_bank
    localparam int unsigned Lane = w % Lanes;
    localparam int unsigned Slot = w / Lanes;

    logic             write_here;
    logic [BankW-1:0] write_addr;

    assign write_here = spad_rdata_valid[Lane] && (state_q == RestoreFetch)
                        && ((returned_q[Lane] & CountW'(LaneBanks - 1)) == CountW'(Slot));
    assign write_addr = BankW'(returned_q[Lane] >> SlotW);

    scn_sram_sp #(
        .WORDS(AreaWords / Banks),
        .WIDTH(SpadWordBits)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (write_here || read_issue),
        .we   (write_here),
        .addr (write_here ? write_addr : read_addr),
        .wdata(spad_rdata[Lane]),
        .rdata(bank_rdata[w])
    );
  end

  if (WideRows > 1) begin : g_wide
    logic [WideW-1:0] read_row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (read_issue) begin
        read_row_q <= read_row[WideW-1:0];
      end
    end

    assign bank_row = bank_rdata[RowWords*int'(read_row_q)+:RowWords];
  end else begin : g_full
    assign bank_row = bank_rdata;
  end

  // --------------------------------------------------------------------------
  // Chain pass
  // --------------------------------------------------------------------------

  // Row 31 goes first, so after 32 shifts every row sits where it was saved
  logic                  pipe_valid_q;
  logic                  out_valid_q;
  logic [Cols*Fp32W-1:0] out_row_q;
  logic                  move;

  assign move = pipe_valid_q && (!out_valid_q || restore_ready);
  assign read_issue = (state_q == RestorePass) && !abort && (rows_read_q != (RowW + 1)'(Rows))
                      && (!pipe_valid_q || move);
  assign read_row = RowW'(Rows - 1) - rows_read_q[RowW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_read_q <= '0;
    end else if (pass_start) begin
      rows_read_q <= '0;
    end else if (read_issue) begin
      rows_read_q <= rows_read_q + (RowW + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_sent_q <= '0;
    end else if (pass_start) begin
      rows_sent_q <= '0;
    end else if (restore_valid && restore_ready) begin
      rows_sent_q <= rows_sent_q + (RowW + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else if (abort || (state_q != RestorePass)) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= read_issue || (pipe_valid_q && !move);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (abort || (state_q != RestorePass)) begin
      out_valid_q <= 1'b0;
    end else if (move) begin
      out_valid_q <= 1'b1;
    end else if (restore_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      out_row_q <= bank_row;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign restore_valid       = out_valid_q;
  assign restore_row         = out_row_q;
  assign restore_idle        = (state_q == RestoreIdle);
  assign restore_busy        = (state_q != RestoreIdle);
  assign restore_ctx         = ctx_q;
  assign restore_loaded      = (state_q == RestoreLoaded);
  assign restore_chain_event = pass_start || pass_done || (abort && (state_q == RestorePass));

endmodule
