// Calibration row reader

module pxt_cal_read
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
  import pxt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic flush,

    // Prepared rows
    input  logic [1:0]               half_full,
    input  logic [1:0]               half_error,
    input  logic [1:0]               half_row_first,
    input  logic [1:0]               half_row_last,
    input  logic [1:0]               half_list,
    input  logic [1:0][WordIdxW-1:0] half_words,
    input  logic [1:0][   LaneW-1:0] half_lane_first,
    input  logic [1:0][   LaneW-1:0] half_lane_last,
    output logic                     half_release,
    output logic                     half_release_idx,

    // Bad-pixel masks, set by the list walker
    input logic                mask_set_valid,
    input logic                mask_set_half,
    input logic [MaskIdxW-1:0] mask_set_idx,

    // Row buffers
    output logic                                        ram_rd_en,
    output logic [$clog2(2*RamWords)-1:0]               ram_rd_addr,
    input  logic [          AxiDataW-1:0]               ram_offset_data,
    input  logic [          AxiDataW-1:0]               ram_gain_data,
    input  logic [                   1:0][AxiDataW-1:0] tail_offset,
    input  logic [                   1:0][AxiDataW-1:0] tail_gain,

    // Next pixel to ingest
    output logic         cal_ingest_valid,
    output pxt_cal_pix_t cal_ingest_pix,
    input  logic         ingest_cal_take,
    output logic         take_frame_end
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef struct packed {
    logic                frame_first;
    logic                frame_last;
    logic                row_first;
    logic                row_error;
    logic                list;
    logic [LaneW-1:0]    lane_first;
    logic [LaneW-1:0]    lane_last;
    logic [MapLanes-1:0] bad;
  } marks_t;

  typedef struct packed {
    marks_t                         marks;
    logic [MapLanes-1:0][PixW-1:0]  offset;
    logic [MapLanes-1:0][GainW-1:0] gain;
  } word_t;

  // Bad-pixel masks of both buffers, one nibble a word
  logic   [           1:0][RowWords-1:0][MapLanes-1:0] mask_q;
  logic   [  MapLanes-1:0]                             mask_word;

  // Read position
  logic                                                rd_half_q;
  logic   [  WordIdxW-1:0]                             rd_word_q;
  logic                                                rd_issue;
  logic                                                rd_last;

  // Read in flight, one cycle behind the RAM address
  logic                                                s1_valid_q;
  logic                                                s1_tail_q;
  logic                                                s1_half_q;
  marks_t                                              s1_marks_q;
  word_t                                               s1_word;

  // Word queue towards ingest
  word_t  [ FifoDepth-1:0]                             fifo_q;
  logic   [  FifoPtrW-1:0]                             wr_ptr_q;
  logic   [  FifoPtrW-1:0]                             rd_ptr_q;
  logic   [FifoCountW-1:0]                             count_q;
  logic   [     LaneW-1:0]                             used_q;
  logic   [     LaneW-1:0]                             lane;
  logic                                                fifo_pop;
  word_t                                               head;

  // Read a word while the queue has room for it
  assign rd_issue = run && !flush && half_full[rd_half_q] &&
      (FifoCountW'(count_q) + FifoCountW'(s1_valid_q) < FifoCountW'(FifoDepth));
  assign rd_last = rd_word_q == half_words[rd_half_q] - 1'b1;

  assign ram_rd_en = rd_issue;
  assign ram_rd_addr = {rd_half_q, rd_word_q[$clog2(RamWords)-1:0]};

  // Release a buffer once its last word is read
  assign half_release = rd_issue && rd_last;
  assign half_release_idx = rd_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_half_q <= 1'b0;
      rd_word_q <= '0;
    end else if (flush) begin
      rd_half_q <= 1'b0;
      rd_word_q <= '0;
    end else if (rd_issue) begin
      if (rd_last) begin
        rd_half_q <= !rd_half_q;
        rd_word_q <= '0;
      end else begin
        rd_word_q <= rd_word_q + 1'b1;
      end
    end
  end

  // Set listed pixels, clear a mask with its buffer
  for (genvar h = 0; h < 2; h++) begin : g_mask
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask_q[h] <= '0;
      end else if (flush || (half_release && half_release_idx == 1'(h))) begin
        mask_q[h] <= '0;
      end else if (mask_set_valid && mask_set_half == 1'(h)) begin
        for (int unsigned w = 0; w < RowWords; w++) begin
          if (mask_set_idx[MaskIdxW-1:LaneW] == (MaskIdxW - LaneW)'(w)) begin
            mask_q[h][w][mask_set_idx[LaneW-1:0]] <= 1'b1;
          end
        end
      end
    end
  end

  // Look up the listed pixels of the word
  always_comb begin
    mask_word = '0;
    for (int unsigned w = 0; w < RowWords; w++) begin
      if (rd_word_q == WordIdxW'(w)) begin
        mask_word = mask_q[rd_half_q][w];
      end
    end
  end

  // Collect the word's marks with its address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      s1_tail_q              <= rd_word_q >= WordIdxW'(RamWords);
      s1_half_q              <= rd_half_q;
      s1_marks_q.row_first   <= rd_word_q == '0;
      s1_marks_q.frame_first <= rd_word_q == '0 && half_row_first[rd_half_q];
      s1_marks_q.frame_last  <= rd_last && half_row_last[rd_half_q];
      s1_marks_q.row_error   <= half_error[rd_half_q];
      s1_marks_q.list        <= half_list[rd_half_q];
      s1_marks_q.lane_first  <= (rd_word_q == '0) ? half_lane_first[rd_half_q] : '0;
      s1_marks_q.lane_last   <= rd_last ? half_lane_last[rd_half_q] : '1;
      s1_marks_q.bad         <= mask_word & {MapLanes{!half_error[rd_half_q]}};
    end
  end

  // Join the RAM data, or the tail word past the RAM
  always_comb begin
    s1_word.marks  = s1_marks_q;
    s1_word.offset = s1_tail_q ? tail_offset[s1_half_q] : ram_offset_data;
    s1_word.gain   = s1_tail_q ? tail_gain[s1_half_q] : ram_gain_data;
  end

  // Queue words, hand out one lane per take
  assign head     = fifo_q[rd_ptr_q];
  assign lane     = head.marks.lane_first + used_q;
  assign fifo_pop = ingest_cal_take && lane == head.marks.lane_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      used_q   <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      used_q   <= '0;
    end else begin
      if (s1_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        used_q   <= '0;
      end else if (ingest_cal_take) begin
        used_q <= used_q + 1'b1;
      end
      count_q <= count_q + FifoCountW'(s1_valid_q) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      fifo_q[wr_ptr_q] <= s1_word;
    end
  end

  // Outputs
  assign cal_ingest_valid           = count_q != '0;
  assign cal_ingest_pix.frame_first = head.marks.frame_first && used_q == '0;
  assign cal_ingest_pix.row_first   = head.marks.row_first && used_q == '0;
  assign cal_ingest_pix.row_error   = head.marks.row_error;
  assign cal_ingest_pix.list        = head.marks.list;
  assign cal_ingest_pix.bad         = head.marks.bad[lane];
  assign cal_ingest_pix.offset      = head.offset[lane];
  assign cal_ingest_pix.gain        = head.gain[lane];
  assign take_frame_end             = fifo_pop && head.marks.frame_last;

endmodule
