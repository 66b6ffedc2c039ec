// Assignment row engine

module pxt_assign_row
  import pxt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          row_start,
    input  logic                          row_first,
    input  logic [MaxIons-1:0][CostW-1:0] row_cost,
    input  logic [  CostW-1:0]            skip_site_cost,
    input  logic [  CostW-1:0]            skip_ion_cost,
    output logic                          row_busy,
    output logic                          row_done,
    output logic [MaxIons-1:0][      1:0] row_dec
);

  localparam int unsigned Cols = MaxIons + 1;
  localparam int unsigned Levels = 7;
  localparam int unsigned MarginW = DpCostW + 2;

  typedef struct packed {
    logic               known;
    logic               own;
    logic               diag;
    logic [DpCostW-1:0] value;
  } pxt_assign_cell_t;

  pxt_assign_cell_t [   Cols-1:0] cell_q;
  pxt_assign_cell_t [   Cols-1:0] cell_open;
  pxt_assign_cell_t [   Cols-1:0] cell_level;
  logic             [ Levels-1:0] level_q;
  logic                           busy_q;
  logic                           done_q;
  logic             [DpCostW-1:0] offset_q;

  // Open a row: A' = min(M, A), M first on a tie
  always_comb begin
    cell_open = '0;
    cell_open[0].known = 1'b1;
    cell_open[0].own = 1'b1;
    cell_open[0].value = row_first ? '0 : cell_q[0].value + DpCostW'(skip_site_cost);
    for (int unsigned j = 1; j < Cols; j++) begin
      logic        [DpCostW-1:0] match_sum;
      logic        [DpCostW-1:0] skip_sum;
      logic signed [MarginW-1:0] skip_margin;
      logic                      match_take;
      match_sum = cell_q[j-1].value + DpCostW'(row_cost[j-1]);
      skip_sum = cell_q[j].value + DpCostW'(skip_site_cost);

      // Compare through one four-operand sum, which maps to a carry-save tree
      // and a single carry chain instead of two adders and a comparator
      skip_margin = MarginW'(cell_q[j].value) + MarginW'(skip_site_cost) -
          MarginW'(cell_q[j-1].value) - MarginW'(row_cost[j-1]);
      match_take = (row_cost[j-1] != CostForbidden) && !skip_margin[MarginW-1];
      cell_open[j].known = !row_first;
      cell_open[j].own = 1'b1;
      cell_open[j].diag = match_take && !row_first;
      cell_open[j].value = match_take ? match_sum : skip_sum;
    end
  end

  // Apply one prefix level: a cell takes its partner 2^k columns to the left
  // plus 2^k ion skips when that is strictly cheaper
  always_comb begin
    cell_level = cell_q;
    for (int unsigned j = 1; j < Cols; j++) begin
      logic                      partner_known;
      logic        [DpCostW-1:0] partner_value;
      logic                      partner_ok;
      logic        [DpCostW-1:0] partner_sum;
      logic signed [MarginW-1:0] partner_margin;
      logic                      take;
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
      partner_sum = partner_value + offset_q;
      partner_margin = MarginW'(partner_value) + MarginW'(offset_q) - MarginW'(cell_q[j].value);
      take = partner_ok && partner_known && (!cell_q[j].known || partner_margin[MarginW-1]);
      cell_level[j].known = cell_q[j].known || (partner_ok && partner_known);
      cell_level[j].own = cell_q[j].own && !take;
      if (take) begin
        cell_level[j].value = partner_sum;
      end
    end
  end

  // Step the levels one-hot, because a level decode would otherwise sit in
  // front of every partner select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q  <= '0;
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      offset_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (row_start) begin
        level_q  <= Levels'(1);
        busy_q   <= 1'b1;
        offset_q <= DpCostW'(skip_ion_cost);
      end else if (busy_q) begin
        level_q  <= level_q << 1;
        offset_q <= offset_q << 1;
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
