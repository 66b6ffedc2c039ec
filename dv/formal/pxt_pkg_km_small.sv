// Package constants for the reduced Kuhn-Munkres proof

// Stands in for the package of the same name with 2 ** PXT_KM_IDX_W ions,
// for the solver proof only
/* verilator lint_off DECLFILENAME */
`ifndef PXT_KM_IDX_W
`define PXT_KM_IDX_W 2
`endif

package pxt_pkg;

  localparam int unsigned IonIdxW = `PXT_KM_IDX_W;
  localparam int unsigned MaxIons = 2 ** IonIdxW;
  localparam int unsigned IonCntW = IonIdxW + 1;
  localparam int unsigned CostW = 16;
  localparam logic [CostW-1:0] CostForbidden = 16'hffff;

endpackage
/* verilator lint_on DECLFILENAME */
