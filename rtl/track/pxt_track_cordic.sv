// Iterative CORDIC of rotating mode

module pxt_track_cordic
  import pxt_pkg::*;
  import pxt_track_pkg::*;
  import pxt_track_rot_table_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cordic_start,
    input  logic                      cordic_vector,
    input  logic        [ AngleW-1:0] cordic_angle,
    input  logic signed [RotSumW-1:0] cordic_x,
    input  logic signed [RotSumW-1:0] cordic_y,
    output logic                      cordic_busy,
    output logic                      cordic_done,
    output logic signed [  TrigW-1:0] cordic_sin,
    output logic signed [  TrigW-1:0] cordic_cos,
    output logic signed [ AngleW-1:0] cordic_delta,
    output logic        [RotMagW-1:0] cordic_mag
);

  // Normalized vectors lie in [-2^30, 2^30). In a vector run x stays in
  // [0, 2^32) and is read unsigned, in a sine and cosine run it is signed.
  localparam int unsigned NormBits = 30;
  localparam int unsigned NormW = NormBits + 1;
  localparam int unsigned IterW = 32;
  localparam int unsigned ZW = CordicAngleW;
  localparam int unsigned IterIdxW = 5;
  localparam int unsigned LengthW = 6;
  localparam int unsigned ShiftW = 7;
  // Gain product: x below 2^32 and the gain, each in two halves
  localparam int unsigned HalfW = 16;
  localparam int unsigned PartW = 2 * HalfW;
  localparam int unsigned MiddleW = PartW + 2;
  localparam int unsigned ScaledW = PartW + 1;
  localparam logic [HalfW-1:0] GainHigh = CordicGainQ32[2*HalfW-1:HalfW];
  localparam logic [HalfW-1:0] GainLow = CordicGainQ32[HalfW-1:0];
  localparam logic [MiddleW-1:0] MiddleHalf = MiddleW'(1 << (HalfW - 1));
  localparam int unsigned RoundShift = 10;
  localparam int unsigned AngleShift = ZW - 1 - AngleW;
  localparam logic [IterIdxW-1:0] LastIter = IterIdxW'(CordicIters - 1);
  localparam logic signed [IterW-1:0] TrigHalf = IterW'(1 << (RoundShift - 1));
  localparam logic signed [ZW-1:0] AngleHalf = ZW'(1 << (AngleShift - 1));
  localparam logic signed [ZW-1:0] HalfTurn = ZW'(1 << (ZW - 2));
  localparam logic signed [TrigW-1:0] TrigOne = TrigW'(1 << TrigFrac);

  typedef enum logic [3:0] {
    StIdle,
    StAbs,
    StLength,
    StShift,
    StLoad,
    StStep,
    StAdd,
    StRound,
    StSum,
    StScale,
    StPlace
  } state_e;

  state_e                        state_q;
  logic                          done_q;
  logic        [   IterIdxW-1:0] iter_q;
  logic        [CordicIters-1:0] shift_sel_q;

  logic                          vector_q;
  logic        [     AngleW-1:0] angle_q;
  logic signed [    RotSumW-1:0] in_x_q;
  logic signed [    RotSumW-1:0] in_y_q;
  logic        [    RotSumW-1:0] abs_x_q;
  logic        [    RotSumW-1:0] abs_y_q;
  logic signed [     ShiftW-1:0] shift_q;
  logic                          zero_q;
  logic signed [      NormW-1:0] norm_x_q;
  logic signed [      NormW-1:0] norm_y_q;
  logic                          fold_q;
  logic                          rest_zero_q;

  logic signed [      IterW-1:0] x_q;
  logic signed [      IterW-1:0] y_q;
  logic signed [         ZW-1:0] z_q;
  logic signed [      IterW-1:0] x_add_q;
  logic signed [      IterW-1:0] y_add_q;
  logic signed [         ZW-1:0] z_add_q;

  logic signed [      TrigW-1:0] sin_round_q;
  logic signed [      TrigW-1:0] cos_round_q;
  logic signed [      TrigW-1:0] sin_q;
  logic signed [      TrigW-1:0] cos_q;
  logic signed [     AngleW-1:0] delta_q;
  logic        [      PartW-1:0] part_hh_q;
  logic        [      PartW-1:0] part_hl_q;
  logic        [      PartW-1:0] part_lh_q;
  logic        [      PartW-1:0] part_ll_q;
  logic        [      PartW-1:0] part_top_q;
  logic        [    MiddleW-1:0] middle_q;
  logic        [    ScaledW-1:0] scaled_q;

  logic signed [      TrigW-1:0] sin_out_q;
  logic signed [      TrigW-1:0] cos_out_q;
  logic signed [     AngleW-1:0] delta_out_q;
  logic        [    RotMagW-1:0] mag_out_q;

  logic        [    LengthW-1:0] length;
  logic                          fold;
  logic        [     AngleW-1:0] rest;
  logic signed [      IterW-1:0] x_step;
  logic signed [      IterW-1:0] y_step;
  logic signed [         ZW-1:0] z_step;
  logic                          turn_down;
  logic signed [        IterW:0] x_wide;
  logic        [      HalfW-1:0] gain_x_high;
  logic        [      HalfW-1:0] gain_x_low;
  logic        [    RotMagW-1:0] mag;

  // Count the bits of a magnitude
  function automatic logic [LengthW-1:0] bit_length(logic [RotSumW-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < RotSumW; b++) begin
      if (value[b]) begin
        bit_length = LengthW'(b + 1);
      end
    end
  endfunction

  // Sequence the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      iter_q      <= '0;
      shift_sel_q <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        StIdle:   if (cordic_start) state_q <= StAbs;
        StAbs:    state_q <= StLength;
        StLength: state_q <= StShift;
        StShift:  state_q <= StLoad;
        StLoad: begin
          state_q     <= StStep;
          iter_q      <= '0;
          shift_sel_q <= CordicIters'(1);
        end
        StStep:   state_q <= StAdd;
        StAdd: begin
          iter_q      <= iter_q + 1'b1;
          shift_sel_q <= shift_sel_q << 1;
          state_q     <= (iter_q == LastIter) ? StRound : StStep;
        end
        StRound:  state_q <= StSum;
        StSum:    state_q <= StScale;
        StScale:  state_q <= StPlace;
        StPlace: begin
          state_q <= StIdle;
          done_q  <= 1'b1;
        end
        default:  state_q <= StIdle;
      endcase
    end
  end

  // Take the operands
  always_ff @(posedge clk) begin
    if (state_q == StIdle && cordic_start) begin
      vector_q <= cordic_vector;
      angle_q  <= cordic_angle;
      in_x_q   <= cordic_x;
      in_y_q   <= cordic_y;
    end
  end

  // Normalize the vector: magnitudes, bit length, shift
  assign length = bit_length(abs_x_q | abs_y_q);

  always_ff @(posedge clk) begin
    if (state_q == StAbs) begin
      abs_x_q <= in_x_q[RotSumW-1] ? RotSumW'(-in_x_q) : RotSumW'(in_x_q);
      abs_y_q <= in_y_q[RotSumW-1] ? RotSumW'(-in_y_q) : RotSumW'(in_y_q);
    end
    if (state_q == StLength) begin
      shift_q <= signed'(ShiftW'(length)) - signed'(ShiftW'(NormBits));
      zero_q  <= (length == '0);
    end
    if (state_q == StShift) begin
      if (shift_q[ShiftW-1]) begin
        norm_x_q <= NormW'(in_x_q <<< (-shift_q));
        norm_y_q <= NormW'(in_y_q <<< (-shift_q));
      end else begin
        norm_x_q <= NormW'(in_x_q >>> shift_q);
        norm_y_q <= NormW'(in_y_q >>> shift_q);
      end
    end
  end

  // Fold the angle into a half turn about zero
  assign fold = angle_q[AngleW-1] ^ angle_q[AngleW-2];
  assign rest = {angle_q[AngleW-1] ^ fold, angle_q[AngleW-2:0]};

  // Rotate towards z = 0 (sine and cosine) or y = 0 (vector)
  assign turn_down = vector_q ? !y_q[IterW-1] : z_q[ZW-1];
  assign z_step = ZW'(cordic_atan(iter_q));

  // Shift by a one-hot select, which keeps the decoding of the iteration
  // count and its fan-out off the path through the adders
  assign x_wide = {!vector_q && x_q[IterW-1], x_q};

  always_comb begin
    x_step = '0;
    y_step = '0;
    for (int unsigned i = 0; i < CordicIters; i++) begin
      if (shift_sel_q[i]) begin
        x_step = x_step | (y_q >>> i);
        y_step = y_step | IterW'(x_wide >>> i);
      end
    end
  end

  // Take the direction and the signed steps of an iteration. An iteration
  // takes two cycles so that the add into x, y and z has a cycle of its own.
  always_ff @(posedge clk) begin
    if (state_q == StStep) begin
      x_add_q <= turn_down ? x_step : -x_step;
      y_add_q <= turn_down ? -y_step : y_step;
      z_add_q <= turn_down ? z_step : -z_step;
    end
  end

  // Load the start values, then iterate
  always_ff @(posedge clk) begin
    if (state_q == StLoad) begin
      fold_q      <= fold;
      rest_zero_q <= (rest == '0);
      if (vector_q) begin
        if (norm_x_q[NormW-1]) begin
          x_q <= -IterW'(norm_x_q);
          y_q <= -IterW'(norm_y_q);
          z_q <= HalfTurn;
        end else begin
          x_q <= IterW'(norm_x_q);
          y_q <= IterW'(norm_y_q);
          z_q <= '0;
        end
      end else begin
        x_q <= IterW'(CordicGainQ28);
        y_q <= '0;
        z_q <= ZW'(signed'(rest)) <<< AngleShift;
      end
    end else if (state_q == StAdd) begin
      x_q <= x_q + x_add_q;
      y_q <= y_q + y_add_q;
      z_q <= z_q + z_add_q;
    end
  end

  // Round the results and start the gain product
  assign gain_x_high = x_q[PartW-1:HalfW];
  assign gain_x_low  = x_q[HalfW-1:0];

  always_ff @(posedge clk) begin
    if (state_q == StRound) begin
      cos_round_q <= TrigW'((x_q + TrigHalf) >>> RoundShift);
      sin_round_q <= TrigW'((y_q + TrigHalf) >>> RoundShift);
      delta_q     <= AngleW'((z_q + AngleHalf) >>> AngleShift);
      part_hh_q   <= gain_x_high * GainHigh;
      part_hl_q   <= gain_x_high * GainLow;
      part_lh_q   <= gain_x_low * GainHigh;
      part_ll_q   <= gain_x_low * GainLow;
    end
    if (state_q == StSum) begin
      if (rest_zero_q) begin
        sin_q <= '0;
        cos_q <= fold_q ? -TrigOne : TrigOne;
      end else begin
        sin_q <= fold_q ? -sin_round_q : sin_round_q;
        cos_q <= fold_q ? -cos_round_q : cos_round_q;
      end
      middle_q   <= MiddleW'(part_hl_q) + MiddleW'(part_lh_q) + MiddleW'(part_ll_q >> HalfW) +
          MiddleHalf;
      part_top_q <= part_hh_q;
    end
    if (state_q == StScale) begin
      scaled_q <= ScaledW'(part_top_q) + ScaledW'(middle_q >> HalfW);
    end
  end

  // Scale the magnitude back
  assign mag = shift_q[ShiftW-1] ? RotMagW'(scaled_q >> (-shift_q)) : RotMagW'(scaled_q) << shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sin_out_q   <= '0;
      cos_out_q   <= '0;
      delta_out_q <= '0;
      mag_out_q   <= '0;
    end else if (state_q == StPlace) begin
      if (vector_q) begin
        delta_out_q <= zero_q ? '0 : delta_q;
        mag_out_q   <= zero_q ? '0 : mag;
      end else begin
        sin_out_q <= sin_q;
        cos_out_q <= cos_q;
      end
    end
  end

  assign cordic_busy  = (state_q != StIdle);
  assign cordic_done  = done_q;
  assign cordic_sin   = sin_out_q;
  assign cordic_cos   = cos_out_q;
  assign cordic_delta = delta_out_q;
  assign cordic_mag   = mag_out_q;

endmodule
