// State level update

module pxt_state_level
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 level_in_valid,
    input  pxt_state_level_in_t  level_in,
    output logic                 level_out_valid,
    output pxt_state_level_out_t level_out
);

  localparam int unsigned DiffW = StateCountW + 1;
  localparam int unsigned ProductW = DiffW + StateWeightW + 1;
  localparam int unsigned CompareW = StateCountW + 3;
  localparam int unsigned LevelW = SumW;
  localparam logic signed [LevelW-1:0] CountMax = LevelW'((1 << (StateCountW - 1)) - 1);
  localparam logic signed [LevelW-1:0] CountMin = -LevelW'(1 << (StateCountW - 1));

  function automatic logic signed [StateCountW-1:0] sat_count(logic signed [LevelW-1:0] value);
    if (value > CountMax) begin
      return CountMax[StateCountW-1:0];
    end else if (value < CountMin) begin
      return CountMin[StateCountW-1:0];
    end
    return value[StateCountW-1:0];
  endfunction

  logic        [LevelLatency-1:0] valid_q;

  // Stage 1: differences
  logic signed [ StateCountW-1:0] count_s1;
  logic signed [ StateCountW-1:0] dark_s1;
  logic signed [ StateCountW-1:0] bright_s1;
  logic        [StateWeightW-1:0] weight_s1;
  logic        [  StateRateW-1:0] rate_s1;
  logic        [  StateBandW-1:0] low_s1;
  logic        [  StateBandW-1:0] high_s1;
  logic                           hold_s1;
  logic signed [       DiffW-1:0] span_s1;
  logic signed [       DiffW-1:0] rise_s1;
  logic signed [       DiffW-1:0] fall_s1;

  // Stage 2: threshold product
  logic signed [ StateCountW-1:0] count_s2;
  logic signed [ StateCountW-1:0] dark_s2;
  logic signed [ StateCountW-1:0] bright_s2;
  logic        [  StateRateW-1:0] rate_s2;
  logic        [  StateBandW-1:0] low_s2;
  logic        [  StateBandW-1:0] high_s2;
  logic                           hold_s2;
  logic signed [       DiffW-1:0] rise_s2;
  logic signed [       DiffW-1:0] fall_s2;
  logic signed [    ProductW-1:0] product_s2;

  // Stage 3: compare
  logic signed [ StateCountW-1:0] dark_s3;
  logic signed [ StateCountW-1:0] bright_s3;
  logic        [  StateRateW-1:0] rate_s3;
  logic        [  StateBandW-1:0] low_s3;
  logic        [  StateBandW-1:0] high_s3;
  logic                           hold_s3;
  logic signed [       DiffW-1:0] rise_s3;
  logic signed [       DiffW-1:0] fall_s3;
  logic                           class_s3;

  // Stage 4: move the level of the class
  logic signed [      LevelW-1:0] moved_s4;
  logic signed [      LevelW-1:0] other_s4;
  logic        [  StateBandW-1:0] low_s4;
  logic        [  StateBandW-1:0] high_s4;
  logic                           hold_s4;
  logic                           class_s4;

  // Stage 5: band targets for the other level
  logic signed [      LevelW-1:0] moved_s5;
  logic signed [      LevelW-1:0] other_s5;
  logic signed [      LevelW-1:0] target_high_s5;
  logic signed [      LevelW-1:0] target_low_s5;
  logic                           hold_s5;
  logic                           class_s5;

  // Stage 6: clamp
  logic signed [      LevelW-1:0] moved_s6;
  logic signed [      LevelW-1:0] other_s6;
  logic                           class_s6;

  // Valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LevelLatency-2:0], level_in_valid};
    end
  end

  assign level_out_valid = valid_q[LevelLatency-1];

  // Take the input and form the differences
  always_ff @(posedge clk) begin
    if (level_in_valid) begin
      count_s1  <= level_in.count;
      dark_s1   <= level_in.dark;
      bright_s1 <= level_in.bright;
      weight_s1 <= level_in.weight;
      rate_s1   <= level_in.rate;
      low_s1    <= level_in.band_low;
      high_s1   <= level_in.band_high;
      hold_s1   <= level_in.hold || (level_in.rate == '0);
      span_s1   <= DiffW'(level_in.bright) - DiffW'(level_in.dark);
      rise_s1   <= DiffW'(level_in.count) - DiffW'(level_in.bright);
      fall_s1   <= DiffW'(level_in.count) - DiffW'(level_in.dark);
    end
  end

  // Multiply the separation by the weight
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      count_s2   <= count_s1;
      dark_s2    <= dark_s1;
      bright_s2  <= bright_s1;
      rate_s2    <= rate_s1;
      low_s2     <= low_s1;
      high_s2    <= high_s1;
      hold_s2    <= hold_s1;
      rise_s2    <= rise_s1;
      fall_s2    <= fall_s1;
      product_s2 <= $signed({1'b0, weight_s1}) * span_s1;
    end
  end

  // Compare the count with the threshold
  logic signed [CompareW-1:0] margin_s2;
  assign margin_s2 = CompareW'(count_s2) - CompareW'(dark_s2) - CompareW'(product_s2 >>> 8);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      dark_s3   <= dark_s2;
      bright_s3 <= bright_s2;
      rate_s3   <= rate_s2;
      low_s3    <= low_s2;
      high_s3   <= high_s2;
      hold_s3   <= hold_s2;
      rise_s3   <= rise_s2;
      fall_s3   <= fall_s2;
      class_s3  <= !margin_s2[CompareW-1];
    end
  end

  // Move the level of the class toward the count
  logic signed [DiffW-1:0] step_s3;

  always_comb begin
    if (hold_s3) begin
      step_s3 = '0;
    end else if (class_s3) begin
      step_s3 = rise_s3 >>> rate_s3;
    end else begin
      step_s3 = fall_s3 >>> rate_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      moved_s4 <= (class_s3 ? LevelW'(bright_s3) : LevelW'(dark_s3)) + LevelW'(step_s3);
      other_s4 <= class_s3 ? LevelW'(dark_s3) : LevelW'(bright_s3);
      low_s4   <= low_s3;
      high_s4  <= high_s3;
      hold_s4  <= hold_s3;
      class_s4 <= class_s3;
    end
  end

  // Form the band ends as positions of the other level
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      moved_s5 <= moved_s4;
      other_s5 <= other_s4;
      hold_s5  <= hold_s4;
      class_s5 <= class_s4;
      if (class_s4) begin
        target_high_s5 <= moved_s4 - LevelW'($signed({1'b0, high_s4}));
        target_low_s5  <= moved_s4 - LevelW'($signed({1'b0, low_s4}));
      end else begin
        target_high_s5 <= moved_s4 + LevelW'($signed({1'b0, high_s4}));
        target_low_s5  <= moved_s4 + LevelW'($signed({1'b0, low_s4}));
      end
    end
  end

  // Clamp the separation to the band by moving the other level
  logic wide_s5;
  logic narrow_s5;

  always_comb begin
    if (class_s5) begin
      wide_s5   = other_s5 < target_high_s5;
      narrow_s5 = other_s5 > target_low_s5;
    end else begin
      wide_s5   = other_s5 > target_high_s5;
      narrow_s5 = other_s5 < target_low_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      moved_s6 <= moved_s5;
      class_s6 <= class_s5;
      if (!hold_s5 && wide_s5) begin
        other_s6 <= target_high_s5;
      end else if (!hold_s5 && narrow_s5) begin
        other_s6 <= target_low_s5;
      end else begin
        other_s6 <= other_s5;
      end
    end
  end

  // Saturate and put the levels back in place
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      level_out.bright_state <= class_s6;
      if (class_s6) begin
        level_out.bright <= sat_count(moved_s6);
        level_out.dark   <= sat_count(other_s6);
      end else begin
        level_out.dark   <= sat_count(moved_s6);
        level_out.bright <= sat_count(other_s6);
      end
    end
  end

endmodule
