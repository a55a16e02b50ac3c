// ============================================================================
// scn_stg_wordbuf.sv
// Tagged scratchpad word buffer with read credits
// ============================================================================

module scn_stg_wordbuf
  import scn_pkg::*;
#(
    parameter  int unsigned DEPTH  = 3,
    localparam int unsigned PtrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    reserve,
    input  logic                    write_valid,
    input  logic                    write_tag,
    input  logic [SpadWordBits-1:0] write_word,
    input  logic                    pop,
    input  logic                    dead_valid,
    input  logic                    dead_tag,
    output logic                    room,
    output logic                    room_two,
    output logic [             1:0] next_valid,
    output logic [             1:0] next_tag,
    output logic                    head_valid,
    output logic                    head_tag,
    output logic [SpadWordBits-1:0] head_word,
    output logic                    dead_held
);

  localparam logic [PtrW-1:0] LastEntry = PtrW'(DEPTH - 1);

  logic [       DEPTH-1:0] entry_valid_q;
  logic [       DEPTH-1:0] entry_tag_q;
  logic [SpadWordBits-1:0] entry_word_q  [DEPTH];
  logic [        PtrW-1:0] write_ptr_q;
  logic [        PtrW-1:0] read_ptr_q;
  logic [      CountW-1:0] credit_q;
  logic                    head_dead;
  logic                    take;

  // --------------------------------------------------------------------------
  // Head and purge
  // --------------------------------------------------------------------------

  // Words of a cancelled tile sit behind the words of the tile in flight, so
  // they are dropped as they reach the head.
  assign head_valid = entry_valid_q[read_ptr_q];
  assign head_tag   = entry_tag_q[read_ptr_q];
  assign head_word  = entry_word_q[read_ptr_q];
  assign head_dead  = head_valid && dead_valid && (head_tag == dead_tag);
  assign take       = head_valid && (pop || head_dead);

  always_comb begin
    dead_held = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      dead_held |= entry_valid_q[e] && dead_valid && (entry_tag_q[e] == dead_tag);
    end
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  assign room     = (credit_q < CountW'(DEPTH));
  assign room_two = (CountW'(credit_q + CountW'(1)) < CountW'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (reserve ^ take) begin
      credit_q <= reserve ? credit_q + CountW'(1) : credit_q - CountW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Next-cycle view
  // --------------------------------------------------------------------------

  // The first two entries from the head as they will stand after this
  // cycle's take and write, for readiness that is registered a cycle ahead
  logic [PtrW-1:0] next_head;

  assign next_head = !take ? read_ptr_q : (read_ptr_q == LastEntry) ? '0 : read_ptr_q + PtrW'(1);

  for (genvar k = 0; k < 2; k++) begin : g_next
    if (k < DEPTH) begin : g_entry
      logic [  PtrW:0] index;
      logic [PtrW-1:0] slot;
      logic            written;

      assign index = (PtrW + 1)'(next_head) + (PtrW + 1)'(k);
      assign slot = (index >= (PtrW + 1)'(DEPTH)) ? PtrW'(index - (PtrW + 1)'(DEPTH)) : PtrW'(index);
      assign written = write_valid && (write_ptr_q == slot);
      assign next_valid[k] = written || (entry_valid_q[slot] && !(take && (slot == read_ptr_q)));
      assign next_tag[k] = written ? write_tag : entry_tag_q[slot];
    end else begin : g_none
      assign next_valid[k] = 1'b0;
      assign next_tag[k]   = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (write_valid) begin
      write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (take) begin
      read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + PtrW'(1);
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic write_here;
    logic take_here;

    assign write_here = write_valid && (write_ptr_q == PtrW'(e));
    assign take_here  = take && (read_ptr_q == PtrW'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[e] <= 1'b0;
      end else if (write_here || take_here) begin
        entry_valid_q[e] <= write_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_tag_q[e] <= 1'b0;
      end else if (write_here) begin
        entry_tag_q[e] <= write_tag;
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        entry_word_q[e] <= write_word;
      end
    end
  end

endmodule
