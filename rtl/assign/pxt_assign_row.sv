// Assignment row engine

module pxt_assign_row
  import pxt_pkg::*;
  import pxt_assign_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          row_start,
    input  logic                          row_first,
    input  logic [MaxIons-1:0][CostW-1:0] row_cost,
    input  logic [  CostW-1:0]            skip_site_cost,
    input  logic [  CostW-1:0]            skip_ion_cost,
    input  logic [    CostW:0]            skip_pair_cost,
    output logic                          row_busy,
    output logic                          row_done,
    output logic [MaxIons-1:0][      1:0] row_dec
);

  localparam int unsigned Cols = MaxIons + 1;
  localparam int unsigned Levels = 7;
  localparam int unsigned ValueW = DpCostW + 2;

  // A cell holds D(i, j) - j * SKIP_ION, so that the prefix levels compare
  // two cells without adding the ion skips
  typedef struct packed {
    logic              known;
    logic              own;
    logic              diag;
    logic [ValueW-1:0] value;
  } pxt_assign_cell_t;

  pxt_assign_cell_t [  Cols-1:0] cell_q;
  pxt_assign_cell_t [  Cols-1:0] cell_open;
  pxt_assign_cell_t [  Cols-1:0] cell_level;
  logic             [Levels-1:0] level_q;
  logic                          busy_q;
  logic                          done_q;

  // Open a row: A' = min(M, A), M first on a tie
  always_comb begin
    cell_open = '0;
    cell_open[0].known = 1'b1;
    cell_open[0].own = 1'b1;
    cell_open[0].value = row_first ? '0 : cell_q[0].value + ValueW'(skip_site_cost);
    for (int unsigned j = 1; j < Cols; j++) begin
      logic        [ValueW-1:0] match_sum;
      logic        [ValueW-1:0] skip_sum;
      logic signed [ValueW-1:0] skip_margin;
      logic                     match_take;
      match_sum = ValueW
          '(add3_sub(SumW'(cell_q[j-1].value), SumW'(row_cost[j-1]), '0, SumW'(skip_ion_cost)));
      skip_sum = ValueW'(fast_add(SumW'(cell_q[j].value), SumW'(skip_site_cost)));

      // M wins when B(j-1) + cost <= B(j) + SKIP_SITE + SKIP_ION
      skip_margin = ValueW'(add_sub2(
        SumW'(cell_q[j].value),
        SumW'(skip_pair_cost),
        SumW'(cell_q[j-1].value),
        SumW'(row_cost[j-1])
      ));
      match_take = (row_cost[j-1] != CostForbidden) && !skip_margin[ValueW-1];
      cell_open[j].known = !row_first;
      cell_open[j].own = 1'b1;
      cell_open[j].diag = match_take && !row_first;
      cell_open[j].value = match_take ? match_sum : skip_sum;
    end
  end

  // Apply one prefix level: a cell takes its partner 2^k columns to the left
  // when that is strictly less
  always_comb begin
    cell_level = cell_q;
    for (int unsigned j = 1; j < Cols; j++) begin
      logic                     partner_known;
      logic        [ValueW-1:0] partner_value;
      logic                     partner_ok;
      logic signed [ValueW-1:0] partner_margin;
      logic                     take;
      partner_known = 1'b0;
      partner_value = '0;
      partner_ok = 1'b0;
      for (int unsigned k = 0; k < Levels; k++) begin
        if (level_q[k] && j >= (1 << k)) begin
          partner_known = cell_q[j-(1<<k)].known;
          partner_value = cell_q[j-(1<<k)].value;
          partner_ok = 1'b1;
        end
      end
      partner_margin = ValueW'(sub(SumW'(partner_value), SumW'(cell_q[j].value)));
      take = partner_ok && partner_known && (!cell_q[j].known || partner_margin[ValueW-1]);
      cell_level[j].known = cell_q[j].known || (partner_ok && partner_known);
      cell_level[j].own = cell_q[j].own && !take;
      if (take) begin
        cell_level[j].value = partner_value;
      end
    end
  end

  // Step the levels one-hot, because a level decode would otherwise sit in
  // front of every partner select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (row_start) begin
        level_q <= Levels'(1);
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        level_q <= level_q << 1;
        if (level_q[Levels-1]) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q <= '0;
    end else if (row_start) begin
      cell_q <= cell_open;
    end else if (busy_q) begin
      cell_q <= cell_level;
    end
  end

  // Decisions of cells j = 1..64: {ion skipped, matched}, 0 for a site skip
  always_comb begin
    for (int unsigned j = 1; j < Cols; j++) begin
      row_dec[j-1] = {!cell_q[j].own, cell_q[j].own && cell_q[j].diag};
    end
  end

  assign row_busy = busy_q;
  assign row_done = done_q;

endmodule
