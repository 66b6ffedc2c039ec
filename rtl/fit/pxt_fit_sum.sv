// Sum of rows

module pxt_fit_sum #(
    parameter int unsigned Width = 34,
    parameter int unsigned Rows  = 3
) (
    input  logic [Width-1:0] rows[Rows],
    output logic [Width-1:0] sum
);

  if (Rows < 1) begin : g_bad_rows
    $error("pxt_fit_sum: Rows must be at least 1");
  end

  // Add every row, wrapping at Width bits
  always_comb begin
    sum = '0;
    for (int r = 0; r < int'(Rows); r++) begin
      sum = sum + rows[r];
    end
  end

endmodule
