// ============================================================================
// tb_epi_pkg.sv
// Epilogue rates, stalls and attention order
// ============================================================================

package tb_epi_pkg;

  localparam int unsigned NumCtx = 8;

  // Block classes of the epilogue measurements
  localparam int unsigned ClassGemm = 0;
  localparam int unsigned ClassGelu = 1;
  localparam int unsigned ClassAttnS = 2;
  localparam int unsigned ClassAttnPv = 3;
  localparam int unsigned ClassAttnLast = 4;
  localparam int unsigned NumClasses = 5;

  // --------------------------------------------------------------------------
  // Rates of array blocks at the epilogue input
  // --------------------------------------------------------------------------
  int unsigned blocks[NumClasses];
  real worst_rate[NumClasses];
  real worst_span[NumClasses];
  longint unsigned worst_at[NumClasses];

  // --------------------------------------------------------------------------
  // Stalls and rows in flight
  // --------------------------------------------------------------------------
  longint unsigned quant_stall[NumCtx];
  longint unsigned quant_stall_cls[NumClasses];
  longint unsigned wb_wait[NumCtx];
  longint unsigned rows_in[NumCtx];
  longint unsigned rows_out[NumCtx];
  longint unsigned chain_wait_worst = 0;
  longint unsigned chain_wait_at = 0;

  // --------------------------------------------------------------------------
  // Attention order checks
  // --------------------------------------------------------------------------
  int unsigned pv_checked = 0;
  int unsigned attn_blocks_ordered = 0;

  function automatic string class_name(input int unsigned cls);
    case (cls)
      ClassGemm:     return "gemm";
      ClassGelu:     return "gelu";
      ClassAttnS:    return "attn_s";
      ClassAttnPv:   return "attn_pv";
      ClassAttnLast: return "attn_last";
      default:       return "unknown";
    endcase
  endfunction

  function automatic int class_of_name(input string name);
    for (int cls = 0; cls < NumClasses; cls++) begin
      if (class_name(cls) == name) return cls;
    end
    return -1;
  endfunction

  function automatic void clear_ctx(input int unsigned ctx);
    rows_in[ctx]  = 0;
    rows_out[ctx] = 0;
  endfunction

endpackage
