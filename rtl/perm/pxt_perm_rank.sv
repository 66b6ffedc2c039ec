// Best and runner-up of the hypotheses

module pxt_perm_rank
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rank_clear,
    input  pxt_perm_lanes_t               rank_lane,
    output pxt_perm_hyp_t                rank_best,
    output pxt_perm_hyp_t                rank_runner
);

  localparam int unsigned Pairs = NumLanes / 2;
  localparam int unsigned Quads = NumLanes / 4;

  typedef struct packed {
    pxt_perm_hyp_t first;
    pxt_perm_hyp_t second;
  } pxt_perm_top2_t;

  pxt_perm_top2_t [Pairs-1:0] pair_s1;
  pxt_perm_top2_t [Quads-1:0] quad_s2;
  pxt_perm_top2_t             all_s3;
  pxt_perm_top2_t             run_q;

  // Merge two ranked pairs, all compares side by side
  function automatic pxt_perm_top2_t merge(pxt_perm_top2_t x, pxt_perm_top2_t y);
    pxt_perm_top2_t result;
    logic x1_y1;
    logic x2_y1;
    logic x1_y2;
    x1_y1 = !hyp_before(y.first, x.first);
    x2_y1 = !hyp_before(y.first, x.second);
    x1_y2 = !hyp_before(y.second, x.first);
    if (x1_y1) begin
      result.first  = x.first;
      result.second = x2_y1 ? x.second : y.first;
    end else begin
      result.first  = y.first;
      result.second = x1_y2 ? x.first : y.second;
    end
    return result;
  endfunction

  // Rank lane pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_s1 <= '0;
    end else begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      if (hyp_before(rank_lane[2*p+1], rank_lane[2*p])) begin
        pair_s1[p].first  <= rank_lane[2*p+1];
        pair_s1[p].second <= rank_lane[2*p];
      end else begin
        pair_s1[p].first  <= rank_lane[2*p];
        pair_s1[p].second <= rank_lane[2*p+1];
      end
    end
    end
  end

  // Merge to quads, then to all lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_s2 <= '0;
      all_s3  <= '0;
    end else begin
      for (int unsigned q = 0; q < Quads; q++) begin
        quad_s2[q] <= merge(pair_s1[2*q], pair_s1[2*q+1]);
      end
      all_s3 <= merge(quad_s2[0], quad_s2[1]);
    end
  end

  // Keep the running best two, restarted with each job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (rank_clear) begin
      run_q <= '0;
    end else begin
      run_q <= merge(run_q, all_s3);
    end
  end

  assign rank_best   = run_q.first;
  assign rank_runner = run_q.second;

endmodule
