// CORDIC unit with free results

// Stands in for the RTL unit of the same name and keeps its ports
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
module pxt_track_cordic
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cordic_start,
    input  logic                      cordic_vector,
    input  logic        [ AngleW-1:0] cordic_angle,
    input  logic signed [RotSumW-1:0] cordic_x,
    input  logic signed [RotSumW-1:0] cordic_y,
    output logic                      cordic_busy,
    output logic                      cordic_done,
    output logic signed [  TrigW-1:0] cordic_sin,
    output logic signed [  TrigW-1:0] cordic_cos,
    output logic signed [ AngleW-1:0] cordic_delta,
    output logic        [RotMagW-1:0] cordic_mag
);

  // Formal only: a run ends after any number of cycles with any results,
  // because the lock rule's counts must not depend on the arithmetic.
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                                          finish;
  (* anyseq *)
  logic [TrigW + TrigW + AngleW + RotMagW - 1:0] value;
  /* verilator lint_on UNDRIVEN */
  logic                                          busy_q;
  logic [TrigW + TrigW + AngleW + RotMagW - 1:0] result_q;

  assign cordic_busy = busy_q;
  assign cordic_done = busy_q && finish;
  assign {cordic_sin, cordic_cos, cordic_delta, cordic_mag} = result_q;

  // Run from start to a free finish, results taken at done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      result_q <= '0;
    end else if (cordic_start) begin
      busy_q <= 1'b1;
    end else if (cordic_done) begin
      busy_q   <= 1'b0;
      result_q <= value;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
