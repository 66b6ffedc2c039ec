// Kuhn-Munkres solver formal properties

module pxt_assign_km_prop
  import pxt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            solve_start,
    input logic [IonCntW-1:0]              sites,
    input logic [IonCntW-1:0]              ions,
    input logic [  CostW-1:0]              skip_site_cost,
    input logic [  CostW-1:0]              skip_ion_cost,
    input logic [    CostW:0]              skip_pair_cost,
    input logic [IonCntW-1:0]              rows_stored,
    input logic                            solve_done,
    input logic [IonIdxW-1:0]              answer_site,
    input logic                            answer_matched,
    input logic [IonIdxW-1:0]              answer_ion,
    // Internal state
    input logic [MaxIons-1:0]              held,
    input logic [MaxIons-1:0]              held_real,
    input logic [MaxIons-1:0][IonIdxW-1:0] held_row
);

  logic               busy_q;
  logic [IonCntW-1:0] sites_q;
  logic [IonCntW-1:0] ions_q;
  logic [  CostW-1:0] skip_site_q;
  logic [  CostW-1:0] skip_ion_q;
  logic [    CostW:0] skip_pair_q;
  logic [IonCntW-1:0] rows_q;
  logic [MaxIons-1:0] matched;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Keep the job as it was started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      sites_q     <= '0;
      ions_q      <= '0;
      skip_site_q <= '0;
      skip_ion_q  <= '0;
      skip_pair_q <= '0;
      rows_q      <= '0;
    end else begin
      if (solve_start) begin
        busy_q <= 1'b1;
      end else if (solve_done) begin
        busy_q <= 1'b0;
      end
      sites_q     <= sites;
      ions_q      <= ions;
      skip_site_q <= skip_site_cost;
      skip_ion_q  <= skip_ion_cost;
      skip_pair_q <= skip_pair_cost;
      rows_q      <= rows_stored;
    end
  end

  // Environment: one job at a time, its shape fixed, its rows stored in order
  always_comb begin
    if (rst_n) begin
      assume (!solve_start || !busy_q);
      assume (32'(sites) <= MaxIons && 32'(ions) <= MaxIons);
      assume (rows_stored <= sites);
      if (busy_q && !solve_start) begin
        assume (sites == sites_q && ions == ions_q);
        assume (skip_site_cost == skip_site_q && skip_ion_cost == skip_ion_q);
        assume (skip_pair_cost == skip_pair_q);
        assume (rows_stored >= rows_q);
      end
    end
  end

  assign matched = held & held_real;

  // Reach a finished job with every site matched
  always_comb begin
    if (rst_n) begin
      cover (solve_done && sites == IonCntW'(MaxIons) && &matched);
      cover (solve_done && answer_matched && answer_ion != IonIdxW'(answer_site));
    end
  end

  // Partial permutation: no site held by two ions
  always_comb begin
    if (rst_n) begin
      for (int unsigned j = 0; j < MaxIons; j++) begin
        for (int unsigned k = j + 1; k < MaxIons; k++) begin
          assert (!(held[j] && held[k]) || held_row[j] != held_row[k]);
        end
      end
      assert (!answer_matched || (matched[answer_ion] && held_row[answer_ion] == answer_site));
    end
  end

endmodule

bind pxt_assign_km pxt_assign_km_prop u_pxt_assign_km_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .solve_start   (solve_start),
    .sites         (sites),
    .ions          (ions),
    .skip_site_cost(skip_site_cost),
    .skip_ion_cost (skip_ion_cost),
    .skip_pair_cost(skip_pair_cost),
    .rows_stored   (rows_stored),
    .solve_done    (solve_done),
    .answer_site   (answer_site),
    .answer_matched(answer_matched),
    .answer_ion    (answer_ion),
    .held          (held_q),
    .held_real     (held_real_q),
    .held_row      (held_row_q)
);
