// First clock edge flag

module pxt_first_edge (
    input  logic clk,
    output logic edge_seen
);

  // Start low with no reset, so that the reset checks skip the first clock
  // edge. A random start can leave the internal reset low with no falling
  // edge, and the simulator then clears the flops only at that edge, where
  // the level holds them cleared in silicon.
  /* verilator lint_off PROCASSINIT */
  bit seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) seen <= 1'b1;

  assign edge_seen = seen;

endmodule
