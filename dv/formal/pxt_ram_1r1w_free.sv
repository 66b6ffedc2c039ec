// One-read one-write RAM with free read data

// Stands in for the RTL wrapper of the same name and keeps its ports
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
module pxt_ram_1r1w #(
    parameter int unsigned Depth      = 2,
    parameter int unsigned Width      = 8,
    parameter int unsigned MacroDepth = 0,
    parameter int unsigned MacroWidth = 0
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

  // Formal only: the read data is any value in every cycle, because the
  // control proofs must not depend on the staged words.
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic [Width-1:0] value;
  /* verilator lint_on UNDRIVEN */

  assign rd_data = value;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on DECLFILENAME */
