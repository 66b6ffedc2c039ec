// Kuhn-Munkres proof reach

module pxt_review_km_prop
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic solve_done,
    input logic [IonCntW-1:0] sites
);

  logic       done_q;
  logic [1:0] done_count_q;

  // Count finished jobs from reset. The done flag holds until the next
  // start, so only its rising edge counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      done_count_q <= '0;
    end else begin
      done_q <= solve_done;
      if (solve_done && !done_q && done_count_q != 2'd3) begin
        done_count_q <= done_count_q + 1'b1;
      end
    end
  end

  // Reach the end of a second job, whose answer the bounded proof must see,
  // and of a second job with every site
  always_comb begin
    if (rst_n) begin
      cover (solve_done && !done_q && done_count_q == 2'd1);
      cover (solve_done && !done_q && done_count_q == 2'd1 && sites == IonCntW'(MaxIons));
    end
  end

endmodule

bind pxt_assign_km pxt_review_km_prop u_pxt_review_km_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .solve_done(solve_done),
    .sites     (sites)
);
