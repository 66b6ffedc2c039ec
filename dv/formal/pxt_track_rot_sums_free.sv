// Rotation sums with free values

// Stands in for the RTL unit of the same name and keeps its ports
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
module pxt_track_rot_sums
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sums_clear,
    input  logic                                   sums_valid,
    input  logic signed         [      QFineW-1:0] sums_qx,
    input  logic signed         [      QFineW-1:0] sums_qy,
    input  logic signed         [   TrackPosW-1:0] sums_mx,
    input  logic signed         [   TrackPosW-1:0] sums_my,
    output pxt_track_rot_sums_t                    sums,
    output logic                                   sums_busy,
    input  logic                                   resid_start,
    input  logic                [     RotMagW-1:0] resid_mag,
    input  logic                [RotResidualW-1:0] resid_limit,
    output logic                                   resid_done,
    output logic                [     RotResW-1:0] resid_value,
    output logic                                   resid_ok
);

  // Formal only: terms settle after any number of cycles into any sums, and
  // the residual test gives any answer, because the lock rule's counts must
  // not depend on the arithmetic.
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                            settle;
  (* anyseq *)
  pxt_track_rot_sums_t             sums_value;
  (* anyseq *)
  logic                            finish;
  (* anyseq *)
  logic                [RotResW:0] resid_any;
  /* verilator lint_on UNDRIVEN */
  logic                            busy_q;
  pxt_track_rot_sums_t             sums_q;
  logic                            resid_busy_q;
  logic                [RotResW:0] resid_q;

  assign sums                    = sums_q;
  assign sums_busy               = busy_q;
  assign resid_done              = resid_busy_q && finish;
  assign {resid_value, resid_ok} = resid_q;

  // Sums move only while terms are in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      sums_q <= '0;
    end else if (sums_clear) begin
      busy_q <= sums_valid;
      sums_q <= '0;
    end else if (sums_valid || busy_q) begin
      busy_q <= sums_valid || !settle;
      sums_q <= sums_value;
    end
  end

  // Residual test from start to a free finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_busy_q <= 1'b0;
      resid_q      <= '0;
    end else if (resid_start) begin
      resid_busy_q <= 1'b1;
    end else if (resid_done) begin
      resid_busy_q <= 1'b0;
      resid_q      <= resid_any;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
