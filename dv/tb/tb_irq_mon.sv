// ============================================================================
// tb_irq_mon.sv
// Interrupt edge recorder
// ============================================================================

module tb_irq_mon #(
    parameter int unsigned Lines = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input longint unsigned             cycle,
    input logic            [Lines-1:0] irq
);

  typedef struct {
    int unsigned     line;
    bit              rising;
    longint unsigned cycle;
  } irq_edge_t;

  irq_edge_t                   edges    [    $];
  int unsigned                 rises    [Lines];
  int unsigned                 falls    [Lines];
  longint unsigned             last_rise[Lines];
  logic            [Lines-1:0] irq_q;

  initial begin
    irq_q = '0;
    foreach (rises[line]) begin
      rises[line] = 0;
      falls[line] = 0;
      last_rise[line] = 0;
    end
  end

  always @(posedge clk) begin
    for (int line = 0; line < Lines; line++) begin
      if (irq[line] === 1'b1 && irq_q[line] !== 1'b1) begin
        edges.push_back('{line: line, rising: 1'b1, cycle: cycle});
        rises[line]++;
        last_rise[line] = cycle;
      end else if (irq[line] !== 1'b1 && irq_q[line] === 1'b1) begin
        edges.push_back('{line: line, rising: 1'b0, cycle: cycle});
        falls[line]++;
      end
    end
    irq_q <= irq;
  end

  function automatic void print_edges();
    foreach (edges[i]) begin
      $display("IRQ %0d %s at cycle %0d", edges[i].line, edges[i].rising ? "rise" : "fall",
               edges[i].cycle);
    end
  endfunction

endmodule
