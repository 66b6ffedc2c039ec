// Fitter solver queue bound

module pxt_cover_fit_queue_prop (
    input logic       clk,
    input logic       rst_n,
    input logic       sys_valid,
    input logic       queue_in_ready,
    input logic [1:0] queue_count
);

  localparam int unsigned Period = 5;

  logic [Period-2:0] sys_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the last four cycles of systems
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_q <= '0;
    end else begin
      sys_q <= {sys_q[Period-3:0], sys_valid};
    end
  end

  // Environment: the row pipeline sends no two systems within five cycles
  // (proved by pxt_cover_fit_rows). The round start is free.
  always_comb begin
    if (rst_n) begin
      assume (!sys_valid || sys_q == '0);
    end
  end

  // At most one system waits and the queue never refuses one
  always_comb begin
    if (rst_n) begin
      assert (queue_count <= 2'd1);
      assert (queue_in_ready);
    end
  end

  // Reach a system that waits the whole period
  always_comb begin
    if (rst_n) begin
      cover (sys_valid && queue_count == 2'd1);
    end
  end

endmodule

bind pxt_fit_solve pxt_cover_fit_queue_prop u_pxt_cover_fit_queue_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .sys_valid     (sys_valid),
    .queue_in_ready(queue_in_ready),
    .queue_count   (queue_count)
);
