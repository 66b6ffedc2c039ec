// Matcher best offset and species

module pxt_match_select
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                score_valid,
    input  pxt_match_tag_t                      score_tag,
    input  logic signed       [     ScoreW-1:0] score,
    input  pxt_match_rec_t    [   NumSlots-1:0] records,
    input  logic              [SpeciesCntW-1:0] species_count,
    input  logic              [     ScoreW-1:0] threshold,
    output logic                                result_valid,
    output pxt_match_result_t                   result
);

  localparam logic signed [ScoreW-1:0] ScoreMin = ScoreW'(16'sh8000);

  // Best placement of the species in progress
  logic                      have_q;
  logic signed [ ScoreW-1:0] run_score_q;
  logic        [OffsetW-1:0] run_dx_q;
  logic        [OffsetW-1:0] run_dy_q;
  logic                      eligible;
  logic                      better;
  logic signed [ ScoreW-1:0] new_score;
  logic        [OffsetW-1:0] new_dx;
  logic        [OffsetW-1:0] new_dy;
  logic                      new_have;

  logic        [        5:0] place_index;
  logic        [       63:0] eligible_bits;
  assign place_index   = 6'(NumOffsets) * 6'(score_tag.dy_idx) + 6'(score_tag.dx_idx);
  assign eligible_bits = 64'(records[score_tag.slot].eligible);
  assign eligible      = eligible_bits[place_index];
  assign better        = eligible && (!have_q || (score > run_score_q));

  always_comb begin
    new_score = run_score_q;
    new_dx    = run_dx_q;
    new_dy    = run_dy_q;
    new_have  = have_q;
    if (better) begin
      new_score = score;
      new_dx    = score_tag.dx_idx;
      new_dy    = score_tag.dy_idx;
      new_have  = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= 1'b0;
    end else if (score_valid) begin
      have_q <= new_have && !score_tag.species_last;
    end
  end

  always_ff @(posedge clk) begin
    if (score_valid) begin
      run_score_q <= new_score;
      run_dx_q    <= new_dx;
      run_dy_q    <= new_dy;
    end
  end

  // Per-species bests of the candidate
  logic signed [MaxSpecies-1:0][ ScoreW-1:0] best_q;
  logic        [MaxSpecies-1:0][OffsetW-1:0] best_dx_q;
  logic        [MaxSpecies-1:0][OffsetW-1:0] best_dy_q;
  logic                                      done_q;
  logic        [     SlotW-1:0]              done_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= score_valid && score_tag.cand_last;
    end
  end

  always_ff @(posedge clk) begin
    if (score_valid && score_tag.species_last) begin
      best_q[score_tag.species]    <= new_score;
      best_dx_q[score_tag.species] <= new_dx;
      best_dy_q[score_tag.species] <= new_dy;
    end
    if (score_valid && score_tag.cand_last) begin
      done_slot_q <= score_tag.slot;
    end
  end

  // Species outside the frame's count score -1.0
  pxt_scores_t species_scores;
  always_comb begin
    for (int unsigned s = 0; s < MaxSpecies; s++) begin
      species_scores[s] = (SpeciesCntW'(s) < species_count) ? best_q[s] : ScoreMin;
    end
  end

  // Best species, lowest number on ties
  function automatic logic pick_second(logic signed [ScoreW-1:0] first,
                                       logic signed [ScoreW-1:0] second);
    return second > first;
  endfunction

  logic                       pick_low;
  logic                       pick_high;
  logic signed [  ScoreW-1:0] low_score;
  logic signed [  ScoreW-1:0] high_score;
  logic        [SpeciesW-1:0] low_index;
  logic        [SpeciesW-1:0] high_index;
  logic        [SpeciesW-1:0] top_index;

  assign pick_low   = pick_second(species_scores[0], species_scores[1]);
  assign pick_high  = pick_second(species_scores[2], species_scores[3]);
  assign low_score  = pick_low ? species_scores[1] : species_scores[0];
  assign high_score = pick_high ? species_scores[3] : species_scores[2];
  assign low_index  = pick_low ? 2'd1 : 2'd0;
  assign high_index = pick_high ? 2'd3 : 2'd2;
  assign top_index  = pick_second(low_score, high_score) ? high_index : low_index;

  logic                       stage_valid_q;
  pxt_scores_t                stage_scores_q;
  logic        [SpeciesW-1:0] stage_species_q;
  logic        [   SlotW-1:0] stage_slot_q;
  logic        [ OffsetW-1:0] stage_dx_q;
  logic        [ OffsetW-1:0] stage_dy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      stage_scores_q  <= species_scores;
      stage_species_q <= top_index;
      stage_slot_q    <= done_slot_q;
      stage_dx_q      <= best_dx_q[top_index];
      stage_dy_q      <= best_dy_q[top_index];
    end
  end

  // Runner-up
  logic signed [ScoreW-1:0] runner_up;

  always_comb begin
    runner_up = ScoreMin;
    for (int unsigned s = 0; s < MaxSpecies; s++) begin
      if (SpeciesW'(s) != stage_species_q && signed'(stage_scores_q[s]) > runner_up) begin
        runner_up = stage_scores_q[s];
      end
    end
  end

  logic                       pair_valid_q;
  logic signed [  ScoreW-1:0] top_q;
  logic signed [  ScoreW-1:0] runner_up_q;
  pxt_scores_t                pair_scores_q;
  logic        [SpeciesW-1:0] pair_species_q;
  logic        [   SlotW-1:0] pair_slot_q;
  logic        [ OffsetW-1:0] pair_dx_q;
  logic        [ OffsetW-1:0] pair_dy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q) begin
      top_q          <= stage_scores_q[stage_species_q];
      runner_up_q    <= runner_up;
      pair_scores_q  <= stage_scores_q;
      pair_species_q <= stage_species_q;
      pair_slot_q    <= stage_slot_q;
      pair_dx_q      <= stage_dx_q;
      pair_dy_q      <= stage_dy_q;
    end
  end

  // Margin and acceptance
  logic signed [ScoreW:0] margin_wide;
  assign margin_wide = (ScoreW + 1)'(top_q) - (ScoreW + 1)'(runner_up_q);

  logic              result_valid_q;
  pxt_match_result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      result_q.slot <= pair_slot_q;
      result_q.accept <= (top_q >= signed'(threshold));
      result_q.species <= pair_species_q;
      result_q.scores <= pair_scores_q;
      result_q.best_score <= top_q;
      result_q.margin     <= (margin_wide > (ScoreW + 1)'(32767)) ? ScoreW'(32767) :
          ScoreW'(margin_wide);
      result_q.dx_idx <= pair_dx_q;
      result_q.dy_idx <= pair_dy_q;
    end
  end

  assign result_valid = result_valid_q;
  assign result       = result_q;

endmodule
