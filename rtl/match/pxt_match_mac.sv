// Matcher MAC array and masked sums

module pxt_match_mac
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic            [SpeciesCntW-1:0]                species_count,
    input  pxt_match_geom_t [ MaxSpecies-1:0]                geom,
    input  logic                                             tmpl_set,
    input  logic            [       SeqW-1:0]                start_count,
    input  logic            [       SeqW-1:0]                loaded_count,
    input  logic                                             tmpl_mac_hold,
    input  logic                                             win_wr_en,
    input  logic            [   WinAddrW-1:0]                win_wr_addr,
    input  pxt_match_row_t                                   win_wr_data,
    output logic                                             mac_tmpl_rd_en,
    output logic                                             mac_tmpl_set,
    output logic            [   SpeciesW-1:0]                mac_tmpl_species,
    output logic            [   TmplRowW-1:0]                mac_tmpl_row,
    input  logic            [    NumTaps-1:0][TmplCoefW-1:0] tmpl_mac_row,
    output logic                                             place_valid,
    output pxt_match_tag_t                                   place_tag,
    output pxt_match_sums_t                                  place_sums
);

  localparam int unsigned ProdW = 2 * PixW;
  localparam int unsigned SqW = 2 * PixW - 1;
  localparam int unsigned Part = 3;
  localparam int unsigned Parts = NumTaps / Part;

  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [SpeciesW-1:0]  species;
    logic [OffsetW-1:0]   dy_idx;
    logic                 first;
    logic                 last;
    logic                 species_last;
    logic                 cand_last;
    logic                 row_used;
    logic [1:0]           shift;
    logic [TmplSizeW-1:0] size;
  } row_tag_t;

  // Sequencer
  logic                           active_q;
  logic            [   SlotW-1:0] slot_q;
  logic            [SpeciesW-1:0] species_q;
  logic            [ OffsetW-1:0] dy_q;
  logic            [TmplRowW-1:0] row_q;
  logic            [    SeqW-1:0] mac_count_q;
  pxt_match_geom_t                cur_geom;
  logic                           row_last;
  logic                           group_last;
  logic                           species_last;
  logic                           cand_last;
  logic                           cand_ready;
  logic                           take_next;
  logic            [         1:0] shift;
  logic            [ WinRowW-1:0] win_row;

  assign cur_geom     = geom[species_q];
  assign row_last     = (row_q == cur_geom.rows - 1'b1);
  assign group_last   = (dy_q == OffsetW'(NumOffsets - 1));
  assign species_last = ({1'b0, species_q} == species_count - 1'b1);
  assign cand_last    = row_last && group_last && species_last;
  assign cand_ready   = (start_count != mac_count_q) && (loaded_count != mac_count_q);
  assign take_next    = cand_ready && (!active_q || cand_last) && !tmpl_mac_hold;
  assign shift        = 2'(3'd4 - cur_geom.half);
  assign win_row      = WinRowW'(dy_q) + row_q + WinRowW'(shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      slot_q      <= '0;
      species_q   <= '0;
      dy_q        <= '0;
      row_q       <= '0;
      mac_count_q <= '0;
    end else if (take_next) begin
      active_q    <= 1'b1;
      slot_q      <= mac_count_q[SlotW-1:0];
      species_q   <= '0;
      dy_q        <= '0;
      row_q       <= '0;
      mac_count_q <= mac_count_q + 1'b1;
    end else if (active_q) begin
      if (cand_last) begin
        active_q <= 1'b0;
      end else if (row_last) begin
        row_q <= '0;
        if (group_last) begin
          dy_q      <= '0;
          species_q <= species_q + 1'b1;
        end else begin
          dy_q <= dy_q + 1'b1;
        end
      end else begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  assign mac_tmpl_rd_en   = active_q;
  assign mac_tmpl_set     = tmpl_set;
  assign mac_tmpl_species = species_q;
  assign mac_tmpl_row     = row_q;

  // Window memory, the MAC array's copy
  pxt_match_row_t win_rd_data;

  pxt_ram_1r1w #(
      .Depth(WinDepth),
      .Width($bits(pxt_match_row_t))
  ) u_win_ram (
      .clk    (clk),
      .wr_en  (win_wr_en),
      .wr_addr(win_wr_addr),
      .wr_data(win_wr_data),
      .rd_en  (active_q),
      .rd_addr({slot_q, win_row}),
      .rd_data(win_rd_data)
  );

  // Stage tags
  row_tag_t tag_s0;
  row_tag_t tag_s1;
  row_tag_t tag_s2;
  row_tag_t tag_s3;
  row_tag_t tag_s4;
  row_tag_t tag_s5;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tap geometry fields are used up by stage 3
  row_tag_t tag_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [6:1] valid_q;

  always_comb begin
    tag_s0.slot         = slot_q;
    tag_s0.species      = species_q;
    tag_s0.dy_idx       = dy_q;
    tag_s0.first        = (row_q == '0);
    tag_s0.last         = row_last;
    tag_s0.species_last = group_last;
    tag_s0.cand_last    = cand_last;
    tag_s0.row_used     = (row_q < cur_geom.size);
    tag_s0.shift        = shift;
    tag_s0.size         = cur_geom.size;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], active_q};
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      tag_s1 <= tag_s0;
    end
    if (valid_q[1]) begin
      tag_s2 <= tag_s1;
    end
    if (valid_q[2]) begin
      tag_s3 <= tag_s2;
    end
    if (valid_q[3]) begin
      tag_s4 <= tag_s3;
    end
    if (valid_q[4]) begin
      tag_s5 <= tag_s4;
    end
    if (valid_q[5]) begin
      tag_s6 <= tag_s5;
    end
  end

  // Register the memory outputs
  logic           [NumTaps-1:0][TmplCoefW-1:0] coef_s2;
  pxt_match_row_t                              pix_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      coef_s2 <= tmpl_mac_row;
      pix_s2  <= win_rd_data;
    end
  end

  // Centre the template in the nine taps and mask unused taps
  logic [NumTaps-1:0][PixW-1:0] tap_s3;
  logic [NumTaps-1:0]           tap_used_s3;
  logic [WinSize-1:0][PixW-1:0] pix_s3;
  logic [WinSize-1:0]           pix_valid_s3;
  logic [NumTaps-1:0][PixW-1:0] tap_aligned;
  logic [NumTaps-1:0]           tap_used;

  always_comb begin
    for (int unsigned j = 0; j < NumTaps; j++) begin
      logic [3:0] col;
      col            = 4'(j) - 4'(tag_s2.shift);
      tap_used[j]    = tag_s2.row_used && (4'(j) >= 4'(tag_s2.shift)) && (col < tag_s2.size);
      tap_aligned[j] = '0;
      for (int unsigned c = 0; c < NumTaps; c++) begin
        if (tap_used[j] && col == 4'(c)) begin
          tap_aligned[j] = coef_s2[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      tap_s3      <= tap_aligned;
      tap_used_s3 <= tap_used;
      for (int unsigned c = 0; c < WinSize; c++) begin
        pix_s3[c]       <= pix_s2[c].pix;
        pix_valid_s3[c] <= pix_s2[c].valid;
      end
    end
  end

  // Products: the MAC array and the squares for the side lanes. The MAC
  // products are kept as two halves of the pixel and joined in the adder
  // tree, which is shorter than a full 16 by 16 product in one stage.
  localparam int unsigned ByteW = 8;
  localparam int unsigned CrossLowW = PixW + ByteW + 1;
  localparam int unsigned CrossHighW = PixW + ByteW;
  logic [NumOffsets-1:0][NumTaps-1:0][ CrossLowW-1:0] cross_low_s4;
  logic [NumOffsets-1:0][NumTaps-1:0][CrossHighW-1:0] cross_high_s4;
  logic [   NumTaps-1:0][    SqW-1:0]                 tap_sq_s4;
  logic [   WinSize-1:0][    SqW-1:0]                 pix_sq_s4;
  logic [   NumTaps-1:0][   PixW-1:0]                 tap_s4;
  logic [   NumTaps-1:0]                              tap_used_s4;
  logic [   WinSize-1:0][   PixW-1:0]                 pix_s4;
  logic [   WinSize-1:0]                              pix_valid_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        for (int unsigned j = 0; j < NumTaps; j++) begin
          cross_low_s4[d][j]  <= signed'(tap_s3[j]) * signed'({1'b0, pix_s3[d+j][ByteW-1:0]});
          cross_high_s4[d][j] <= signed'(tap_s3[j]) * signed'(pix_s3[d+j][PixW-1:ByteW]);
        end
      end
      for (int unsigned j = 0; j < NumTaps; j++) begin
        tap_sq_s4[j] <= SqW'(signed'(tap_s3[j]) * signed'(tap_s3[j]));
      end
      for (int unsigned c = 0; c < WinSize; c++) begin
        pix_sq_s4[c] <= SqW'(signed'(pix_s3[c]) * signed'(pix_s3[c]));
      end
      tap_s4       <= tap_s3;
      tap_used_s4  <= tap_used_s3;
      pix_s4       <= pix_s3;
      pix_valid_s4 <= pix_valid_s3;
    end
  end

  // Masked sums of three taps
  localparam int unsigned PartCrossW = ProdW + 2;
  localparam int unsigned PartLinW = PixW + 2;
  localparam int unsigned PartSqW = SqW + 2;

  typedef struct packed {
    logic [2:0]                   n;
    logic signed [PartLinW-1:0]   st;
    logic [PartSqW-1:0]           stt;
    logic signed [PartLinW-1:0]   sp;
    logic [PartSqW-1:0]           spp;
    logic signed [PartCrossW-1:0] stp;
  } part_sums_t;

  localparam int unsigned RowCrossW = ProdW + 4;
  localparam int unsigned RowLinW = PixW + 4;
  localparam int unsigned RowSqW = SqW + 4;

  typedef struct packed {
    logic [3:0]                  n;
    logic signed [RowLinW-1:0]   st;
    logic [RowSqW-1:0]           stt;
    logic signed [RowLinW-1:0]   sp;
    logic [RowSqW-1:0]           spp;
    logic signed [RowCrossW-1:0] stp;
  } row_sums_t;

  part_sums_t [NumOffsets-1:0][Parts-1:0] part_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        for (int unsigned g = 0; g < Parts; g++) begin
          part_sums_t sums;
          sums = '0;
          for (int unsigned k = 0; k < Part; k++) begin
            int unsigned j;
            logic        pix_ok;
            logic        tap_ok;
            j = g * Part + k;
            pix_ok = pix_valid_s4[d+j];
            tap_ok = tap_used_s4[j];
            sums.n = sums.n + 3'(pix_ok && tap_ok);
            sums.st = sums.st + (pix_ok ? PartLinW'(signed'(tap_s4[j])) : '0);
            sums.stt = sums.stt + (pix_ok ? PartSqW'(tap_sq_s4[j]) : '0);
            sums.sp = sums.sp + (tap_ok ? PartLinW'(signed'(pix_s4[d+j])) : '0);
            sums.spp = sums.spp + (tap_ok ? PartSqW'(pix_sq_s4[d+j]) : '0);
            sums.stp = sums.stp + (PartCrossW'(signed'(cross_high_s4[d][j])) <<< ByteW) +
                PartCrossW'(signed'(cross_low_s4[d][j]));
          end
          part_s5[d][g] <= sums;
        end
      end
    end
  end

  // Row sums per horizontal offset
  row_sums_t [NumOffsets-1:0] row_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        row_sums_t sums;
        sums = '0;
        for (int unsigned g = 0; g < Parts; g++) begin
          sums.n   = sums.n + 4'(part_s5[d][g].n);
          sums.st  = sums.st + RowLinW'(part_s5[d][g].st);
          sums.stt = sums.stt + RowSqW'(part_s5[d][g].stt);
          sums.sp  = sums.sp + RowLinW'(part_s5[d][g].sp);
          sums.spp = sums.spp + RowSqW'(part_s5[d][g].spp);
          sums.stp = sums.stp + RowCrossW'(part_s5[d][g].stp);
        end
        row_s6[d] <= sums;
      end
    end
  end

  // Accumulate the rows of one offset group
  pxt_match_sums_t [NumOffsets-1:0] acc_q;
  pxt_match_sums_t [NumOffsets-1:0] acc_next;
  pxt_match_sums_t [NumOffsets-1:0] hold_q;

  always_comb begin
    for (int unsigned d = 0; d < NumOffsets; d++) begin
      pxt_match_sums_t base;
      base            = tag_s6.first ? '0 : acc_q[d];
      acc_next[d].n   = base.n + NW'(row_s6[d].n);
      acc_next[d].st  = base.st + SumW'(row_s6[d].st);
      acc_next[d].stt = base.stt + SqSumW'(row_s6[d].stt);
      acc_next[d].sp  = base.sp + SumW'(row_s6[d].sp);
      acc_next[d].spp = base.spp + SqSumW'(row_s6[d].spp);
      acc_next[d].stp = base.stp + CrossSumW'(row_s6[d].stp);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      acc_q <= acc_next;
      if (tag_s6.last) begin
        hold_q <= acc_next;
      end
    end
  end

  // Hand the seven placements of a group on, one a cycle
  logic                         ser_active_q;
  logic           [OffsetW-1:0] ser_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The horizontal offset comes from the hand-off index instead
  pxt_match_tag_t               ser_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         ser_load;

  assign ser_load = valid_q[6] && tag_s6.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_active_q <= 1'b0;
      ser_index_q  <= '0;
    end else if (ser_load) begin
      ser_active_q <= 1'b1;
      ser_index_q  <= '0;
    end else if (ser_active_q) begin
      if (ser_index_q == OffsetW'(NumOffsets - 1)) begin
        ser_active_q <= 1'b0;
      end
      ser_index_q <= ser_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ser_load) begin
      ser_tag_q.slot         <= tag_s6.slot;
      ser_tag_q.species      <= tag_s6.species;
      ser_tag_q.dy_idx       <= tag_s6.dy_idx;
      ser_tag_q.dx_idx       <= '0;
      ser_tag_q.species_last <= tag_s6.species_last;
      ser_tag_q.cand_last    <= tag_s6.cand_last;
    end
  end

  logic ser_end;
  assign ser_end = (ser_index_q == OffsetW'(NumOffsets - 1));

  // Register the hand-off, so that the wide select has its own stage
  logic            place_valid_q;
  pxt_match_tag_t  place_tag_q;
  pxt_match_sums_t place_sums_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= ser_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ser_active_q) begin
      place_tag_q.slot         <= ser_tag_q.slot;
      place_tag_q.species      <= ser_tag_q.species;
      place_tag_q.dy_idx       <= ser_tag_q.dy_idx;
      place_tag_q.dx_idx       <= ser_index_q;
      place_tag_q.species_last <= ser_tag_q.species_last && ser_end;
      place_tag_q.cand_last    <= ser_tag_q.cand_last && ser_end;
      for (int unsigned d = 0; d < NumOffsets; d++) begin
        if (ser_index_q == OffsetW'(d)) begin
          place_sums_q <= hold_q[d];
        end
      end
    end
  end

  assign place_valid = place_valid_q;
  assign place_tag   = place_tag_q;
  assign place_sums  = place_sums_q;

endmodule
