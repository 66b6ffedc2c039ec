// Formal reset assumption

module pxt_formal_reset (
    input logic clk,
    input logic rst_n
);

  // Formal only: the start flag is the one register that relies on its
  // initial value, to hold the reset low in the first cycle.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Mark the first cycle
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Hold the reset low in the first cycle, high after it
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

endmodule
