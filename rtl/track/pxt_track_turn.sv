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

  localparam int unsigned TurnLatency = 4;
  localparam int unsigned ProductW = TrigW + TrackPosW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned CoarseShift = 18;
  localparam int unsigned FineShift = 10;
  localparam int unsigned CoarseSumW = RotOffsetW + CoarseShift + 1;
  localparam logic signed [CoarseSumW-1:0] CoarseHalf = CoarseSumW'(1 << (CoarseShift - 1));
  localparam logic signed [SumW-1:0] FineHalf = SumW'(1 << (FineShift - 1));

  logic                [TurnLatency-1:0] valid_q;

  pxt_track_turn_in_t                    in_s1;
  logic                [       TagW-1:0] tag_s1;

  logic                                  back_s2;
  logic signed         [   ProductW-1:0] cos_x_s2;
  logic signed         [   ProductW-1:0] sin_y_s2;
  logic signed         [   ProductW-1:0] sin_x_s2;
  logic signed         [   ProductW-1:0] cos_y_s2;
  logic signed         [ RotOffsetW-1:0] off_x_s2;
  logic signed         [ RotOffsetW-1:0] off_y_s2;
  logic                [       TagW-1:0] tag_s2;

  logic signed         [       SumW-1:0] turn_x_s3;
  logic signed         [       SumW-1:0] turn_y_s3;
  logic signed         [ RotOffsetW-1:0] off_x_s3;
  logic signed         [ RotOffsetW-1:0] off_y_s3;
  logic                [       TagW-1:0] tag_s3;

  pxt_track_turn_out_t                   out_s4;
  logic                [       TagW-1:0] tag_s4;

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

  // Form the four products
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      back_s2  <= in_s1.back;
      cos_x_s2 <= in_s1.cos * in_s1.x;
      sin_y_s2 <= in_s1.sin * in_s1.y;
      sin_x_s2 <= in_s1.sin * in_s1.x;
      cos_y_s2 <= in_s1.cos * in_s1.y;
      off_x_s2 <= in_s1.off_x;
      off_y_s2 <= in_s1.off_y;
      tag_s2   <= tag_s1;
    end
  end

  // Add them, with the sine negated for a turn back
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      if (back_s2) begin
        turn_x_s3 <= SumW'(cos_x_s2) + SumW'(sin_y_s2);
        turn_y_s3 <= SumW'(cos_y_s2) - SumW'(sin_x_s2);
      end else begin
        turn_x_s3 <= SumW'(cos_x_s2) - SumW'(sin_y_s2);
        turn_y_s3 <= SumW'(cos_y_s2) + SumW'(sin_x_s2);
      end
      off_x_s3 <= off_x_s2;
      off_y_s3 <= off_y_s2;
      tag_s3   <= tag_s2;
    end
  end

  // Round to Q.8 with the lab offset, and to Q.16
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      out_s4.coarse_x <= TurnCoarseW'((CoarseSumW'(turn_x_s3) + CoarseHalf +
                                       (CoarseSumW'(off_x_s3) <<< CoarseShift)) >>> CoarseShift);
      out_s4.coarse_y <= TurnCoarseW'((CoarseSumW'(turn_y_s3) + CoarseHalf +
                                       (CoarseSumW'(off_y_s3) <<< CoarseShift)) >>> CoarseShift);
      out_s4.fine_x <= QFineW'((turn_x_s3 + FineHalf) >>> FineShift);
      out_s4.fine_y <= QFineW'((turn_y_s3 + FineHalf) >>> FineShift);
      tag_s4 <= tag_s3;
    end
  end

  assign turn_out_valid = valid_q[TurnLatency-1];
  assign turn_out       = out_s4;
  assign turn_out_tag   = tag_s4;

endmodule
