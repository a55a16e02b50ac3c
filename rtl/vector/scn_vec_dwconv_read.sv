// ============================================================================
// scn_vec_dwconv_read.sv
// Depthwise convolution item queue and read lanes
// ============================================================================

module scn_vec_dwconv_read
  import scn_pkg::*;
  import scn_vec_dwconv_pkg::*;
#(
    parameter int unsigned RD_LANES = VecRdLanes
) (
    input logic clk,
    input logic rst_n,

    // Tile start
    input logic            job_read_start,
    input logic [     3:0] job_read_in_fmt,
    input logic [CtxW-1:0] job_read_ctx,
    input logic            job_read_high_prio,

    // Items from the sequencer
    input  logic         seq_read_item_valid,
    output logic         read_seq_item_ready,
    input  scn_dw_item_t seq_read_item,

    // Oldest item, and the words and scale of the item popped a cycle earlier
    output logic                                          read_mac_head_valid,
    input  logic                                          mac_read_head_pop,
    output scn_dw_item_t                                  read_mac_head,
    output logic         [RD_LANES-1:0][SpadWordBits-1:0] read_mac_pop_words,
    output logic         [         7:0]                   read_mac_pop_scale,

    // Scratchpad read lanes
    output logic          [RD_LANES-1:0]                   read_spad_req_valid,
    output scn_spad_req_t [RD_LANES-1:0]                   read_spad_req,
    input  logic          [RD_LANES-1:0]                   spad_read_req_ready,
    input  logic          [RD_LANES-1:0][SpadWordBits-1:0] spad_read_rdata
);

  localparam int unsigned Entries = 8;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned PtrW = EntryW + 1;
  localparam int unsigned LaneBanks = 2;
  localparam int unsigned BankWords = Entries / LaneBanks;
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned ScaleLane = RD_LANES - 1;
  localparam logic [3:0] InFp32 = 4'd0;
  localparam logic [3:0] InMxfp8E4 = 4'd2;
  localparam logic [3:0] InMxfp8E5 = 4'd3;

  typedef struct packed {
    logic              valid;
    logic              word;
    logic [EntryW-1:0] entry;
  } return_t;

  // Word slot of one lane: the bank, then the row in the bank
  typedef struct packed {
    logic [BankAddrW-1:0] row;
    logic                 bank;
  } slot_t;

  // ----------------------------------------------------------------------------
  // Queue pointers
  // ----------------------------------------------------------------------------

  logic         [         3:0]               in_fmt_q;
  logic         [    PtrW-1:0]               write_ptr_q;
  logic         [    PtrW-1:0]               head_ptr_q;
  logic         [RD_LANES-1:0][    PtrW-1:0] issue_ptr_q;
  scn_dw_item_t [ Entries-1:0]               item_q;
  logic         [ Entries-1:0][RD_LANES-1:0] need_q;
  logic         [ Entries-1:0][RD_LANES-1:0] store_q;
  logic         [ Entries-1:0][RD_LANES-1:0] got_q;
  logic                                      push;
  logic                                      full;
  logic                                      mx_in;
  logic         [RD_LANES-1:0]               item_need;
  logic         [RD_LANES-1:0]               item_store;
  logic         [  EntryW-1:0]               head_entry;
  logic                                      lanes_past_head;

  assign full                = write_ptr_q - head_ptr_q == PtrW'(Entries);
  assign read_seq_item_ready = !full;
  assign push                = seq_read_item_valid && !full;
  assign head_entry          = head_ptr_q[EntryW-1:0];
  assign mx_in               = in_fmt_q != InFp32;

  // Lanes that one item reads, and those whose whole word it keeps. An MX
  // pixel keeps only its scale byte from the scale lane.
  always_comb begin
    item_need = '0;
    if (seq_read_item.weight) begin
      item_need = '1;
    end else if (!seq_read_item.padded) begin
      unique case (in_fmt_q)
        InFp32:               item_need = '1;
        InMxfp8E4, InMxfp8E5: item_need = RD_LANES'(3);
        default:              item_need = RD_LANES'(1);
      endcase
      if (mx_in) begin
        item_need[ScaleLane] = 1'b1;
      end
    end
    item_store = item_need;
    if (!seq_read_item.weight && mx_in) begin
      item_store[ScaleLane] = 1'b0;
    end
  end

  always_comb begin
    lanes_past_head = 1'b1;
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (issue_ptr_q[lane] == head_ptr_q) begin
        lanes_past_head = 1'b0;
      end
    end
  end

  assign read_mac_head_valid = head_ptr_q != write_ptr_q && lanes_past_head
                            && (got_q[head_entry] & need_q[head_entry]) == need_q[head_entry];

  always_ff @(posedge clk) begin
    if (job_read_start) begin
      in_fmt_q <= job_read_in_fmt;
    end
    if (push) begin
      item_q[write_ptr_q[EntryW-1:0]]  <= seq_read_item;
      need_q[write_ptr_q[EntryW-1:0]]  <= item_need;
      store_q[write_ptr_q[EntryW-1:0]] <= item_store;
    end
  end

  // ----------------------------------------------------------------------------
  // Lane requests
  // ----------------------------------------------------------------------------

  // Each lane walks the queue on its own and skips items that it does not
  // read, so a lane held by the bank arbiter delays only its own words.
  logic [RD_LANES-1:0]             lane_has_item;
  logic [RD_LANES-1:0]             lane_grant;
  logic [RD_LANES-1:0]             lane_step;
  logic [RD_LANES-1:0][EntryW-1:0] lane_entry;
  logic [    CtxW-1:0]             ctx_q;
  logic                            high_prio_q;

  always_ff @(posedge clk) begin
    if (job_read_start) begin
      ctx_q       <= job_read_ctx;
      high_prio_q <= job_read_high_prio;
    end
  end

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      lane_entry[lane] = issue_ptr_q[lane][EntryW-1:0];
      lane_has_item[lane] = issue_ptr_q[lane] != write_ptr_q;
      read_spad_req_valid[lane] = lane_has_item[lane] && need_q[lane_entry[lane]][lane];
      read_spad_req[lane].ctx = ctx_q;
      read_spad_req[lane].high_prio = high_prio_q;
      read_spad_req[lane].write = 1'b0;
      read_spad_req[lane].wdata = '0;
      read_spad_req[lane].word_addr = item_q[lane_entry[lane]].word_addr + SpadWordAddrW'(lane);
      if (lane == ScaleLane && !store_q[lane_entry[lane]][lane]) begin
        read_spad_req[lane].word_addr = item_q[lane_entry[lane]].scale_addr[SpadAddrW-1:4];
      end
    end
  end

  // Grants in a process of their own, so no elaborated mux chain joins the
  // readies to the requests they answer
  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      lane_grant[lane] = read_spad_req_valid[lane] && spad_read_req_ready[lane];
      lane_step[lane]  = lane_has_item[lane] && (!read_spad_req_valid[lane] || spad_read_req_ready[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      head_ptr_q  <= '0;
      issue_ptr_q <= '0;
    end else if (job_read_start) begin
      write_ptr_q <= '0;
      head_ptr_q  <= '0;
      issue_ptr_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + PtrW'(1);
      end
      if (mac_read_head_pop) begin
        head_ptr_q <= head_ptr_q + PtrW'(1);
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (lane_step[lane]) begin
          issue_ptr_q[lane] <= issue_ptr_q[lane] + PtrW'(1);
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Returns
  // ----------------------------------------------------------------------------

  return_t [RD_LANES-1:0][SpadRdLatency-1:0] return_q;
  logic    [ Entries-1:0][              7:0] scale_q;
  return_t [RD_LANES-1:0]                    landing;

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      landing[lane] = return_q[lane][SpadRdLatency-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= '0;
      got_q    <= '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        return_q[lane][0].valid <= lane_grant[lane];
        return_q[lane][0].word  <= store_q[lane_entry[lane]][lane];
        return_q[lane][0].entry <= lane_entry[lane];
        for (int stage = 1; stage < SpadRdLatency; stage++) begin
          return_q[lane][stage] <= return_q[lane][stage-1];
        end
      end
      if (mac_read_head_pop) begin
        got_q[head_entry] <= '0;
      end
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (landing[lane].valid) begin
          got_q[landing[lane].entry][lane] <= 1'b1;
        end
      end
    end
  end

  // Read data arrives exactly SpadRdLatency cycles after the grant
  always_ff @(posedge clk) begin
    if (landing[ScaleLane].valid && !landing[ScaleLane].word) begin
      scale_q[landing[ScaleLane].entry] <=
          spad_read_rdata[ScaleLane][8*item_q[landing[ScaleLane].entry].scale_addr[3:0]+:8];
    end
  end

  // ----------------------------------------------------------------------------
  // Word banks
  // ----------------------------------------------------------------------------

  // Each lane keeps its words in two single-port banks, which take the
  // lane's landings and the head's reads in turn. A landing that meets a
  // read of its bank waits one cycle in the lane's held word. The next
  // landing and the next read both go to the other bank, so the held word
  // always finds its bank free in the following cycle.
  logic  [RD_LANES-1:0]                   lane_land;
  logic  [RD_LANES-1:0]                   lane_read;
  slot_t [RD_LANES-1:0]                   land_slot_q;
  slot_t [RD_LANES-1:0]                   read_slot_q;
  logic  [RD_LANES-1:0]                   held_valid_q;
  slot_t [RD_LANES-1:0]                   held_slot_q;
  logic  [RD_LANES-1:0][SpadWordBits-1:0] held_word_q;
  logic  [RD_LANES-1:0]                   pop_bank_q;
  logic  [RD_LANES-1:0]                   land_blocked;

  always_comb begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      lane_land[lane] = landing[lane].valid && landing[lane].word;
      lane_read[lane] = mac_read_head_pop && store_q[head_entry][lane];
      land_blocked[lane] = lane_read[lane] && read_slot_q[lane].bank == land_slot_q[lane].bank
                        || held_valid_q[lane] && held_slot_q[lane].bank == land_slot_q[lane].bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_slot_q  <= '0;
      read_slot_q  <= '0;
      held_valid_q <= '0;
    end else if (job_read_start) begin
      land_slot_q  <= '0;
      read_slot_q  <= '0;
      held_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < RD_LANES; lane++) begin
        if (lane_land[lane]) begin
          land_slot_q[lane] <= land_slot_q[lane] + slot_t'(1);
        end
        if (lane_read[lane]) begin
          read_slot_q[lane] <= read_slot_q[lane] + slot_t'(1);
        end
        held_valid_q[lane] <= lane_land[lane] && land_blocked[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RD_LANES; lane++) begin
      if (lane_land[lane] && land_blocked[lane]) begin
        held_slot_q[lane] <= land_slot_q[lane];
        held_word_q[lane] <= spad_read_rdata[lane];
      end
      if (lane_read[lane]) begin
        pop_bank_q[lane] <= read_slot_q[lane].bank;
      end
    end
  end

  for (genvar lane = 0; lane < RD_LANES; lane++) begin : g_lane_bank
    logic [LaneBanks-1:0][SpadWordBits-1:0] bank_rdata;

    for (genvar bank = 0; bank < LaneBanks; bank++) begin : g_bank
      logic                 read_here;
      logic                 held_here;
      logic                 land_here;
      logic [BankAddrW-1:0] addr;

      assign read_here = lane_read[lane] && read_slot_q[lane].bank == 1'(bank);
      assign held_here = held_valid_q[lane] && held_slot_q[lane].bank == 1'(bank);
      assign land_here = lane_land[lane] && !land_blocked[lane]
                      && land_slot_q[lane].bank == 1'(bank);
      assign addr = read_here ? read_slot_q[lane].row
                  : held_here ? held_slot_q[lane].row : land_slot_q[lane].row;

      scn_sram_sp #(
          .WORDS(BankWords),
          .WIDTH(SpadWordBits)
      ) u_words (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (read_here || held_here || land_here),
          .we   (!read_here),
          .addr (addr),
          .wdata(held_here ? held_word_q[lane] : spad_read_rdata[lane]),
          .rdata(bank_rdata[bank])
      );
    end

    assign read_mac_pop_words[lane] = bank_rdata[pop_bank_q[lane]];
  end

  always_ff @(posedge clk) begin
    if (mac_read_head_pop) begin
      read_mac_pop_scale <= scale_q[head_entry];
    end
  end

  assign read_mac_head = item_q[head_entry];

endmodule
