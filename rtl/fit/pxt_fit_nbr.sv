// Neighbour mask

module pxt_fit_nbr
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic [   IonCntW-1:0]                ion_count,
    input  logic [MaxSpecies-1:0][TmplSizeW-1:0] tmpl_size,
    input  logic [MaxSpecies-1:0][PsfWidthW-1:0] psf_width,
    input  logic [   MaxIons-1:0][       XW-1:0] cx,
    input  logic [   MaxIons-1:0][       YW-1:0] cy,
    input  logic [   MaxIons-1:0][ SpeciesW-1:0] species,
    input  logic                                 req_valid,
    input  logic [   IonIdxW-1:0]                req_ion,
    output logic                                 mask_valid,
    output logic [   IonIdxW-1:0]                mask_ion,
    output logic [   MaxIons-1:0]                mask,
    output logic [   NbrCntW-1:0]                mask_count
);

  // The widest reach is 3 * 255 / 16 < 48 pixels, so box distances of 64 and
  // more never qualify
  localparam int unsigned LimitW = 12;
  localparam int unsigned HalfW = TmplSizeW - 1;
  localparam int unsigned ReachW = 6;
  localparam int unsigned ReachDistW = 2 * ReachW + 1;
  localparam int unsigned CoordW = XW + 2;

  typedef logic signed [CoordW-1:0] coord_t;

  logic [MaxSpecies-1:0][LimitW-1:0] limit_q;
  logic [IonCntW-1:0] count_q;
  logic [2:0] valid_q;
  logic [IonIdxW-1:0] ion_q[3];
  coord_t box_x_low_q;
  coord_t box_x_high_q;
  coord_t box_y_low_q;
  coord_t box_y_high_q;
  logic [MaxIons-1:0][ReachW-1:0] box_dx_q;
  logic [MaxIons-1:0][ReachW-1:0] box_dy_q;
  logic [MaxIons-1:0] near_q;
  logic [MaxIons-1:0] qualified_q;
  logic [IonCntW-1:0] count_now;

  // Reach of each species, 256 d^2 <= 9 w^2 as d^2 <= floor(9 w^2 / 256)
  always_ff @(posedge clk) begin
    if (start) begin
      count_q <= ion_count;
      for (int s = 0; s < MaxSpecies; s++) begin
        logic [PsfWidthW-1:0] width;
        width = (psf_width[s] < PsfWidthW'(8)) ? PsfWidthW'(8) : psf_width[s];
        limit_q[s] <= LimitW'((20'(width) * 20'(width) * 20'd9) >> 8);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], req_valid};
    end
  end

  // Latch the window box of the requested ion
  always_ff @(posedge clk) begin
    if (req_valid) begin
      logic [HalfW-1:0] half;
      half = HalfW'(tmpl_size[species[req_ion]] >> 1);
      ion_q[0]     <= req_ion;
      box_x_low_q  <= coord_t'(cx[req_ion]) - coord_t'(half);
      box_x_high_q <= coord_t'(cx[req_ion]) + coord_t'(half);
      box_y_low_q  <= coord_t'(cy[req_ion]) - coord_t'(half);
      box_y_high_q <= coord_t'(cy[req_ion]) + coord_t'(half);
    end
  end

  // Distances of every ion to the box
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      ion_q[1] <= ion_q[0];
      for (int j = 0; j < MaxIons; j++) begin
        coord_t below_x;
        coord_t above_x;
        coord_t below_y;
        coord_t above_y;
        coord_t box_dx;
        coord_t box_dy;
        below_x = box_x_low_q - coord_t'(cx[j]);
        above_x = coord_t'(cx[j]) - box_x_high_q;
        below_y = box_y_low_q - coord_t'(cy[j]);
        above_y = coord_t'(cy[j]) - box_y_high_q;
        box_dx  = (below_x > 0) ? below_x : (above_x > 0) ? above_x : '0;
        box_dy  = (below_y > 0) ? below_y : (above_y > 0) ? above_y : '0;
        box_dx_q[j] <= ReachW'(box_dx);
        box_dy_q[j] <= ReachW'(box_dy);
        near_q[j] <= (box_dx < coord_t'(1 << ReachW)) && (box_dy < coord_t'(1 << ReachW)) &&
            (IonCntW'(j) < count_q) && (IonIdxW'(j) != ion_q[0]);
      end
    end
  end

  // Qualify against the reach of each ion's species
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ion_q[2] <= ion_q[1];
      for (int j = 0; j < MaxIons; j++) begin
        logic [ReachDistW-1:0] box_dist2;
        box_dist2 = ReachDistW'(box_dx_q[j]) * ReachDistW'(box_dx_q[j]) +
            ReachDistW'(box_dy_q[j]) * ReachDistW'(box_dy_q[j]);
        qualified_q[j] <= near_q[j] && (box_dist2 <= ReachDistW'(limit_q[species[j]]));
      end
    end
  end

  // Count the qualified ions and hand over the mask
  always_comb begin
    count_now = '0;
    for (int j = 0; j < MaxIons; j++) begin
      count_now = count_now + IonCntW'(qualified_q[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid <= 1'b0;
    end else begin
      mask_valid <= valid_q[2];
    end
  end

  // At most 63 other ions qualify, so the count fits its six bits
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mask_ion   <= ion_q[2];
      mask       <= qualified_q;
      mask_count <= NbrCntW'(count_now);
    end
  end

endmodule
