// Linear hypotheses

module pxt_perm_linear
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    linear_start,
    input  logic                [IonCntW-1:0]                       linear_sites,
    input  pxt_perm_entry_t     [MaxIons-1:0]                       linear_entry,
    input  logic                [MaxIons-1:0]                       linear_present,
    input  logic                [MaxIons-1:0][MaxSpecies-1:0][TermW-1:0] linear_term,
    output pxt_perm_lanes_t                                            linear_lane,
    output logic                                                    linear_done
);

  localparam int unsigned LaneIdxW = $clog2(NumLanes);
  localparam int unsigned SumW = TermW + 2;
  localparam int unsigned PairGainW = TermW + 3;
  localparam int unsigned GroupW = IonIdxW - LaneIdxW;

  typedef enum logic [2:0] {
    StIdle,
    StTerms,
    StGap,
    StDoubles,
    StDrain
  } pxt_perm_linear_state_e;

  pxt_perm_linear_state_e                         state_q;
  logic                   [IonCntW-1:0]           sites_q;
  logic                   [IonCntW-1:0]           site_q;
  logic                   [IonIdxW-1:0]           first_q;
  logic                   [ GroupW-1:0]           group_q;
  logic                   [ GroupW-1:0]           group_last;
  logic                   [        3:0]           drain_q;

  // Term pass, three sites a step from the top of the chain down
  logic                                           t_valid_s1;
  logic                   [IonIdxW-1:0]           t_site_s1;
  pxt_perm_entry_t        [        2:0]           t_entry_s1;
  pxt_perm_row_t          [        2:0]           t_row_s1;
  logic                   [        2:0]           t_present_s1;

  logic                                           t_valid_s2;
  logic                   [IonIdxW-1:0]           t_site_s2;
  logic                   [  TermW-1:0]           x01_s2;
  logic                   [  TermW-1:0]           x10_s2;
  logic                   [  TermW-1:0]           x12_s2;
  logic                   [  TermW-1:0]           x20_s2;
  logic                   [  TermW-1:0]           x02_s2;
  logic                   [  TermW-1:0]           x21_s2;
  logic                   [  TermW-1:0]           base0_s2;
  logic                   [  TermW-1:0]           base1_s2;
  logic                   [  TermW-1:0]           base2_s2;
  logic                   [        2:0]           t_present_s2;
  logic                   [        2:0]           differ_s2;

  logic                                           t_valid_s3;
  logic                   [IonIdxW-1:0]           t_site_s3;
  logic                   [   SumW-1:0]           single_pos_s3;
  logic                   [   SumW-1:0]           single_neg_s3;
  logic                   [   SumW-1:0]           left_pos_s3;
  logic                   [   SumW-1:0]           right_pos_s3;
  logic                   [   SumW-1:0]           triple_neg_s3;
  logic                   [   SumW-1:0]           shift_pos_s3;
  logic                   [   SumW-1:0]           shift_neg_s3;
  logic                                           single_el_s3;
  logic                                           left_el_s3;
  logic                                           right_el_s3;

  logic signed            [  HypGainW-1:0]           loss_sum_q;
  logic signed            [  HypGainW-1:0]           shift_gain;

  // Single swap gains, kept for the double swaps
  logic signed            [MaxIons-1:0][PairGainW-1:0] pair_gain_q;
  logic                   [MaxIons-1:0]           pair_el_q;

  // Double pass
  logic                                           d_valid_s1;
  logic                   [IonIdxW-1:0]           d_first_s1;
  logic                   [ GroupW-1:0]           d_group_s1;
  logic signed            [PairGainW-1:0]         d_first_gain_s1;
  logic                                           d_first_el_s1;
  logic signed            [NumLanes-1:0][PairGainW-1:0] d_second_gain_s1;
  logic                   [NumLanes-1:0]          d_second_el_s1;

  pxt_perm_hyp_t          [NumLanes-1:0]          lane_q;
  logic                                           done_q;

  function automatic pxt_perm_code_t make_code(pxt_perm_kind_e kind, logic [IonIdxW-1:0] a,
                                               logic [IonIdxW-1:0] b);
    pxt_perm_code_t code;
    code      = '0;
    code.kind = kind;
    code.a    = a;
    code.b    = b;
    return code;
  endfunction

  // Term of an entry placed on a site
  function automatic logic [TermW-1:0] place(pxt_perm_row_t row, pxt_perm_entry_t entry);
    return entry.conf ? row[entry.species] : '0;
  endfunction

  assign group_last = GroupW'((linear_sites - IonCntW'(2)) >> LaneIdxW);

  // Sequence the two passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      sites_q <= '0;
      site_q  <= '0;
      first_q <= '0;
      group_q <= '0;
      drain_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (linear_start) begin
            sites_q <= linear_sites;
            site_q  <= linear_sites - 1'b1;
            first_q <= '0;
            group_q <= '0;
            state_q <= StTerms;
          end
        end

        StTerms: begin
          if (site_q == '0) begin
            state_q <= (sites_q >= IonCntW'(4)) ? StGap : StDrain;
            group_q <= GroupW'(2 >> LaneIdxW);
            drain_q <= '0;
          end else begin
            site_q <= site_q - 1'b1;
          end
        end

        // Let the term pass write its last swap gains and leave the lanes
        StGap: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 4'd3) begin
            state_q <= StDoubles;
          end
        end

        StDoubles: begin
          if (group_q == group_last) begin
            if (IonCntW'(first_q) == sites_q - IonCntW'(4)) begin
              state_q <= StDrain;
              drain_q <= '0;
            end else begin
              first_q <= first_q + 1'b1;
              group_q <= GroupW'((first_q + IonIdxW'(3)) >> LaneIdxW);
            end
          end else begin
            group_q <= group_q + 1'b1;
          end
        end

        StDrain: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 4'd5) begin
            done_q  <= 1'b1;
            state_q <= StIdle;
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Fetch a site and the two above it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_s1 <= 1'b0;
    end else begin
      t_valid_s1 <= (state_q == StTerms);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StTerms) begin
      t_site_s1 <= IonIdxW'(site_q);
      for (int unsigned k = 0; k < 3; k++) begin
        if (site_q + IonCntW'(k) < sites_q) begin
          t_entry_s1[k]   <= linear_entry[IonIdxW'(site_q+IonCntW'(k))];
          t_row_s1[k]     <= linear_term[IonIdxW'(site_q+IonCntW'(k))];
          t_present_s1[k] <= linear_present[IonIdxW'(site_q+IonCntW'(k))];
        end else begin
          t_entry_s1[k]   <= '0;
          t_row_s1[k]     <= '0;
          t_present_s1[k] <= 1'b0;
        end
      end
    end
  end

  // Terms of every entry placement the hypotheses need
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_s2 <= 1'b0;
    end else begin
      t_valid_s2 <= t_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid_s1) begin
      t_site_s2    <= t_site_s1;
      x01_s2       <= place(t_row_s1[0], t_entry_s1[1]);
      x10_s2       <= place(t_row_s1[1], t_entry_s1[0]);
      x12_s2       <= place(t_row_s1[1], t_entry_s1[2]);
      x20_s2       <= place(t_row_s1[2], t_entry_s1[0]);
      x02_s2       <= place(t_row_s1[0], t_entry_s1[2]);
      x21_s2       <= place(t_row_s1[2], t_entry_s1[1]);
      base0_s2     <= place(t_row_s1[0], t_entry_s1[0]);
      base1_s2     <= place(t_row_s1[1], t_entry_s1[1]);
      base2_s2     <= place(t_row_s1[2], t_entry_s1[2]);
      t_present_s2 <= t_present_s1;
      differ_s2[0] <= (t_entry_s1[0] != t_entry_s1[1]);
      differ_s2[1] <= (t_entry_s1[1] != t_entry_s1[2]);
      differ_s2[2] <= (t_entry_s1[2] != t_entry_s1[0]);
    end
  end

  // Sum the gained and the given-up terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_s3 <= 1'b0;
    end else begin
      t_valid_s3 <= t_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid_s2) begin
      t_site_s3     <= t_site_s2;
      single_pos_s3 <= SumW'(x01_s2) + SumW'(x10_s2);
      single_neg_s3 <= SumW'(base0_s2) + SumW'(base1_s2);
      left_pos_s3   <= SumW'(x01_s2) + SumW'(x12_s2) + SumW'(x20_s2);
      right_pos_s3  <= SumW'(x02_s2) + SumW'(x10_s2) + SumW'(x21_s2);
      triple_neg_s3 <= SumW'(base0_s2) + SumW'(base1_s2) + SumW'(base2_s2);
      shift_pos_s3  <= SumW'(x01_s2);
      shift_neg_s3  <= SumW'(base0_s2);
      // A changed site must have had a measured ion
      single_el_s3  <= !differ_s2[0] || (t_present_s2[0] && t_present_s2[1]);
      left_el_s3    <= (!differ_s2[0] || t_present_s2[0]) && (!differ_s2[1] || t_present_s2[1]) &&
          (!differ_s2[2] || t_present_s2[2]);
      right_el_s3   <= (!differ_s2[2] || t_present_s2[0]) && (!differ_s2[0] || t_present_s2[1]) &&
          (!differ_s2[1] || t_present_s2[2]);
    end
  end

  // Loss gains accumulate from the top of the chain down
  assign shift_gain = HypGainW'(signed'({1'b0, shift_pos_s3})) - HypGainW'(signed'({1'b0, shift_neg_s3}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_sum_q <= '0;
    end else if (linear_start) begin
      loss_sum_q <= '0;
    end else if (t_valid_s3) begin
      loss_sum_q <= loss_sum_q + shift_gain;
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid_s3) begin
      pair_gain_q[t_site_s3] <= PairGainW'(signed'({1'b0, single_pos_s3})) -
          PairGainW'(signed'({1'b0, single_neg_s3}));
      pair_el_q[t_site_s3] <= single_el_s3;
    end
  end

  // Fetch the first swap and a group of eight second swaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_s1 <= 1'b0;
    end else begin
      d_valid_s1 <= (state_q == StDoubles);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StDoubles) begin
      d_first_s1      <= first_q;
      d_group_s1      <= group_q;
      d_first_gain_s1 <= pair_gain_q[first_q];
      d_first_el_s1   <= pair_el_q[first_q];
      for (int unsigned k = 0; k < NumLanes; k++) begin
        d_second_gain_s1[k] <= pair_gain_q[{group_q, LaneIdxW'(k)}];
        d_second_el_s1[k]   <= pair_el_q[{group_q, LaneIdxW'(k)}];
      end
    end
  end

  // Lanes: swap, rotations and loss in the term pass, double swaps after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else begin
      lane_q <= '0;
      if (t_valid_s3) begin
        lane_q[0].valid    <= (IonCntW'(t_site_s3) + IonCntW'(2) <= sites_q);
        lane_q[0].eligible <= single_el_s3;
        lane_q[0].gain     <= HypGainW'(signed'({1'b0, single_pos_s3})) -
            HypGainW'(signed'({1'b0, single_neg_s3}));
        lane_q[0].code     <= make_code(HypSwap, t_site_s3, '0);
        lane_q[1].valid    <= (IonCntW'(t_site_s3) + IonCntW'(3) <= sites_q);
        lane_q[1].eligible <= left_el_s3;
        lane_q[1].gain     <= HypGainW'(signed'({1'b0, left_pos_s3})) -
            HypGainW'(signed'({1'b0, triple_neg_s3}));
        lane_q[1].code     <= make_code(HypRotateLeft, t_site_s3, '0);
        lane_q[2].valid    <= (IonCntW'(t_site_s3) + IonCntW'(3) <= sites_q);
        lane_q[2].eligible <= right_el_s3;
        lane_q[2].gain     <= HypGainW'(signed'({1'b0, right_pos_s3})) -
            HypGainW'(signed'({1'b0, triple_neg_s3}));
        lane_q[2].code     <= make_code(HypRotateRight, t_site_s3, '0);
        lane_q[3].valid    <= 1'b1;
        lane_q[3].eligible <= 1'b1;
        lane_q[3].gain     <= loss_sum_q + shift_gain;
        lane_q[3].code     <= make_code(HypLoss, t_site_s3, '0);
      end
      if (d_valid_s1) begin
        for (int unsigned k = 0; k < NumLanes; k++) begin
          logic [IonIdxW-1:0] second;
          second = {d_group_s1, LaneIdxW'(k)};
          lane_q[k].valid    <= (second >= d_first_s1 + IonIdxW'(2)) &&
              (IonCntW'(second) + IonCntW'(2) <= sites_q);
          lane_q[k].eligible <= d_first_el_s1 && d_second_el_s1[k];
          lane_q[k].gain     <= HypGainW'(d_first_gain_s1) + HypGainW'(signed'(d_second_gain_s1[k]));
          lane_q[k].code     <= make_code(HypDoubleSwap, d_first_s1, second);
        end
      end
    end
  end

  assign linear_lane = lane_q;
  assign linear_done = done_q;

endmodule
