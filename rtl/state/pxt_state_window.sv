// State level window

module pxt_state_window
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       regs_state_level_req,
    input  logic              [           IonIdxW+1:0] regs_state_level_addr,
    output logic                                       state_regs_level_ack,
    output logic              [          ApbDataW-1:0] state_regs_level_data,
    input  logic                                       port_busy,
    input  logic                                       level_copy,
    input  logic              [           IonCntW-1:0] tracks_held,
    input  logic              [MaxSpecies-1:0][StateWeightW-1:0] weight,
    output logic                                       level_rd_en,
    output logic              [        LevelAddrW-1:0] level_rd_addr,
    input  pxt_state_levels_t                          level_rd_data
);

  localparam int unsigned DiffW = StateCountW + 1;
  localparam int unsigned ProductW = DiffW + StateWeightW + 1;
  localparam int unsigned ThresholdW = StateCountW + 2;
  localparam int unsigned WordW = 2;

  typedef enum logic [WordW-1:0] {
    WordDark      = 2'd0,
    WordBright    = 2'd1,
    WordThreshold = 2'd2,
    WordTrack     = 2'd3
  } level_word_e;

  logic                           issue;
  logic                           pending_q;
  logic                           valid_r1;
  logic                           valid_w1;
  logic                           valid_w2;

  // Read stage
  level_word_e                    word_r1;
  logic                           held_r1;

  // Difference stage
  logic signed [ StateCountW-1:0] dark_w1;
  logic signed [ StateCountW-1:0] bright_w1;
  logic signed [       DiffW-1:0] span_w1;
  logic        [StateWeightW-1:0] weight_w1;
  pxt_state_key_t                 key_w1;
  level_word_e                    word_w1;
  logic                           held_w1;

  // Product stage
  logic signed [ StateCountW-1:0] dark_w2;
  logic signed [ StateCountW-1:0] bright_w2;
  logic signed [    ProductW-1:0] product_w2;
  pxt_state_key_t                 key_w2;
  level_word_e                    word_w2;
  logic                           held_w2;

  // Take a request only in a cycle that classification and the remap leave free
  assign issue = regs_state_level_req && !pending_q && !port_busy;
  assign level_rd_en = issue;
  assign level_rd_addr = {level_copy, regs_state_level_addr[IonIdxW+1:2]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q            <= 1'b0;
      valid_r1             <= 1'b0;
      valid_w1             <= 1'b0;
      valid_w2             <= 1'b0;
      state_regs_level_ack <= 1'b0;
    end else begin
      valid_r1             <= issue;
      valid_w1             <= valid_r1;
      valid_w2             <= valid_w1;
      state_regs_level_ack <= valid_w2;
      if (issue) begin
        pending_q <= 1'b1;
      end else if (state_regs_level_ack) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Note the word and whether the track is held with the read
  always_ff @(posedge clk) begin
    if (issue) begin
      word_r1 <= level_word_e'(regs_state_level_addr[1:0]);
      held_r1 <= IonCntW'(regs_state_level_addr[IonIdxW+1:2]) < tracks_held;
    end
  end

  // Form the separation and pick the weight now programmed for the key's species
  always_ff @(posedge clk) begin
    if (valid_r1) begin
      dark_w1   <= level_rd_data.dark;
      bright_w1 <= level_rd_data.bright;
      span_w1   <= DiffW'(level_rd_data.bright) - DiffW'(level_rd_data.dark);
      weight_w1 <= weight[level_rd_data.key.species];
      key_w1    <= level_rd_data.key;
      word_w1   <= word_r1;
      held_w1   <= held_r1;
    end
  end

  // Weigh the separation
  always_ff @(posedge clk) begin
    if (valid_w1) begin
      dark_w2    <= dark_w1;
      bright_w2  <= bright_w1;
      product_w2 <= $signed({1'b0, weight_w1}) * span_w1;
      key_w2     <= key_w1;
      word_w2    <= word_w1;
      held_w2    <= held_w1;
    end
  end

  // Select the word, sign-extended; a track not held reads 0
  logic signed [ThresholdW-1:0] threshold_w2;
  assign threshold_w2 = ThresholdW'(dark_w2) + ThresholdW'(product_w2 >>> 8);

  always_ff @(posedge clk) begin
    if (valid_w2) begin
      state_regs_level_data <= '0;
      if (held_w2) begin
        case (word_w2)
          WordDark: state_regs_level_data <= ApbDataW'(dark_w2);
          WordBright: state_regs_level_data <= ApbDataW'(bright_w2);
          WordThreshold: state_regs_level_data <= ApbDataW'(threshold_w2);
          default: state_regs_level_data <= ApbDataW'({key_w2.species, key_w2.confirmed, 1'b1});
        endcase
      end
    end
  end

endmodule
