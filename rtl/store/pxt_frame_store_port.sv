// Frame store read port

module pxt_frame_store_port
  import pxt_pkg::*;
#(
    localparam int unsigned WordW   = WordPixels * PixW,
    localparam int unsigned ColumnW = XW - SegAddrW,
    localparam int unsigned ShiftW  = $clog2(SegWords)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    req_valid,
    output logic                                                    req_ready,
    input  pxt_seg_req_t                                            req,
    output logic                                                    resp_valid,
    output pxt_seg_resp_t                                           resp,
    input  pxt_bank_state_t [NumBanks-1:0]                          bank_state,
    input  logic            [NumBanks-1:0][  WidthW-1:0]            bank_width,
    input  logic            [NumBanks-1:0][ HeightW-1:0]            bank_height,
    input  logic                                                    write_next_valid,
    input  logic            [   BankW-1:0]                          write_next_bank,
    input  logic            [NumBanks-1:0]                          other_claim,
    output logic                                                    claim_valid,
    output logic            [   BankW-1:0]                          claim_bank,
    output logic                                                    read_valid_s1,
    output logic            [   BankW-1:0]                          read_bank_s1,
    output logic            [      YW-1:0]                          read_row_s1,
    output logic            [ ColumnW-1:0]                          read_column_s1,
    output logic            [ ColumnW-1:0]                          read_column_next_s1,
    output logic            [  ShiftW-1:0]                          read_shift_s1,
    input  logic            [NumBanks-1:0][SegWords-1:0][WordW-1:0] bank_words
);

  localparam int unsigned LaneW = $clog2(SegPixels) + 1;
  localparam int unsigned ReachW = ReadXW + 1;
  localparam logic signed [ReadXW-1:0] FirstFull = -ReadXW'(SegPixels);
  localparam logic signed [ReachW-1:0] EndFull = ReachW'(SegPixels);

  // The calibration flag is not a read condition
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_bank_state_t                            state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   WidthW-1:0]            width;
  logic            [  HeightW-1:0]            height;
  logic            [  HeightW-1:0]            row_low;
  logic                                       row_in_window;
  logic                                       row_written;
  logic                                       needs_ram;
  logic                                       ram_free;
  logic                                       req_fire;

  logic                                       valid_s1;
  logic                                       read_s1;
  logic            [    BankW-1:0]            bank_s1;
  logic            [       YW-1:0]            row_s1;
  logic signed     [   ReadXW-1:0]            x_s1;
  logic            [   WidthW-1:0]            width_s1;
  logic                                       pixels_s1;
  logic                                       aborted_s1;
  logic            [    LaneW-1:0]            lane_first;
  logic            [    LaneW-1:0]            lane_end;
  logic signed     [   ReachW-1:0]            reach;
  logic            [SegPixels-1:0]            mask;

  logic                                       valid_s2;
  logic            [    BankW-1:0]            bank_s2;
  logic            [   ShiftW-1:0]            shift_s2;
  logic            [SegPixels-1:0]            mask_s2;
  logic                                       aborted_s2;

  logic                                       valid_s3;
  logic            [    BankW-1:0]            bank_s3;
  logic            [   ShiftW-1:0]            shift_s3;
  logic            [SegPixels-1:0]            mask_s3;
  logic                                       aborted_s3;
  logic            [ SegWords-1:0][WordW-1:0] words;
  logic            [ SegWords-1:0][WordW-1:0] rotated;
  pxt_seg_resp_t                              resp_d;

  logic                                       resp_valid_q;
  pxt_seg_resp_t                              resp_q;

  // Check the watermark
  assign state = bank_state[req.bank];
  assign width = bank_width[req.bank];
  assign height = bank_height[req.bank];
  assign row_low = req.row[HeightW-1:0];
  assign row_in_window = !req.row[ReadYW-1] && (row_low < height);
  assign row_written = row_low < state.rows;

  // Arbitrate the bank
  assign needs_ram = row_in_window && !state.aborted;
  assign ram_free = !(write_next_valid && write_next_bank == req.bank) && !other_claim[req.bank];
  assign req_ready = state.busy && (!needs_ram || ((row_written || state.complete) && ram_free));
  assign req_fire = req_valid && req_ready;

  assign claim_valid = req_fire && needs_ram;
  assign claim_bank = req.bank;

  // Stage 1: macro access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      read_s1  <= 1'b0;
    end else begin
      valid_s1 <= req_fire;
      read_s1  <= claim_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      bank_s1             <= req.bank;
      row_s1              <= req.row[YW-1:0];
      x_s1                <= req.x;
      read_column_next_s1 <= req.x[XW-1:SegAddrW] + ColumnW'(1);
      width_s1            <= width;
      pixels_s1           <= needs_ram;
      aborted_s1          <= state.aborted;
    end
  end

  assign read_valid_s1  = read_s1;
  assign read_bank_s1   = bank_s1;
  assign read_row_s1    = row_s1;
  assign read_column_s1 = x_s1[XW-1:SegAddrW];
  assign read_shift_s1  = x_s1[SegAddrW-1:1];

  // Clamp the lane range to the window
  assign reach = $signed({2'b00, width_s1}) - $signed({x_s1[ReadXW-1], x_s1});

  always_comb begin
    if (!x_s1[ReadXW-1]) begin
      lane_first = '0;
    end else if (x_s1 <= FirstFull) begin
      lane_first = LaneW'(SegPixels);
    end else begin
      lane_first = LaneW'(-x_s1);
    end

    if (reach <= 0) begin
      lane_end = '0;
    end else if (reach >= EndFull) begin
      lane_end = LaneW'(SegPixels);
    end else begin
      lane_end = LaneW'(reach);
    end

    for (int lane = 0; lane < SegPixels; lane++) begin
      mask[lane] = pixels_s1 && (LaneW'(lane) >= lane_first) && (LaneW'(lane) < lane_end);
    end
  end

  // Stage 2: macro output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      bank_s2    <= bank_s1;
      shift_s2   <= read_shift_s1;
      mask_s2    <= mask;
      aborted_s2 <= aborted_s1;
    end
  end

  // Stage 3: rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      bank_s3    <= bank_s2;
      shift_s3   <= shift_s2;
      mask_s3    <= mask_s2;
      aborted_s3 <= aborted_s2;
    end
  end

  assign words = bank_words[bank_s3];

  always_comb begin
    for (int word = 0; word < SegWords; word++) begin
      rotated[word] = words[ShiftW'(shift_s3+ShiftW'(word))];
    end

    resp_d           = '0;
    resp_d.aborted   = aborted_s3;
    resp_d.pix_valid = mask_s3;
    for (int lane = 0; lane < SegPixels; lane++) begin
      if (mask_s3[lane]) begin
        resp_d.pix[lane] = rotated[lane/WordPixels][(lane%WordPixels)*PixW+:PixW];
      end
    end
  end

  // Respond
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      resp_q <= resp_d;
    end
  end

  assign resp_valid = resp_valid_q;
  assign resp       = resp_q;

endmodule
