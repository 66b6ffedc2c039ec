// Window origin shift of the track positions

module pxt_track_shift
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         shift_start,
    input  logic           [IonCntW-1:0] shift_sites,
    input  logic signed    [  OriginW:0] shift_dx,
    input  logic signed    [  OriginW:0] shift_dy,
    input  pxt_track_pos_t [MaxIons-1:0] shift_track_pos,
    output logic                         shift_write,
    output logic           [IonIdxW-1:0] shift_write_idx,
    output pxt_track_pos_t               shift_write_pos,
    output logic                         shift_done
);

  localparam int unsigned MoveW = OriginW + 1 + PosFracW;
  localparam int unsigned SumW = MoveW + 1;

  logic                         active_q;
  logic           [IonCntW-1:0] next_q;
  logic           [IonCntW-1:0] sites_q;
  logic signed    [  MoveW-1:0] move_x_q;
  logic signed    [  MoveW-1:0] move_y_q;
  logic                         issue;

  logic                         valid_s1;
  logic                         last_s1;
  logic           [IonIdxW-1:0] idx_s1;
  pxt_track_pos_t               pos_s1;
  logic                         valid_s2;
  logic                         last_s2;
  logic           [IonIdxW-1:0] idx_s2;
  pxt_track_pos_t               pos_s2;
  logic                         done_q;

  // Clamp an exact sum to the track position range
  function automatic logic signed [TrackPosW-1:0] sat_move(logic signed [SumW-1:0] value);
    if (value > SumW'(signed'({1'b0, {(TrackPosW - 1) {1'b1}}}))) begin
      return {1'b0, {(TrackPosW - 1) {1'b1}}};
    end
    if (value < SumW'(signed'({1'b1, {(TrackPosW - 1) {1'b0}}}))) begin
      return {1'b1, {(TrackPosW - 1) {1'b0}}};
    end
    return value[TrackPosW-1:0];
  endfunction

  assign issue = active_q && (next_q != sites_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      next_q   <= '0;
      sites_q  <= '0;
      move_x_q <= '0;
      move_y_q <= '0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      done_q   <= 1'b0;
      if (shift_start) begin
        active_q <= 1'b1;
        next_q   <= '0;
        sites_q  <= shift_sites;
        move_x_q <= {shift_dx, PosFracW'(0)};
        move_y_q <= {shift_dy, PosFracW'(0)};
      end else if (issue) begin
        next_q <= next_q + 1'b1;
      end
      if (active_q && sites_q == '0) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
      if (valid_s2 && last_s2) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  // Fetch the position
  always_ff @(posedge clk) begin
    if (issue) begin
      idx_s1  <= IonIdxW'(next_q);
      last_s1 <= (next_q + 1'b1 == sites_q);
      pos_s1  <= shift_track_pos[IonIdxW'(next_q)];
    end
  end

  // Move it against the origin change
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      idx_s2   <= idx_s1;
      last_s2  <= last_s1;
      pos_s2.x <= sat_move(SumW'(pos_s1.x) - SumW'(move_x_q));
      pos_s2.y <= sat_move(SumW'(pos_s1.y) - SumW'(move_y_q));
    end
  end

  assign shift_write     = valid_s2;
  assign shift_write_idx = idx_s2;
  assign shift_write_pos = pos_s2;
  assign shift_done      = done_q;

endmodule
