// ============================================================================
// scn_cmd_run_step.sv
// Next tile position of a compute job
// ============================================================================

module scn_cmd_run_step
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  scn_cmd_run_t step_run,
    output scn_cmd_run_t step_run_next,
    output logic         step_s_last
);

  logic                   k_wrap;
  logic                   n_wrap;
  logic                   m_wrap;
  logic                   g_wrap;
  logic                   j_wrap;
  logic                   c_carry;
  logic [  DimW-1:0]      c_next;
  logic [       1:0]      kx_carry;
  logic [       1:0][7:0] kx_next;
  logic [       1:0][7:0] ky_next;
  logic                   ox_carry;
  logic [  DimW-1:0]      ox_next;
  logic [  DimW-1:0]      oy_next;
  logic [GroupW-1:0]      g_ocp_next;

  assign k_wrap  = step_run.k_idx == step_run.k_last;
  assign n_wrap  = step_run.n_idx == step_run.n_last;
  assign m_wrap  = step_run.m_idx == step_run.m_last;
  assign g_wrap  = step_run.g_idx == step_run.g_last;
  assign j_wrap  = step_run.j_idx == step_run.j_last;

  // Each step is a compare and two adds side by side, so no stage holds more
  // than one add. The kernel position moves by the quotient of the K range
  // over the channel pitch, plus one when the channel offset wraps.
  assign c_carry = step_run.c >= step_run.step.c_wrap;
  assign c_next  = c_carry ? step_run.c - step_run.step.c_wrap : step_run.c + step_run.step.c_step;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      kx_carry[i] = step_run.kx >= step_run.step.kx_wrap[i];
      kx_next[i]  = kx_carry[i] ? step_run.kx - step_run.step.kx_wrap[i]
                                : step_run.kx + step_run.step.kx_step[i];
      ky_next[i] = step_run.ky + step_run.step.ky_step[i] + 8'(kx_carry[i]);
    end
  end

  assign g_ocp_next = step_run.g_ocp + GroupW'(step_run.step.ocp);
  assign ox_carry = step_run.ox >= step_run.step.ox_wrap;
  assign ox_next = ox_carry ? step_run.ox - step_run.step.ox_wrap : step_run.ox + step_run.step.ox_step;
  assign oy_next = step_run.oy + step_run.step.oy_step + DimW'(ox_carry);

  always_comb begin
    step_run_next = step_run;
    case (step_run.kind)
      KIND_CONV: begin
        if (!k_wrap) begin
          step_run_next.k_idx = step_run.k_idx + KTileIdxW'(1);
          step_run_next.c     = c_next;
          step_run_next.kx    = kx_next[c_carry];
          step_run_next.ky    = ky_next[c_carry];
        end else begin
          step_run_next.k_idx = '0;
          step_run_next.c     = '0;
          step_run_next.kx    = '0;
          step_run_next.ky    = '0;
          if (!n_wrap) begin
            step_run_next.n_idx = step_run.n_idx + TileIdxW'(1);
            step_run_next.col   = step_run.col + GroupW'(32);
          end else begin
            step_run_next.n_idx = '0;
            step_run_next.col   = step_run.g_ocp;
            if (!m_wrap) begin
              step_run_next.m_idx = step_run.m_idx + TileIdxW'(1);
              step_run_next.ox    = ox_next;
              step_run_next.oy    = oy_next;
            end else begin
              step_run_next.m_idx = '0;
              step_run_next.ox    = '0;
              step_run_next.oy    = '0;
              if (!g_wrap) begin
                step_run_next.g_idx = step_run.g_idx + DimW'(1);
                step_run_next.g_chp = step_run.g_chp + GroupW'(step_run.step.chp);
                step_run_next.g_ocp = g_ocp_next;
                step_run_next.col   = g_ocp_next;
              end else begin
                step_run_next.valid = 1'b0;
              end
            end
          end
        end
      end

      KIND_ATTN: begin
        if (!step_run.pv) begin
          if (!k_wrap) begin
            step_run_next.k_idx = step_run.k_idx + KTileIdxW'(1);
          end else begin
            step_run_next.k_idx = '0;
            step_run_next.pv    = 1'b1;
            step_run_next.j_idx = '0;
          end
        end else if (!j_wrap) begin
          step_run_next.j_idx = step_run.j_idx + TileIdxW'(1);
        end else begin
          step_run_next.j_idx = '0;
          step_run_next.pv    = 1'b0;
          if (!n_wrap) begin
            step_run_next.n_idx = step_run.n_idx + TileIdxW'(1);
          end else begin
            step_run_next.n_idx = '0;
            if (!m_wrap) begin
              step_run_next.m_idx = step_run.m_idx + TileIdxW'(1);
            end else begin
              step_run_next.valid = 1'b0;
            end
          end
        end
      end

      KIND_VECTOR: begin
        if (!n_wrap) begin
          step_run_next.n_idx = step_run.n_idx + TileIdxW'(1);
        end else begin
          step_run_next.n_idx = '0;
          if (!m_wrap) begin
            step_run_next.m_idx = step_run.m_idx + TileIdxW'(1);
            step_run_next.ox    = ox_next;
            step_run_next.oy    = oy_next;
          end else begin
            step_run_next.valid = 1'b0;
          end
        end
      end

      default: begin
        if (!k_wrap) begin
          step_run_next.k_idx = step_run.k_idx + KTileIdxW'(1);
        end else begin
          step_run_next.k_idx = '0;
          if (!n_wrap) begin
            step_run_next.n_idx = step_run.n_idx + TileIdxW'(1);
          end else begin
            step_run_next.n_idx = '0;
            if (!m_wrap) begin
              step_run_next.m_idx = step_run.m_idx + TileIdxW'(1);
            end else begin
              step_run_next.valid = 1'b0;
            end
          end
        end
      end
    endcase
  end

  // The last S range of a key tile
  assign step_s_last = step_run.kind == KIND_ATTN && !step_run.pv && k_wrap;

endmodule
