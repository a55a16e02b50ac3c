// ============================================================================
// tb_top_pkg.sv
// Shared state and failure reporting of the top testbench
// ============================================================================

package tb_top_pkg;

  // --------------------------------------------------------------------------
  // AXI constants
  // --------------------------------------------------------------------------
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam int unsigned LineBytes = 64;
  localparam int unsigned NumLines = 8;

  // --------------------------------------------------------------------------
  // Test status
  // --------------------------------------------------------------------------
  string case_name = "tb_top";
  bit failed = 1'b0;

  function automatic void fail(input string reason);
    if (!failed) begin
      $display("TEST %s FAIL: %s", case_name, reason);
    end
    failed = 1'b1;
    $fatal(1, "%s", reason);
  endfunction

  function automatic string resp_name(input logic [1:0] resp);
    case (resp)
      RespOkay:   return "OKAY";
      2'b01:      return "EXOKAY";
      RespSlvErr: return "SLVERR";
      default:    return "DECERR";
    endcase
  endfunction

  // Accepts OKAY, SLVERR, DECERR or a number; returns 0 when the token is bad
  function automatic bit parse_resp(input string token, output logic [1:0] resp);
    case (token)
      "OKAY", "0":   resp = RespOkay;
      "SLVERR", "2": resp = RespSlvErr;
      "DECERR", "3": resp = RespDecErr;
      default: begin
        resp = RespOkay;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

endpackage
