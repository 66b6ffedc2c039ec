// Stream buffer formal properties

module pxt_stream_prop #(
    parameter int unsigned Width    = 8,
    parameter int unsigned Depth    = 2,
    parameter bit          HasCount = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          Width-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          Width-1:0] out_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CntW = $clog2(Depth + 1);

  logic             push;
  logic             pop;
  logic             take;
  // The solver drives the pick
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic             pick;
  /* verilator lint_on UNDRIVEN */
  logic [ CntW-1:0] beats_q;
  logic             token_q;
  logic [ CntW-1:0] token_ahead_q;
  logic [Width-1:0] token_data_q;
  logic             hold_q;
  logic [Width-1:0] hold_data_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign take = push && pick && !token_q;

  // Count the beats inside and follow one tracked beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q       <= '0;
      token_q       <= 1'b0;
      token_ahead_q <= '0;
      token_data_q  <= '0;
      hold_q        <= 1'b0;
      hold_data_q   <= '0;
    end else begin
      beats_q <= beats_q + CntW'(push) - CntW'(pop);
      if (take) begin
        token_q       <= 1'b1;
        token_ahead_q <= beats_q - CntW'(pop);
        token_data_q  <= in_data;
      end else if (token_q && pop) begin
        if (token_ahead_q == '0) begin
          token_q <= 1'b0;
        end else begin
          token_ahead_q <= token_ahead_q - 1'b1;
        end
      end
      hold_q      <= out_valid && !out_ready;
      hold_data_q <= out_data;
    end
  end

  // Reach a full buffer and the exit of a beat that waited behind a full one
  always_comb begin
    if (rst_n) begin
      cover (32'(beats_q) == Depth && in_valid);
      cover (token_q && pop && 32'(token_ahead_q) + 1 == Depth);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (!HasCount || count == beats_q);
      assert (32'(beats_q) <= Depth);
      assert (in_ready == (32'(beats_q) < Depth));
      assert (out_valid == (beats_q != '0));
      assert (!token_q || token_ahead_q < beats_q);
      assert (!(token_q && pop && token_ahead_q == '0) || out_data == token_data_q);
      assert (!hold_q || (out_valid && out_data == hold_data_q));
    end
  end

endmodule
