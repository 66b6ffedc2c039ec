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

  // A position splits into a signed upper and an unsigned lower half
  localparam int unsigned LowW = 10;
  localparam int unsigned PartW = TrigW + LowW + 1;
  localparam int unsigned HalfSumW = PartW + 1;
  localparam int unsigned SumW = TrigW + TrackPosW + 1;
  localparam int unsigned CoarseShift = 18;
  localparam int unsigned FineShift = 10;
  localparam int unsigned CoarseSumW = RotOffsetW + CoarseShift + 1;
  localparam logic signed [CoarseSumW-1:0] CoarseHalf = CoarseSumW'(1 << (CoarseShift - 1));
  localparam logic signed [SumW-1:0] FineHalf = SumW'(1 << (FineShift - 1));

  // Products of sine and cosine with both halves of one axis
  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } part_t;

  // Sums of the halves of one turned axis
  typedef struct packed {
    logic signed [HalfSumW-1:0] high;
    logic signed [HalfSumW-1:0] low;
  } half_sum_t;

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

  half_sum_t                             turn_x_s3;
  half_sum_t                             turn_y_s3;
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

  function automatic part_t parts(logic signed [TrigW-1:0] trig, logic signed [TrackPosW-1:0] pos);
    parts.high = trig * signed'(pos[TrackPosW-1:LowW]);
    parts.low  = trig * signed'({1'b0, pos[LowW-1:0]});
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

  // Add them half by half, with the sine negated for a turn back
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      if (back_s2) begin
        turn_x_s3.high <= HalfSumW'(cos_x_s2.high) + HalfSumW'(sin_y_s2.high);
        turn_x_s3.low  <= HalfSumW'(cos_x_s2.low) + HalfSumW'(sin_y_s2.low);
        turn_y_s3.high <= HalfSumW'(cos_y_s2.high) - HalfSumW'(sin_x_s2.high);
        turn_y_s3.low  <= HalfSumW'(cos_y_s2.low) - HalfSumW'(sin_x_s2.low);
      end else begin
        turn_x_s3.high <= HalfSumW'(cos_x_s2.high) - HalfSumW'(sin_y_s2.high);
        turn_x_s3.low  <= HalfSumW'(cos_x_s2.low) - HalfSumW'(sin_y_s2.low);
        turn_y_s3.high <= HalfSumW'(cos_y_s2.high) + HalfSumW'(sin_x_s2.high);
        turn_y_s3.low  <= HalfSumW'(cos_y_s2.low) + HalfSumW'(sin_x_s2.low);
      end
      off_x_s3 <= off_x_s2;
      off_y_s3 <= off_y_s2;
      tag_s3   <= tag_s2;
    end
  end

  // Join the halves
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      turn_x_s4 <= (SumW'(turn_x_s3.high) <<< LowW) + SumW'(turn_x_s3.low);
      turn_y_s4 <= (SumW'(turn_y_s3.high) <<< LowW) + SumW'(turn_y_s3.low);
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
