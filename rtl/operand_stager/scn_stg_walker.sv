// ============================================================================
// scn_stg_walker.sv
// Two-level scratchpad address walker for one read lane
// ============================================================================

module scn_stg_walker
  import scn_pkg::*;
#(
    parameter int unsigned CountW = 10
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start_valid,
    input  logic                     start_tag,
    input  logic [    SpadAddrW-1:0] start_base,
    input  logic [       CountW-1:0] start_inner_count,
    input  logic [    SpadAddrW-1:0] start_inner_stride,
    input  logic [       CountW-1:0] start_outer_count,
    input  logic [    SpadAddrW-1:0] start_outer_stride,
    input  logic                     abort_valid,
    input  logic                     abort_tag,
    output logic                     walk_busy,
    output logic                     walk_tag,
    output logic [       CountW-1:0] walk_inner,
    input  logic                     walk_room,
    output logic                     load_valid,
    output logic [       CountW-1:0] load_inner,
    output logic                     req_valid,
    output logic [SpadWordAddrW-1:0] req_word_addr,
    output logic                     req_tag,
    output logic [       CountW-1:0] req_inner,
    input  logic                     req_ready
);

  // --------------------------------------------------------------------------
  // Walk position
  // --------------------------------------------------------------------------

  logic                     req_valid_q;
  logic [SpadWordAddrW-1:0] req_word_addr_q;
  logic                     req_tag_q;
  logic [       CountW-1:0] req_inner_q;
  logic                     busy_q;
  logic                     tag_q;
  logic [       CountW-1:0] inner_q;
  logic [       CountW-1:0] outer_q;
  logic [       CountW-1:0] inner_count_q;
  logic [       CountW-1:0] outer_count_q;
  logic [    SpadAddrW-1:0] inner_stride_q;
  logic [    SpadAddrW-1:0] outer_stride_q;
  logic [    SpadAddrW-1:0] addr_q;
  logic [    SpadAddrW-1:0] outer_base_q;
  logic [    SpadAddrW-1:0] inner_next_addr;
  logic [    SpadAddrW-1:0] outer_next_addr;
  logic                     inner_last;
  logic                     outer_last;
  logic                     slot_open;
  logic                     load;
  logic                     abort_hit;
  logic                     start;

  assign abort_hit = abort_valid && busy_q && (abort_tag == tag_q);
  assign start = start_valid && !busy_q && (start_inner_count != '0) && (start_outer_count != '0);
  assign slot_open = !req_valid_q || req_ready;
  assign load = busy_q && !abort_hit && walk_room && slot_open;
  assign inner_last = (inner_q == inner_count_q - CountW'(1));
  assign outer_last = (outer_q == outer_count_q - CountW'(1));
  assign inner_next_addr = addr_q + inner_stride_q;
  assign outer_next_addr = outer_base_q + outer_stride_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || abort_hit || (load && inner_last && outer_last)) begin
      busy_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q          <= 1'b0;
      inner_count_q  <= '0;
      outer_count_q  <= '0;
      inner_stride_q <= '0;
      outer_stride_q <= '0;
    end else if (start) begin
      tag_q          <= start_tag;
      inner_count_q  <= start_inner_count;
      outer_count_q  <= start_outer_count;
      inner_stride_q <= start_inner_stride;
      outer_stride_q <= start_outer_stride;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_q      <= '0;
      outer_q      <= '0;
      addr_q       <= '0;
      outer_base_q <= '0;
    end else if (start) begin
      inner_q      <= '0;
      outer_q      <= '0;
      addr_q       <= start_base;
      outer_base_q <= start_base;
    end else if (load) begin
      if (inner_last) begin
        inner_q      <= '0;
        outer_q      <= outer_q + CountW'(1);
        addr_q       <= outer_next_addr;
        outer_base_q <= outer_next_addr;
      end else begin
        inner_q <= inner_q + CountW'(1);
        addr_q  <= inner_next_addr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registered request
  // --------------------------------------------------------------------------


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (slot_open) begin
      req_valid_q <= load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_word_addr_q <= '0;
      req_tag_q       <= 1'b0;
      req_inner_q     <= '0;
    end else if (load) begin
      req_word_addr_q <= addr_q[SpadAddrW-1:4];
      req_tag_q       <= tag_q;
      req_inner_q     <= inner_q;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign walk_busy     = busy_q;
  assign walk_tag      = tag_q;
  assign walk_inner    = inner_q;
  assign load_valid    = load;
  assign load_inner    = inner_q;
  assign req_valid     = req_valid_q;
  assign req_word_addr = req_word_addr_q;
  assign req_tag       = req_tag_q;
  assign req_inner     = req_inner_q;

endmodule
