// Neighbour search

module pxt_fit_nbr
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          start,
    input  logic          [   IonCntW-1:0]                ion_count,
    input  logic          [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size,
    input  logic          [MaxSpecies-1:0][PsfWidthW-1:0] psf_width,
    input  logic          [   MaxIons-1:0][       XW-1:0] cx,
    input  logic          [   MaxIons-1:0][       YW-1:0] cy,
    input  logic          [   MaxIons-1:0][ SpeciesW-1:0] species,
    output logic                                          list_valid,
    output logic          [   IonIdxW-1:0]                list_ion,
    output pxt_fit_nbrs_t                                 list
);

  // The widest reach is 3 * 255 / 16 < 48 pixels, so box distances of 64 and
  // more never qualify. A qualified ion then lies less than 64 + 7 pixels from
  // the centre on each axis, which seven bits hold.
  localparam int unsigned LimitW = 12;
  localparam int unsigned HalfW = TmplSizeW - 1;
  localparam int unsigned ReachW = 6;
  localparam int unsigned ReachDistW = 2 * ReachW + 1;
  localparam int unsigned CentreW = 7;
  localparam int unsigned DistW = 2 * CentreW + 1;
  localparam int unsigned KeyW = DistW + 1;
  localparam logic [KeyW-1:0] KeyNone = {KeyW{1'b1}};
  localparam int unsigned CoordW = XW + 2;
  localparam int unsigned Groups = 16;
  localparam int unsigned PerGroup = MaxIons / Groups;
  localparam int unsigned Quads = Groups / 4;

  typedef logic signed [CoordW-1:0] coord_t;

  typedef enum logic [2:0] {
    StIdle,
    StNear,
    StKeys,
    StCount,
    StPick,
    StMerge,
    StWait,
    StWrite
  } state_e;

  state_e state_q;
  logic [IonCntW-1:0] count_q;
  logic [IonIdxW-1:0] ion_q;
  logic [MaxSpecies-1:0][LimitW-1:0] limit_q;
  logic load_ion;
  logic [IonIdxW-1:0] load_index;
  coord_t centre_x_q;
  coord_t centre_y_q;
  coord_t box_x_low_q;
  coord_t box_x_high_q;
  coord_t box_y_low_q;
  coord_t box_y_high_q;
  logic [MaxIons-1:0][ReachW-1:0] box_dx_q;
  logic [MaxIons-1:0][ReachW-1:0] box_dy_q;
  logic [MaxIons-1:0][CentreW-1:0] centre_dx_q;
  logic [MaxIons-1:0][CentreW-1:0] centre_dy_q;
  logic [MaxIons-1:0] near_q;
  logic [MaxIons-1:0][KeyW-1:0] key_q;
  logic [MaxIons-1:0] taken_q;
  logic [MaxIons-1:0] taken_now;
  logic [IonCntW-1:0] qualified_q;
  logic [IonCntW-1:0] qualified_now;
  logic [NbrCntW-1:0] found_q;
  logic [NbrCntW-1:0] wanted_q;
  logic [MaxNbrs-1:0][IonIdxW-1:0] pick_q;
  logic [Groups-1:0][KeyW-1:0] group_key_q;
  logic [Groups-1:0][IonIdxW-1:0] group_ion_q;
  logic [Quads-1:0][KeyW-1:0] quad_key_q;
  logic [Quads-1:0][IonIdxW-1:0] quad_ion_q;
  logic [MaxIons-1:0] win_onehot_q;
  logic win_valid_q;

  // Reach of each species, 256 d^2 <= 9 w^2 as d^2 <= floor(9 w^2 / 256)
  always_ff @(posedge clk) begin
    if (start) begin
      for (int s = 0; s < MaxSpecies; s++) begin
        logic [PsfWidthW-1:0] width;
        width = (psf_width[s] < PsfWidthW'(8)) ? PsfWidthW'(8) : psf_width[s];
        limit_q[s] <= LimitW'((20'(width) * 20'(width) * 20'd9) >> 8);
      end
    end
  end

  // Sequence the ions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      count_q     <= '0;
      ion_q       <= '0;
      found_q     <= '0;
      wanted_q    <= '0;
      taken_q     <= '0;
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (start) begin
            count_q <= ion_count;
            ion_q   <= '0;
            state_q <= (ion_count == '0) ? StIdle : StNear;
          end
        end
        StNear:  state_q <= StKeys;
        StKeys:  state_q <= StCount;
        StCount: begin
          taken_q <= '0;
          found_q <= '0;
          wanted_q <= (qualified_now > IonCntW'(MaxNbrs)) ? NbrCntW'(MaxNbrs) :
              NbrCntW'(qualified_now);
          state_q <= (qualified_now == '0) ? StWrite : StPick;
        end
        StPick: begin
          taken_q <= taken_now;
          state_q <= StMerge;
        end
        StMerge: state_q <= StWait;
        StWait: begin
          win_valid_q <= 1'b1;
          found_q     <= found_q + 1'b1;
          state_q     <= (found_q + 1'b1 == wanted_q) ? StWrite : StPick;
        end
        StWrite: begin
          ion_q   <= ion_q + 1'b1;
          state_q <= (IonCntW'(ion_q) + 1'b1 == count_q) ? StIdle : StNear;
        end
        default: state_q <= StIdle;
      endcase
      if (start && state_q != StIdle) begin
        state_q <= (ion_count == '0) ? StIdle : StNear;
        count_q <= ion_count;
        ion_q   <= '0;
      end
    end
  end

  // Latch the centre and window box of the next ion
  assign load_ion   = start || (state_q == StWrite);
  assign load_index = start ? '0 : ion_q + 1'b1;

  always_ff @(posedge clk) begin
    if (load_ion) begin
      logic [HalfW-1:0] half;
      half = HalfW'(tmpl_size[species[load_index]] >> 1);
      centre_x_q   <= coord_t'(cx[load_index]);
      centre_y_q   <= coord_t'(cy[load_index]);
      box_x_low_q  <= coord_t'(cx[load_index]) - coord_t'(half);
      box_x_high_q <= coord_t'(cx[load_index]) + coord_t'(half);
      box_y_low_q  <= coord_t'(cy[load_index]) - coord_t'(half);
      box_y_high_q <= coord_t'(cy[load_index]) + coord_t'(half);
    end
  end

  // Distances of every ion to the box and to the centre
  always_ff @(posedge clk) begin
    if (state_q == StNear) begin
      for (int j = 0; j < MaxIons; j++) begin
        coord_t below_x;
        coord_t above_x;
        coord_t below_y;
        coord_t above_y;
        coord_t box_dx;
        coord_t box_dy;
        coord_t dx;
        coord_t dy;
        below_x = box_x_low_q - coord_t'(cx[j]);
        above_x = coord_t'(cx[j]) - box_x_high_q;
        below_y = box_y_low_q - coord_t'(cy[j]);
        above_y = coord_t'(cy[j]) - box_y_high_q;
        box_dx = (below_x > 0) ? below_x : (above_x > 0) ? above_x : '0;
        box_dy = (below_y > 0) ? below_y : (above_y > 0) ? above_y : '0;
        dx = centre_x_q - coord_t'(cx[j]);
        dy = centre_y_q - coord_t'(cy[j]);
        if (dx < 0) dx = -dx;
        if (dy < 0) dy = -dy;
        box_dx_q[j] <= ReachW'(box_dx);
        box_dy_q[j] <= ReachW'(box_dy);
        centre_dx_q[j] <= CentreW'(dx);
        centre_dy_q[j] <= CentreW'(dy);
        near_q[j] <= (box_dx < coord_t'(1 << ReachW)) && (box_dy < coord_t'(1 << ReachW)) &&
            (IonCntW'(j) < count_q) && (IonIdxW'(j) != ion_q);
      end
    end
  end

  // Qualify against the reach of each ion's species, keyed by centre distance
  always_ff @(posedge clk) begin
    if (state_q == StKeys) begin
      for (int j = 0; j < MaxIons; j++) begin
        logic [ReachDistW-1:0] box_dist2;
        logic [DistW-1:0] dist2;
        box_dist2 = ReachDistW'(box_dx_q[j]) * ReachDistW'(box_dx_q[j]) +
            ReachDistW'(box_dy_q[j]) * ReachDistW'(box_dy_q[j]);
        dist2 = DistW'(centre_dx_q[j]) * DistW'(centre_dx_q[j]) +
            DistW'(centre_dy_q[j]) * DistW'(centre_dy_q[j]);
        if (near_q[j] && box_dist2 <= ReachDistW'(limit_q[species[j]])) begin
          key_q[j] <= {1'b0, dist2};
        end else begin
          key_q[j] <= KeyNone;
        end
      end
    end
  end

  // Count the qualified ions
  always_comb begin
    qualified_now = '0;
    for (int j = 0; j < MaxIons; j++) begin
      qualified_now = qualified_now + IonCntW'(key_q[j] != KeyNone);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StCount) begin
      qualified_q <= qualified_now;
    end
  end

  // Take the nearest remaining ion in three registered levels of four-way
  // compares, the lower index on ties
  always_comb begin
    taken_now = taken_q;
    if (win_valid_q) begin
      taken_now = taken_q | win_onehot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StPick) begin
      for (int g = 0; g < Groups; g++) begin
        logic [KeyW-1:0] best_key;
        logic [IonIdxW-1:0] best_ion;
        best_key = KeyNone;
        best_ion = IonIdxW'(g * PerGroup);
        for (int k = 0; k < PerGroup; k++) begin
          logic [KeyW-1:0] key;
          key = taken_now[g*PerGroup+k] ? KeyNone : key_q[g*PerGroup+k];
          if (key < best_key) begin
            best_key = key;
            best_ion = IonIdxW'(g * PerGroup + k);
          end
        end
        group_key_q[g] <= best_key;
        group_ion_q[g] <= best_ion;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StMerge) begin
      for (int q = 0; q < Quads; q++) begin
        logic [KeyW-1:0] best_key;
        logic [IonIdxW-1:0] best_ion;
        best_key = group_key_q[4*q];
        best_ion = group_ion_q[4*q];
        for (int g = 1; g < 4; g++) begin
          if (group_key_q[4*q+g] < best_key) begin
            best_key = group_key_q[4*q+g];
            best_ion = group_ion_q[4*q+g];
          end
        end
        quad_key_q[q] <= best_key;
        quad_ion_q[q] <= best_ion;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StWait) begin
      logic [KeyW-1:0] best_key;
      logic [IonIdxW-1:0] best_ion;
      best_key = quad_key_q[0];
      best_ion = quad_ion_q[0];
      for (int q = 1; q < Quads; q++) begin
        if (quad_key_q[q] < best_key) begin
          best_key = quad_key_q[q];
          best_ion = quad_ion_q[q];
        end
      end
      win_onehot_q <= MaxIons'(1) << best_ion;
      pick_q[found_q] <= best_ion;
    end
  end

  // Hand over the list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else begin
      list_valid <= (state_q == StWrite);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StWrite) begin
      list_ion     <= ion_q;
      list.count   <= found_q;
      list.crowded <= qualified_q > IonCntW'(MaxNbrs);
      for (int n = 0; n < MaxNbrs; n++) begin
        list.ion[n] <= (NbrCntW'(n) < found_q) ? pick_q[n] : '0;
      end
    end
  end

endmodule
