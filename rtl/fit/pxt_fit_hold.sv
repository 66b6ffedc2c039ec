// Hold a solver value for the periods that follow

module pxt_fit_hold #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Stages = 1,
    parameter int unsigned From   = 0,
    parameter int unsigned Period = 5,
    parameter int unsigned AtW    = 1
) (
    input  logic             clk,
    input  logic [  AtW-1:0] at,
    input  logic [Width-1:0] value,
    output logic [Width-1:0] held [Stages+1]
);

  // Stage j holds the value From + j * Period to From + j * Period + Period - 1
  // cycles after entry. A system enters at most once a period, so each stage
  // moves on in the last cycle that its value is needed.
  logic [Width-1:0] stage_q[Stages];

  if (Stages < 1 || From + Stages * Period > AtW) begin : g_bad_size
    $error("pxt_fit_hold: stages beyond the solver's length");
  end

  always_ff @(posedge clk) begin
    if (at[From+Period-1]) begin
      stage_q[0] <= value;
    end
    for (int j = 1; j < Stages; j++) begin
      if (at[From+(j+1)*Period-1]) begin
        stage_q[j] <= stage_q[j-1];
      end
    end
  end

  always_comb begin
    held[0] = value;
    for (int j = 0; j < Stages; j++) begin
      held[j+1] = stage_q[j];
    end
  end

endmodule
