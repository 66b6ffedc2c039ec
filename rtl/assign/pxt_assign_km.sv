// Kuhn-Munkres solver

module pxt_assign_km
  import pxt_pkg::*;
  import pxt_assign_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          solve_start,
    input  logic [IonCntW-1:0]            sites,
    input  logic [IonCntW-1:0]            ions,
    input  logic [  CostW-1:0]            skip_site_cost,
    input  logic [  CostW-1:0]            skip_ion_cost,
    input  logic [    CostW:0]            skip_pair_cost,
    input  logic [IonCntW-1:0]            rows_stored,
    output logic                          cost_read,
    output logic [IonIdxW-1:0]            cost_read_addr,
    input  logic [MaxIons-1:0][CostW-1:0] cost_read_row,
    output logic                          solve_done,
    input  logic [IonIdxW-1:0]            answer_site,
    output logic                          answer_matched,
    output logic [IonIdxW-1:0]            answer_ion
);

  localparam int unsigned Cols = MaxIons;
  localparam int unsigned EntryW = CostW + 1;
  localparam int unsigned DistW = 18;
  localparam logic [DistW-1:0] DistMax = '1;
  localparam int unsigned PotW = 25;
  localparam int unsigned KeyW = DistW + 1;
  localparam int unsigned HolderW = IonIdxW + 3;

  // Row to scan next if the column is chosen: its held row, or for an empty
  // column the next row to insert
  typedef struct packed {
    logic               ready;
    logic               read;
    logic               pad;
    logic [IonIdxW-1:0] row;
  } pxt_km_holder_t;

  // Job shape
  logic                                      active_q;
  logic                                      done_q;
  logic           [IonCntW-1:0]              size_q;
  logic           [   Cols-1:0]              col_live_q;
  logic           [   Cols-1:0]              col_pad_q;
  logic           [IonCntW-1:0]              insert_row_q;
  logic                                      root_wait_q;

  // Column state
  logic           [   Cols-1:0][  DistW-1:0] dist_q;
  logic           [   Cols-1:0][IonIdxW-1:0] via_row_q;
  logic           [   Cols-1:0]              via_real_q;
  logic           [   Cols-1:0][   Cols-1:0] path_q;
  logic           [   Cols-1:0]              used_q;
  logic           [   Cols-1:0]              held_q;
  logic           [   Cols-1:0][IonIdxW-1:0] held_row_q;
  logic           [   Cols-1:0]              held_real_q;
  logic signed    [   PotW-1:0]              col_pot_q    [Cols];

  // Row state
  logic signed    [   PotW-1:0]              row_pot_q    [Cols];
  logic           [   Cols-1:0]              tree_q;

  // Argmin result
  logic                                      pick_valid;
  logic           [IonIdxW-1:0]              pick_col;
  logic           [   KeyW-1:0]              pick_key;
  pxt_km_holder_t                            pick_holder;
  logic                                      pick_scan;
  logic                                      pick_end;

  // Scan issue
  logic           [IonCntW-1:0]              next_row;
  logic                                      last_insert;
  logic                                      next_ready;
  logic                                      wait_ready;
  logic                                      root_issue;
  logic           [IonIdxW-1:0]              root_row;
  logic                                      issue;

  // Stage 1: row read
  logic                                      s1_valid_q;
  logic                                      s1_root_q;
  logic           [IonIdxW-1:0]              s1_col_q;
  logic           [  DistW-1:0]              s1_dist_q;
  logic           [IonIdxW-1:0]              s1_row_q;
  logic                                      s1_pad_q;
  logic signed    [   PotW-1:0]              s1_offset;

  // Phase end
  logic                                      end_q;
  logic                                      end_last_q;
  logic           [IonIdxW-1:0]              end_col_q;
  logic           [  DistW-1:0]              end_dist_q;
  logic           [   Cols-1:0]              end_path;

  // Stage 2: column update
  logic                                      s2_valid_q;
  logic                                      s2_root_q;
  logic           [IonIdxW-1:0]              s2_row_q;
  logic                                      s2_pad_q;
  logic signed    [   PotW-1:0]              s2_offset_q;
  logic           [   Cols-1:0]              s2_path_q;
  logic           [   Cols-1:0][  CostW-1:0] s2_code_q;
  logic           [   Cols-1:0]              col_take;
  logic           [   Cols-1:0][  DistW-1:0] col_dist;
  logic           [   Cols-1:0]              col_real;
  logic                                      s3_valid_q;

  // Stage 3: argmin inputs
  logic           [   Cols-1:0][   KeyW-1:0] arg_key;
  pxt_km_holder_t [   Cols-1:0]              arg_holder;

  // Pick the next row to insert once its costs are stored
  assign next_row    = insert_row_q + 1'b1;
  assign last_insert = (next_row == size_q);
  assign next_ready  = (next_row >= sites) || (rows_stored > next_row);
  assign wait_ready  = (insert_row_q >= sites) || (rows_stored > insert_row_q);

  assign pick_scan   = pick_valid && pick_key[0];
  assign pick_end    = pick_valid && !pick_key[0];
  assign root_issue  = (root_wait_q && wait_ready) || (pick_end && pick_holder.ready);
  assign root_row    = IonIdxW'(insert_row_q);
  assign issue       = pick_scan || root_issue;

  // Read the chosen row, or the row that waited for its costs
  always_comb begin
    if (pick_valid) begin
      cost_read      = pick_holder.read;
      cost_read_addr = pick_holder.row;
    end else begin
      cost_read      = root_wait_q && wait_ready && (insert_row_q < sites);
      cost_read_addr = root_row;
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      done_q       <= 1'b0;
      insert_row_q <= '0;
      root_wait_q  <= 1'b0;
      s1_valid_q   <= 1'b0;
      s1_root_q    <= 1'b0;
      end_q        <= 1'b0;
      end_last_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s2_root_q    <= 1'b0;
      s3_valid_q   <= 1'b0;
    end else begin
      s1_valid_q <= active_q && issue;
      s1_root_q  <= !pick_scan;
      end_q      <= active_q && pick_end;
      end_last_q <= pick_end && last_insert;
      s2_valid_q <= s1_valid_q;
      s2_root_q  <= s1_root_q;
      s3_valid_q <= s2_valid_q;

      if (solve_start) begin
        active_q     <= 1'b1;
        done_q       <= 1'b0;
        insert_row_q <= '0;
        root_wait_q  <= 1'b1;
      end else if (active_q) begin
        if (root_issue) begin
          root_wait_q <= 1'b0;
        end
        if (pick_end) begin
          if (last_insert) begin
            active_q <= 1'b0;
          end else begin
            insert_row_q <= next_row;
            root_wait_q  <= !pick_holder.ready;
          end
        end
      end
      if (end_q && end_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  // Job shape, fixed for the job
  always_ff @(posedge clk) begin
    if (solve_start) begin
      size_q <= (sites > ions) ? sites : ions;
      for (int unsigned j = 0; j < Cols; j++) begin
        col_live_q[j] <= (IonCntW'(j) < sites) || (IonCntW'(j) < ions);
        col_pad_q[j]  <= (IonCntW'(j) >= ions);
      end
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_col_q  <= pick_col;
      s1_dist_q <= pick_key[KeyW-1:1];
      s1_row_q  <= pick_valid ? pick_holder.row : root_row;
      s1_pad_q  <= pick_valid ? pick_holder.pad : (insert_row_q >= sites);
    end
    if (pick_end) begin
      end_col_q  <= pick_col;
      end_dist_q <= pick_key[KeyW-1:1];
    end
  end

  // Scan offset: the distance of the scanned row less its potential
  assign s1_offset = s1_root_q ? '0 : PotW'(sub(SumW'(s1_dist_q), SumW'(row_pot_q[s1_row_q])));
  assign end_path  = path_q[end_col_q];

  // Potentials: a scan takes its distance off the row and column it reaches,
  // and the phase end adds the final distance back to every row and column
  // of the tree
  always_ff @(posedge clk) begin
    if (solve_start) begin
      row_pot_q <= '{default: '0};
      col_pot_q <= '{default: '0};
    end else begin
      for (int unsigned i = 0; i < Cols; i++) begin
        if (end_q && tree_q[i]) begin
          row_pot_q[i] <= row_pot_q[i] + $signed({{(PotW - DistW) {1'b0}}, end_dist_q});
        end else if (s1_valid_q && !s1_root_q && s1_row_q == IonIdxW'(i)) begin
          row_pot_q[i] <= row_pot_q[i] - $signed({{(PotW - DistW) {1'b0}}, s1_dist_q});
        end
      end
      for (int unsigned j = 0; j < Cols; j++) begin
        if (end_q && used_q[j]) begin
          col_pot_q[j] <= col_pot_q[j] + $signed({{(PotW - DistW) {1'b0}}, end_dist_q});
        end else if (s1_valid_q && !s1_root_q && s1_col_q == IonIdxW'(j)) begin
          col_pot_q[j] <= col_pot_q[j] - $signed({{(PotW - DistW) {1'b0}}, s1_dist_q});
        end
      end
    end
  end

  // Used columns and tree rows, cleared at the phase end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      tree_q <= '0;
      held_q <= '0;
    end else if (solve_start) begin
      used_q <= '0;
      tree_q <= '0;
      held_q <= '0;
    end else begin
      if (end_q) begin
        used_q <= '0;
        tree_q <= '0;
        held_q <= held_q | end_path;
      end
      if (s1_valid_q) begin
        tree_q[s1_row_q] <= 1'b1;
        if (!s1_root_q) begin
          used_q[s1_col_q] <= 1'b1;
        end
      end
    end
  end

  // Augment along the path of the phase's last column
  always_ff @(posedge clk) begin
    if (end_q) begin
      for (int unsigned j = 0; j < Cols; j++) begin
        if (end_path[j]) begin
          held_row_q[j]  <= via_row_q[j];
          held_real_q[j] <= via_real_q[j];
        end
      end
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_row_q    <= s1_row_q;
      s2_pad_q    <= s1_pad_q;
      s2_offset_q <= s1_offset;
      s2_path_q   <= s1_root_q ? '0 : path_q[s1_col_q];
      if (!s1_pad_q) begin
        s2_code_q <= cost_read_row;
      end
    end
  end

  // Update every live column that is not used
  always_comb begin
    for (int unsigned j = 0; j < Cols; j++) begin
      logic        [EntryW-1:0] entry;
      logic signed [  SumW-1:0] sum;
      logic signed [  SumW-1:0] margin;
      if (s2_pad_q) begin
        entry = EntryW'(skip_ion_cost);
      end else if (col_pad_q[j]) begin
        entry = EntryW'(skip_site_cost);
      end else if (s2_code_q[j] == CostForbidden) begin
        entry = skip_pair_cost;
      end else begin
        entry = EntryW'(s2_code_q[j]);
      end
      col_real[j] = !s2_pad_q && !col_pad_q[j] && (s2_code_q[j] != CostForbidden);

      sum = add3(SumW'(entry), SumW'(col_pot_q[j]), SumW'(s2_offset_q));
      margin = add3_sub(SumW'(entry), SumW'(col_pot_q[j]), SumW'(s2_offset_q), SumW'(dist_q[j]));
      col_dist[j] = (sum[SumW-1:DistW] != '0) ? DistMax : sum[DistW-1:0];
      col_take[j] = s2_valid_q && col_live_q[j] && !used_q[j] && (s2_root_q || margin[SumW-1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < Cols; j++) begin
      if (col_take[j]) begin
        dist_q[j]     <= col_dist[j];
        via_row_q[j]  <= s2_row_q;
        via_real_q[j] <= col_real[j];
        path_q[j]     <= s2_path_q | (Cols'(1) << j);
      end
    end
  end

  // Choose the nearest unused column, an empty one first on equal distance
  always_comb begin
    for (int unsigned j = 0; j < Cols; j++) begin
      arg_key[j] = (used_q[j] || !col_live_q[j]) ? '1 : {dist_q[j], held_q[j]};
      if (held_q[j]) begin
        arg_holder[j].pad   = (IonCntW'(held_row_q[j]) >= sites);
        arg_holder[j].row   = held_row_q[j];
        arg_holder[j].read  = (IonCntW'(held_row_q[j]) < sites);
        arg_holder[j].ready = 1'b1;
      end else begin
        // Readiness reaches the pick a cycle late, which only delays a row
        // that has just been stored
        arg_holder[j].pad   = (next_row >= sites);
        arg_holder[j].row   = IonIdxW'(next_row);
        arg_holder[j].read  = (next_row < sites) && next_ready && !last_insert;
        arg_holder[j].ready = next_ready && !last_insert;
      end
    end
  end

  // The key's low bit is 1 for a held column, so an empty column wins a tie
  // and ends the phase
  pxt_assign_argmin #(
      .Inputs(Cols),
      .KeyW  (KeyW),
      .DataW (HolderW)
  ) u_argmin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_valid_q),
      .in_key   (arg_key),
      .in_data  (arg_holder),
      .out_valid(pick_valid),
      .out_index(pick_col),
      .out_key  (pick_key),
      .out_data (pick_holder)
  );

  // Answer for one site
  always_comb begin
    answer_matched = 1'b0;
    answer_ion     = '0;
    for (int unsigned j = 0; j < Cols; j++) begin
      if (held_q[j] && held_real_q[j] && held_row_q[j] == answer_site) begin
        answer_matched = 1'b1;
        answer_ion     = IonIdxW'(j);
      end
    end
  end

  assign solve_done = done_q;

endmodule
