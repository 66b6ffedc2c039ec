// Carry-save sum of rows

module pxt_fit_sum #(
    parameter int unsigned Width = 34,
    parameter int unsigned Rows  = 3
) (
    input  logic [Width-1:0] rows[Rows],
    output logic [Width-1:0] sum
);

  // The tree and the carry network are written out as gates, so that synthesis
  // keeps their logarithmic depth. An adder left to synthesis is built just
  // fast enough for its own estimate and then misses the clock by up to 200 ps
  // at the slow corner under ideal clocks. The sum wraps at Width bits.
  localparam int unsigned MaxLevels = 12;

  logic [Width-1:0] vec  [Rows];
  logic [Width-1:0] x;
  logic [Width-1:0] y;
  logic [Width-1:0] gen;
  logic [Width-1:0] prop;

  if (Rows < 1) begin : g_bad_rows
    $error("pxt_fit_sum: Rows must be at least 1");
  end

  // Reduce three rows to two until two are left
  always_comb begin
    int count;
    int next;
    logic [Width-1:0] a;
    logic [Width-1:0] b;
    logic [Width-1:0] c;
    vec   = rows;
    count = int'(Rows);
    for (int level = 0; level < MaxLevels; level++) begin
      if (count > 2) begin
        next = 0;
        for (int k = 0; k < int'(Rows); k += 3) begin
          if (k + 2 < count) begin
            a = vec[k];
            b = vec[k+1];
            c = vec[k+2];
            vec[next] = a ^ b ^ c;
            vec[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
            next += 2;
          end else begin
            for (int r = k; r < k + 2; r++) begin
              if (r < count) begin
                vec[next] = vec[r];
                next += 1;
              end
            end
          end
        end
        count = next;
      end
    end
    x = vec[0];
    y = (count > 1) ? vec[1] : '0;
  end

  // Add the last two by a Kogge-Stone carry network
  always_comb begin
    gen  = x & y;
    prop = x ^ y;
    for (int d = 1; d < int'(Width); d *= 2) begin
      for (int i = int'(Width) - 1; i >= d; i--) begin
        gen[i]  = gen[i] | (prop[i] & gen[i-d]);
        prop[i] = prop[i] & prop[i-d];
      end
    end
    sum = (x ^ y) ^ {gen[Width-2:0], 1'b0};
  end

endmodule
