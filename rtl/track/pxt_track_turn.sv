// Turn pipeline of rotating mode

module pxt_track_turn
  import pxt_pkg::*;
  import pxt_track_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           turn_in_valid,
    input  pxt_track_turn_in_t             turn_in,
    input  logic                [TagW-1:0] turn_in_tag,
    output logic                           turn_out_valid,
    output pxt_track_turn_out_t            turn_out,
    output logic                [TagW-1:0] turn_out_tag
);

  localparam int unsigned TurnLatency = 5;

  // Sine, cosine and position split into a signed upper and an unsigned
  // lower half of 10 bits each
  localparam int unsigned LowW = 10;
  localparam int unsigned PartW = 2 * (LowW + 1);
  localparam int unsigned WeightW = PartW + 2;
  localparam int unsigned SumW = TrigW + TrackPosW + 1;
  localparam int unsigned CoarseShift = TrigFrac;
  localparam int unsigned FineShift = PosFracW + TrigFrac - QFineFrac;
  localparam int unsigned CoarseSumW = RotOffsetW + CoarseShift + 1;
  localparam logic signed [CoarseSumW-1:0] CoarseHalf = CoarseSumW'(1 << (CoarseShift - 1));
  localparam logic signed [SumW-1:0] FineHalf = SumW'(1 << (FineShift - 1));

  // Check the halves and the turned widths
  if (TrigW - LowW > LowW + 1 || TrackPosW - LowW > LowW + 1) begin : g_bad_halves
    $error("pxt_track_turn: upper halves wider than %0d bits", LowW + 1);
  end
  if (QFineW < QMagW + 1 || TrackPosW + 1 > RotOffsetW ||
      TurnCoarseW < RotOffsetW + 1) begin : g_bad_turned
    $error("pxt_track_turn: a turned vector overflows the fine or coarse width");
  end

  // Parts of one product, by the halves that form them
  typedef struct packed {
    logic signed [PartW-1:0] hh;
    logic signed [PartW-1:0] hl;
    logic signed [PartW-1:0] lh;
    logic signed [PartW-1:0] ll;
  } part_t;

  // Parts of one turned axis, summed by weight 2^20, 2^10 and 1
  typedef struct packed {
    logic signed [WeightW-1:0] high;
    logic signed [WeightW-1:0] middle;
    logic signed [WeightW-1:0] low;
  } group_t;

  logic                [TurnLatency-1:0] valid_q;

  pxt_track_turn_in_t                    in_s1;
  logic                [       TagW-1:0] tag_s1;

  logic                                  back_s2;
  part_t                                 cos_x_s2;
  part_t                                 sin_y_s2;
  part_t                                 sin_x_s2;
  part_t                                 cos_y_s2;
  logic signed         [ RotOffsetW-1:0] off_x_s2;
  logic signed         [ RotOffsetW-1:0] off_y_s2;
  logic                [       TagW-1:0] tag_s2;

  group_t                                turn_x_s3;
  group_t                                turn_y_s3;
  logic signed         [ RotOffsetW-1:0] off_x_s3;
  logic signed         [ RotOffsetW-1:0] off_y_s3;
  logic                [       TagW-1:0] tag_s3;

  logic signed         [       SumW-1:0] turn_x_s4;
  logic signed         [       SumW-1:0] turn_y_s4;
  logic signed         [ RotOffsetW-1:0] off_x_s4;
  logic signed         [ RotOffsetW-1:0] off_y_s4;
  logic                [       TagW-1:0] tag_s4;

  pxt_track_turn_out_t                   out_s5;
  logic                [       TagW-1:0] tag_s5;

  // Multiply the halves
  function automatic part_t parts(logic signed [TrigW-1:0] trig, logic signed [TrackPosW-1:0] pos);
    logic signed [TrigW-LowW-1:0] trig_high;
    logic signed [LowW:0] trig_low;
    logic signed [TrackPosW-LowW-1:0] pos_high;
    logic signed [LowW:0] pos_low;
    trig_high = trig[TrigW-1:LowW];
    trig_low  = {1'b0, trig[LowW-1:0]};
    pos_high  = pos[TrackPosW-1:LowW];
    pos_low   = {1'b0, pos[LowW-1:0]};
    parts.hh  = trig_high * pos_high;
    parts.hl  = trig_high * pos_low;
    parts.lh  = trig_low * pos_high;
    parts.ll  = trig_low * pos_low;
  endfunction

  // Sum the parts of a plus or minus b by weight
  function automatic group_t group(part_t a, part_t b, logic minus);
    if (minus) begin
      group.high = WeightW'(a.hh) - WeightW'(b.hh);
      group.middle = WeightW'(a.hl) + WeightW'(a.lh) - WeightW'(b.hl) - WeightW'(b.lh);
      group.low = WeightW'(a.ll) - WeightW'(b.ll);
    end else begin
      group.high = WeightW'(a.hh) + WeightW'(b.hh);
      group.middle = WeightW'(a.hl) + WeightW'(a.lh) + WeightW'(b.hl) + WeightW'(b.lh);
      group.low = WeightW'(a.ll) + WeightW'(b.ll);
    end
  endfunction

  // Join the weights into one sum
  function automatic logic signed [SumW-1:0] join_group(group_t weights);
    return (SumW'(weights.high) <<< (2 * LowW)) + (SumW'(weights.middle) <<< LowW) +
        SumW'(weights.low);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TurnLatency-2:0], turn_in_valid};
    end
  end

  // Take the vector
  always_ff @(posedge clk) begin
    if (turn_in_valid) begin
      in_s1  <= turn_in;
      tag_s1 <= turn_in_tag;
    end
  end

  // Form the partial products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      back_s2  <= in_s1.back;
      cos_x_s2 <= parts(in_s1.cos, in_s1.x);
      sin_y_s2 <= parts(in_s1.sin, in_s1.y);
      sin_x_s2 <= parts(in_s1.sin, in_s1.x);
      cos_y_s2 <= parts(in_s1.cos, in_s1.y);
      off_x_s2 <= in_s1.off_x;
      off_y_s2 <= in_s1.off_y;
      tag_s2   <= tag_s1;
    end
  end

  // Sum the parts by weight, with the sine negated for a turn back
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      turn_x_s3 <= group(cos_x_s2, sin_y_s2, !back_s2);
      turn_y_s3 <= group(cos_y_s2, sin_x_s2, back_s2);
      off_x_s3  <= off_x_s2;
      off_y_s3  <= off_y_s2;
      tag_s3    <= tag_s2;
    end
  end

  // Join the weights
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      turn_x_s4 <= join_group(turn_x_s3);
      turn_y_s4 <= join_group(turn_y_s3);
      off_x_s4  <= off_x_s3;
      off_y_s4  <= off_y_s3;
      tag_s4    <= tag_s3;
    end
  end

  // Round to Q.8 with the lab offset, and to Q.16
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      out_s5.coarse_x <= TurnCoarseW'((CoarseSumW'(turn_x_s4) + CoarseHalf +
                                       (CoarseSumW'(off_x_s4) <<< CoarseShift)) >>> CoarseShift);
      out_s5.coarse_y <= TurnCoarseW'((CoarseSumW'(turn_y_s4) + CoarseHalf +
                                       (CoarseSumW'(off_y_s4) <<< CoarseShift)) >>> CoarseShift);
      out_s5.fine_x <= QFineW'((turn_x_s4 + FineHalf) >>> FineShift);
      out_s5.fine_y <= QFineW'((turn_y_s4 + FineHalf) >>> FineShift);
      tag_s5 <= tag_s4;
    end
  end

  assign turn_out_valid = valid_q[TurnLatency-1];
  assign turn_out       = out_s5;
  assign turn_out_tag   = tag_s5;

endmodule
