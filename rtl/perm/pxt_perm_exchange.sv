// 2D exchange hypotheses

module pxt_perm_exchange
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        exchange_clear,
    input  logic                                        exchange_cand_valid,
    input  logic                 [       IonIdxW-1:0]   exchange_cand_site,
    input  logic signed          [        ScoreW-1:0]   exchange_cand_gain,
    input  pxt_perm_entry_t                             exchange_cand_entry,
    input  logic [MaxSpecies-1:0][         TermW-1:0]   exchange_cand_row,
    input  logic                                        exchange_start,
    output pxt_perm_lanes_t                            exchange_lane,
    output logic                                        exchange_done
);

  localparam int unsigned LaneIdxW = $clog2(NumLanes);
  localparam int unsigned ExchCands = 8;
  localparam int unsigned ExchIdxW = 3;
  localparam int unsigned NumPairs = 28;
  localparam int unsigned PairIdxW = 5;
  localparam int unsigned NumDoubles = 210;
  localparam int unsigned ExchSlots = NumPairs + NumDoubles;
  localparam int unsigned ExchSteps = (ExchSlots + NumLanes - 1) / NumLanes;
  localparam int unsigned PairGainW = TermW + 3;
  localparam int unsigned StepW = 5;
  localparam int unsigned SlotW = 8;

  typedef struct packed {
    logic                                valid;
    logic [IonIdxW-1:0]                  site;
    logic signed [ScoreW-1:0]            gain;
    pxt_perm_entry_t                     entry;
    logic [MaxSpecies-1:0][TermW-1:0]    row;
  } pxt_perm_cand_t;

  // Slot pairs and pairs of disjoint pairs, in enumeration order
  typedef logic [NumPairs-1:0][1:0][ExchIdxW-1:0] pxt_perm_pair_table_t;
  typedef logic [NumDoubles-1:0][1:0][PairIdxW-1:0] pxt_perm_double_table_t;

  function automatic pxt_perm_pair_table_t pair_table();
    pxt_perm_pair_table_t table_out;
    int unsigned n;
    table_out = '0;
    n = 0;
    for (int unsigned p = 0; p < ExchCands; p++) begin
      for (int unsigned q = p + 1; q < ExchCands; q++) begin
        table_out[n][0] = ExchIdxW'(p);
        table_out[n][1] = ExchIdxW'(q);
        n++;
      end
    end
    return table_out;
  endfunction

  localparam pxt_perm_pair_table_t PairTable = pair_table();

  function automatic pxt_perm_double_table_t double_table();
    pxt_perm_double_table_t table_out;
    int unsigned n;
    table_out = '0;
    n = 0;
    for (int unsigned i = 0; i < NumPairs; i++) begin
      for (int unsigned j = i + 1; j < NumPairs; j++) begin
        if (PairTable[i][0] != PairTable[j][0] && PairTable[i][0] != PairTable[j][1] &&
            PairTable[i][1] != PairTable[j][0] && PairTable[i][1] != PairTable[j][1]) begin
          table_out[n][0] = PairIdxW'(i);
          table_out[n][1] = PairIdxW'(j);
          n++;
        end
      end
    end
    return table_out;
  endfunction

  localparam pxt_perm_double_table_t DoubleTable = double_table();

  pxt_perm_cand_t [ExchCands-1:0]                       list_q;
  pxt_perm_cand_t [ExchCands-1:0]                       slot_q;
  logic signed    [ NumPairs-1:0][PairGainW-1:0]       pair_gain_q;
  logic           [ NumPairs-1:0]                       pair_valid_q;
  logic           [        1:0]                         phase_q;
  logic                                                 issue_q;
  logic           [    StepW-1:0]                       step_q;
  pxt_perm_hyp_t  [ NumLanes-1:0]                       lane_q;
  logic           [        2:0]                         drain_q;
  logic                                                 done_q;

  function automatic logic [TermW-1:0] place(logic [MaxSpecies-1:0][TermW-1:0] row,
                                             pxt_perm_entry_t entry);
    return entry.conf ? row[entry.species] : '0;
  endfunction

  // Keep the eight candidates of highest gain, earlier sites first on a tie
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
    end else if (exchange_clear) begin
      list_q <= '0;
    end else if (exchange_cand_valid) begin
      pxt_perm_cand_t fresh;
      logic [ExchCands-1:0] behind;
      fresh.valid = 1'b1;
      fresh.site  = exchange_cand_site;
      fresh.gain  = exchange_cand_gain;
      fresh.entry = exchange_cand_entry;
      fresh.row   = exchange_cand_row;
      for (int unsigned k = 0; k < ExchCands; k++) begin
        behind[k] = !list_q[k].valid || (exchange_cand_gain > list_q[k].gain);
      end
      for (int unsigned k = 0; k < ExchCands; k++) begin
        if (behind[k]) begin
          if (k == 0 || !behind[k-1]) begin
            list_q[k] <= fresh;
          end else begin
            list_q[k] <= list_q[k-1];
          end
        end
      end
    end
  end

  // Order the candidates by site, then form the exchange gains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      issue_q <= 1'b0;
      step_q  <= '0;
      drain_q <= '0;
      done_q  <= 1'b0;
    end else begin
      phase_q <= {phase_q[0], exchange_start};
      done_q  <= 1'b0;
      if (phase_q[1]) begin
        issue_q <= 1'b1;
        step_q  <= '0;
      end else if (issue_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(ExchSteps - 1)) begin
          issue_q <= 1'b0;
          drain_q <= 3'd1;
        end
      end
      if (drain_q != '0) begin
        drain_q <= drain_q + 1'b1;
        if (drain_q == 3'd2) begin
          done_q  <= 1'b1;
          drain_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[0]) begin
      for (int unsigned k = 0; k < ExchCands; k++) begin
        logic [ExchIdxW:0] rank;
        rank = '0;
        for (int unsigned m = 0; m < ExchCands; m++) begin
          if (list_q[m].valid && list_q[k].valid && list_q[m].site < list_q[k].site) begin
            rank = rank + 1'b1;
          end
        end
        for (int unsigned r = 0; r < ExchCands; r++) begin
          if (32'(rank) == r && list_q[k].valid) begin
            slot_q[r] <= list_q[k];
          end
        end
      end
      for (int unsigned r = 0; r < ExchCands; r++) begin
        logic [ExchIdxW:0] count;
        count = '0;
        for (int unsigned m = 0; m < ExchCands; m++) begin
          count = count + (ExchIdxW + 1)'(list_q[m].valid);
        end
        if (32'(count) <= r) begin
          slot_q[r].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[1]) begin
      for (int unsigned n = 0; n < NumPairs; n++) begin
        pxt_perm_row_t   x_row;
        pxt_perm_row_t   y_row;
        pxt_perm_entry_t x_entry;
        pxt_perm_entry_t y_entry;
        x_row   = slot_q[PairTable[n][0]].row;
        y_row   = slot_q[PairTable[n][1]].row;
        x_entry = slot_q[PairTable[n][0]].entry;
        y_entry = slot_q[PairTable[n][1]].entry;
        pair_valid_q[n] <= slot_q[PairTable[n][0]].valid && slot_q[PairTable[n][1]].valid;
        pair_gain_q[n]  <= PairGainW'(place(x_row, y_entry)) + PairGainW'(place(y_row, x_entry)) -
            PairGainW'(place(x_row, x_entry)) - PairGainW'(place(y_row, y_entry));
      end
    end
  end

  // Issue eight hypothesis slots a cycle: the exchanges, then the doubles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else begin
      lane_q <= '0;
      if (issue_q) begin
        for (int unsigned k = 0; k < NumLanes; k++) begin
          logic [SlotW-1:0] n;
          logic [PairIdxW-1:0] first;
          logic [PairIdxW-1:0] second;
          n = SlotW'({step_q, LaneIdxW'(k)});
          if (n < SlotW'(NumPairs)) begin
            first = PairIdxW'(n);
            lane_q[k].valid     <= pair_valid_q[first];
            lane_q[k].eligible  <= 1'b1;
            lane_q[k].gain      <= HypGainW'(signed'(pair_gain_q[first]));
            lane_q[k].code.kind <= HypExchange;
            lane_q[k].code.a    <= slot_q[PairTable[first][0]].site;
            lane_q[k].code.b    <= slot_q[PairTable[first][1]].site;
            lane_q[k].code.c    <= '0;
            lane_q[k].code.d    <= '0;
          end else if (n < SlotW'(ExchSlots)) begin
            first  = DoubleTable[n-SlotW'(NumPairs)][0];
            second = DoubleTable[n-SlotW'(NumPairs)][1];
            lane_q[k].valid     <= pair_valid_q[first] && pair_valid_q[second];
            lane_q[k].eligible  <= 1'b1;
            lane_q[k].gain      <= HypGainW'(signed'(pair_gain_q[first])) + HypGainW'(signed'(pair_gain_q[second]));
            lane_q[k].code.kind <= HypDoubleExch;
            lane_q[k].code.a    <= slot_q[PairTable[first][0]].site;
            lane_q[k].code.b    <= slot_q[PairTable[first][1]].site;
            lane_q[k].code.c    <= slot_q[PairTable[second][0]].site;
            lane_q[k].code.d    <= slot_q[PairTable[second][1]].site;
          end
        end
      end
    end
  end

  assign exchange_lane = lane_q;
  assign exchange_done = done_q;

endmodule
