// Assignment argmin behavioural model

// Stands in for the RTL tree of the same name, which needs 16 inputs or
// more, so that the solver can be proved at four ions. It keeps the ports,
// the one cycle of latency and the lowest index on equal keys.
/* verilator lint_off DECLFILENAME */
module pxt_assign_argmin #(
    parameter int unsigned Inputs = 4,
    parameter int unsigned KeyW   = 8,
    parameter int unsigned DataW  = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic [        Inputs-1:0][ KeyW-1:0] in_key,
    input  logic [        Inputs-1:0][DataW-1:0] in_data,
    output logic                                 out_valid,
    output logic [$clog2(Inputs)-1:0]            out_index,
    output logic [          KeyW-1:0]            out_key,
    output logic [         DataW-1:0]            out_data
);

  logic                         valid_q;
  logic [Inputs-1:0][ KeyW-1:0] key_q;
  logic [Inputs-1:0][DataW-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      key_q  <= in_key;
      data_q <= in_data;
    end
  end

  // Scan from the top, so that the lowest index wins a tie
  always_comb begin
    out_index = '0;
    out_key   = key_q[0];
    out_data  = data_q[0];
    for (int i = Inputs - 1; i >= 0; i--) begin
      if (key_q[i] <= out_key) begin
        out_index = $clog2(Inputs)'(i);
        out_key   = key_q[i];
        out_data  = data_q[i];
      end
    end
  end

  assign out_valid = valid_q;

endmodule
/* verilator lint_on DECLFILENAME */
