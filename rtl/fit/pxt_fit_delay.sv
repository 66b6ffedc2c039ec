// Delay line with stage enables

module pxt_fit_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  logic [Depth-1:0] valid_q;
  logic [Width-1:0] data_q  [Depth];

  if (Depth < 1) begin : g_bad_depth
    $error("pxt_fit_delay: Depth must be at least 1");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid;
      for (int s = 1; s < Depth; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_q[0] <= in_data;
    end
    for (int s = 1; s < Depth; s++) begin
      if (valid_q[s-1]) begin
        data_q[s] <= data_q[s-1];
      end
    end
  end

  assign out_data = data_q[Depth-1];

endmodule
