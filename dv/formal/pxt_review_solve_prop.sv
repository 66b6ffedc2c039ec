// Solver queue and schedule formal properties

module pxt_review_solve_prop (
    input logic        clk,
    input logic        rst_n,
    input logic        round_start,
    input logic        sys_valid,
    input logic        queue_in_ready,
    input logic        queue_out_valid,
    input logic        queue_pop,
    input logic [ 1:0] queue_count,
    input logic [89:0] at,
    input logic [ 2:0] phase,
    input logic        upd_valid
);

  localparam int unsigned Period = 5;

  logic [2:0] gap_q;
  logic [7:0] taken_q;
  logic [7:0] updated_q;
  logic [7:0] in_flight;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count cycles since the last system, and systems taken and updated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q     <= 3'(Period);
      taken_q   <= '0;
      updated_q <= '0;
    end else begin
      if (sys_valid) begin
        gap_q <= 3'd1;
      end else if (gap_q != 3'(Period)) begin
        gap_q <= gap_q + 1'b1;
      end
      if (sys_valid && queue_in_ready) begin
        taken_q <= taken_q + 1'b1;
      end
      if (upd_valid) begin
        updated_q <= updated_q + 1'b1;
      end
    end
  end

  assign in_flight = 8'($countones(at)) + 8'(queue_count) + 8'(upd_valid);

  // Environment: the row pipeline sends at most one system a period, and a
  // round starts only on an idle solver, with no system in that cycle
  always_comb begin
    if (rst_n) begin
      assume (!sys_valid || gap_q == 3'(Period));
      assume (!round_start || (at == '0 && !queue_out_valid && !upd_valid && !sys_valid));
    end
  end

  // Reach a system arriving as the one before leaves the queue, and three
  // systems in flight
  always_comb begin
    if (rst_n) begin
      cover (sys_valid && queue_pop);
      cover (upd_valid && at[85] && queue_out_valid);
    end
  end

  // The queue takes every system and holds at most one between periods,
  // systems enter a period apart, and every system taken leaves exactly once
  always_comb begin
    if (rst_n) begin
      assert (!sys_valid || queue_in_ready);
      assert (queue_count <= 2'd1);
      assert (!queue_pop || at[Period-2:0] == '0);
      assert (taken_q - updated_q == in_flight);
    end
  end

  // Lemma: a system k + 1 cycles after entry sees the period at k + 1
  always_comb begin
    if (rst_n) begin
      for (int unsigned k = 0; k < 90; k++) begin
        assert (!at[k] || 32'(phase) == (k + 1) % Period);
      end
    end
  end

endmodule

bind pxt_fit_solve pxt_review_solve_prop u_pxt_review_solve_prop (
    .clk            (clk),
    .rst_n          (rst_n),
    .round_start    (round_start),
    .sys_valid      (sys_valid),
    .queue_in_ready (queue_in_ready),
    .queue_out_valid(queue_out_valid),
    .queue_pop      (queue_pop),
    .queue_count    (queue_count),
    .at             (at),
    .phase          (phase_q),
    .upd_valid      (upd_valid)
);
