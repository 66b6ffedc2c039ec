// Rotating-mode turn passes

module pxt_track_rot_pass
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pass_start,
    input  pxt_track_pass_e                   pass_kind,
    input  logic             [   IonCntW-1:0] pass_count,
    input  logic                              pass_beat_valid,
    // A beat's last mark does not concern the sums
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_match_t                        pass_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed      [     TrigW-1:0] pass_sin,
    input  logic signed      [     TrigW-1:0] pass_cos,
    input  logic signed      [     TrigW-1:0] pass_next_sin,
    input  logic signed      [     TrigW-1:0] pass_next_cos,
    input  logic signed      [RotOffsetW-1:0] pass_off_x,
    input  logic signed      [RotOffsetW-1:0] pass_off_y,
    input  pxt_track_pos_t   [   MaxIons-1:0] pass_track_pos,
    // Only the velocities of a track are turned
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_track_state_t [   MaxIons-1:0] pass_track_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pxt_track_ion_t   [   MaxIons-1:0] pass_ion,
    output logic                              pass_idle,
    output logic                              pass_issuing,
    output logic                              pass_lab_write,
    output logic             [   IonIdxW-1:0] pass_lab_idx,
    output pxt_track_pos_t                    pass_lab_pos,
    output pxt_track_pos_t   [   MaxIons-1:0] pass_turned,
    output logic                              sums_valid,
    output logic signed      [    QFineW-1:0] sums_qx,
    output logic signed      [    QFineW-1:0] sums_qy,
    output logic signed      [ TrackPosW-1:0] sums_mx,
    output logic signed      [ TrackPosW-1:0] sums_my
);

  localparam int unsigned KindW = $bits(pxt_track_pass_e);
  localparam int unsigned TagW = KindW + IonIdxW + 2 * TrackPosW;
  localparam int unsigned FlightW = 4;
  localparam int unsigned MeasW = RotOffsetW + 1;

  typedef struct packed {
    logic               valid;
    pxt_track_pass_e    kind;
    logic [IonIdxW-1:0] site;
    logic [IonIdxW-1:0] ion;
  } pxt_track_pass_item_t;

  typedef struct packed {
    pxt_track_pass_e             kind;
    logic [IonIdxW-1:0]          idx;
    logic signed [TrackPosW-1:0] mx;
    logic signed [TrackPosW-1:0] my;
  } pxt_track_pass_tag_t;

  logic                                 issuing_q;
  pxt_track_pass_e                      kind_q;
  logic                 [  IonCntW-1:0] count_q;
  logic                 [  IonCntW-1:0] next_q;

  pxt_track_pass_item_t                 item;
  pxt_track_pass_item_t                 item_a_q;
  // The ion index is fetched from the first stage only
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_track_pass_item_t                 item_b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_track_pos_t                       pos_b_q;
  logic signed          [     VelW-1:0] vel_x_b_q;
  logic signed          [     VelW-1:0] vel_y_b_q;
  logic                 [     PosW-1:0] ion_x_b_q;
  logic                 [     PosW-1:0] ion_y_b_q;

  logic signed          [TrackPosW-1:0] meas_x;
  logic signed          [TrackPosW-1:0] meas_y;
  pxt_track_turn_in_t                   turn_in;
  pxt_track_pass_tag_t                  tag_in;
  logic                                 turn_in_valid_q;
  pxt_track_turn_in_t                   turn_in_q;
  pxt_track_pass_tag_t                  tag_in_q;
  logic                                 turn_out_valid;
  pxt_track_turn_out_t                  turn_out;
  logic                 [     TagW-1:0] turn_out_bits;
  pxt_track_pass_tag_t                  tag_out;
  logic                 [  FlightW-1:0] flight_q;

  logic                                 lab_write_q;
  logic                 [  IonIdxW-1:0] lab_idx_q;
  pxt_track_pos_t                       lab_pos_q;
  pxt_track_pos_t       [  MaxIons-1:0] turned_q;

  // Clamp an exact sum to the track position range
  function automatic logic signed [TrackPosW-1:0] sat_wide(logic signed [MeasW-1:0] value);
    if (value > MeasW'(signed'({1'b0, {(TrackPosW - 1) {1'b1}}}))) begin
      return {1'b0, {(TrackPosW - 1) {1'b1}}};
    end
    if (value < MeasW'(signed'({1'b1, {(TrackPosW - 1) {1'b0}}}))) begin
      return {1'b1, {(TrackPosW - 1) {1'b0}}};
    end
    return value[TrackPosW-1:0];
  endfunction

  function automatic logic signed [TrackPosW-1:0] sat_coarse(logic signed [TurnCoarseW-1:0] value);
    return sat_wide(MeasW'(value));
  endfunction

  // Count a sequential pass out, one vector a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      kind_q    <= PassPredict;
      count_q   <= '0;
      next_q    <= '0;
    end else if (pass_start) begin
      issuing_q <= (pass_count != '0);
      kind_q    <= pass_kind;
      count_q   <= pass_count;
      next_q    <= '0;
    end else if (issuing_q) begin
      next_q <= next_q + 1'b1;
      if (next_q + 1'b1 == count_q) begin
        issuing_q <= 1'b0;
      end
    end
  end

  // A matched beat of the sums takes the place of a sequential item
  always_comb begin
    item = '0;
    if (pass_beat_valid && pass_beat.matched) begin
      item.valid = 1'b1;
      item.kind  = PassSum;
      item.site  = pass_beat.site;
      item.ion   = pass_beat.ion;
    end else if (issuing_q) begin
      item.valid = 1'b1;
      item.kind  = kind_q;
      item.site  = IonIdxW'(next_q);
      item.ion   = IonIdxW'(next_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_a_q        <= '0;
      item_b_q        <= '0;
      turn_in_valid_q <= 1'b0;
    end else begin
      item_a_q        <= item;
      item_b_q        <= item_a_q;
      turn_in_valid_q <= item_b_q.valid;
    end
  end

  // Fetch the track and the ion
  always_ff @(posedge clk) begin
    if (item_a_q.valid) begin
      pos_b_q   <= pass_track_pos[item_a_q.site];
      vel_x_b_q <= pass_track_state[item_a_q.site].vel_x;
      vel_y_b_q <= pass_track_state[item_a_q.site].vel_y;
      ion_x_b_q <= pass_ion[item_a_q.ion].x;
      ion_y_b_q <= pass_ion[item_a_q.ion].y;
    end
  end

  // Ion relative to the centre
  assign meas_x = sat_wide(MeasW'(signed'({1'b0, ion_x_b_q})) - MeasW'(pass_off_x));
  assign meas_y = sat_wide(MeasW'(signed'({1'b0, ion_y_b_q})) - MeasW'(pass_off_y));

  // Pick the vector, angle and offset of the item
  always_comb begin
    turn_in       = '0;
    turn_in.sin   = pass_sin;
    turn_in.cos   = pass_cos;
    turn_in.off_x = pass_off_x;
    turn_in.off_y = pass_off_y;
    turn_in.x     = predict(pos_b_q.x, vel_x_b_q);
    turn_in.y     = predict(pos_b_q.y, vel_y_b_q);
    tag_in        = '0;
    tag_in.kind   = item_b_q.kind;
    tag_in.idx    = item_b_q.site;
    case (item_b_q.kind)
      PassSum: begin
        tag_in.mx = meas_x;
        tag_in.my = meas_y;
      end
      PassBack: begin
        turn_in.back  = 1'b1;
        turn_in.off_x = '0;
        turn_in.off_y = '0;
        turn_in.x     = meas_x;
        turn_in.y     = meas_y;
      end
      PassLab: begin
        turn_in.x = pos_b_q.x;
        turn_in.y = pos_b_q.y;
      end
      PassNext: begin
        turn_in.sin = pass_next_sin;
        turn_in.cos = pass_next_cos;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (item_b_q.valid) begin
      turn_in_q <= turn_in;
      tag_in_q  <= tag_in;
    end
  end

  pxt_track_turn #(
      .TagW(TagW)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .turn_in_valid (turn_in_valid_q),
      .turn_in       (turn_in_q),
      .turn_in_tag   (tag_in_q),
      .turn_out_valid(turn_out_valid),
      .turn_out      (turn_out),
      .turn_out_tag  (turn_out_bits)
  );

  assign tag_out = turn_out_bits;

  // Write the turned vector to its array. Lab vectors go to the bank that
  // the frame does not read, which the track table holds.
  always_ff @(posedge clk) begin
    if (turn_out_valid) begin
      case (tag_out.kind)
        PassPredict, PassLab: begin
          lab_idx_q   <= tag_out.idx;
          lab_pos_q.x <= sat_coarse(turn_out.coarse_x);
          lab_pos_q.y <= sat_coarse(turn_out.coarse_y);
        end
        PassBack, PassNext: begin
          turned_q[tag_out.idx].x <= sat_coarse(turn_out.coarse_x);
          turned_q[tag_out.idx].y <= sat_coarse(turn_out.coarse_y);
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lab_write_q <= 1'b0;
    end else begin
      lab_write_q <= turn_out_valid && (tag_out.kind inside {PassPredict, PassLab});
    end
  end

  assign sums_valid = turn_out_valid && (tag_out.kind == PassSum);
  assign sums_qx    = turn_out.fine_x;
  assign sums_qy    = turn_out.fine_y;
  assign sums_mx    = tag_out.mx;
  assign sums_my    = tag_out.my;

  // Vectors under way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(turn_in_valid_q) - FlightW'(turn_out_valid);
    end
  end

  assign pass_idle = !issuing_q && !item.valid && !item_a_q.valid && !item_b_q.valid &&
      !turn_in_valid_q && (flight_q == '0) &&
      !lab_write_q;

  assign pass_issuing = issuing_q;
  assign pass_lab_write = lab_write_q;
  assign pass_lab_idx = lab_idx_q;
  assign pass_lab_pos = lab_pos_q;
  assign pass_turned = turned_q;

endmodule
