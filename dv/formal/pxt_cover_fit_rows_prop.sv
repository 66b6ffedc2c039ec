// Fitter row pipeline system spacing

module pxt_cover_fit_rows_prop
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              issuing,
    input logic [   SetW-1:0]                cur_set,
    input logic [NumSets-1:0][TmplSizeW-1:0] set_size,
    input logic                              sys_valid
);

  localparam int unsigned Period = 5;

  logic [Period-1:0] sys_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the last five cycles of systems
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_q <= '0;
    end else begin
      sys_q <= {sys_q[Period-2:0], sys_valid};
    end
  end

  // Environment: the set being issued holds a template size of 5 or more,
  // because column prep copies it from a frame context that the registers
  // hold to 5, 7 or 9. The round start and the set inputs are otherwise free.
  always_comb begin
    if (rst_n) begin
      assume (!issuing || set_size[cur_set] >= TmplSizeW'(Period));
    end
  end

  // No two systems within five cycles
  always_comb begin
    if (rst_n) begin
      assert (!sys_valid || sys_q[Period-2:0] == '0);
    end
  end

  // Reach two systems five cycles apart
  always_comb begin
    if (rst_n) begin
      cover (sys_valid && sys_q[Period-1]);
    end
  end

endmodule

bind pxt_fit_rows pxt_cover_fit_rows_prop u_pxt_cover_fit_rows_prop (
    .clk      (clk),
    .rst_n    (rst_n),
    .issuing  (issuing_q),
    .cur_set  (cur_set_q),
    .set_size (set_size),
    .sys_valid(sys_valid)
);
