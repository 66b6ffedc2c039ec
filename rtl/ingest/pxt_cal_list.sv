// Bad-pixel list reader and row walker

module pxt_cal_list
  import pxt_pkg::*;
  import pxt_ingest_pkg::*;
  import pxt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  flush,
    input logic                  plan_start,
    input logic [  AxiAddrW-1:0] plan_base,
    input logic [ListCountW-1:0] plan_count,

    output logic                 list_req_valid,
    output logic [ AxiAddrW-1:0] list_req_addr,
    output logic [BurstLenW-1:0] list_req_len,
    input  logic                 list_req_grant,

    input logic                beat_valid,
    input logic [AxiDataW-1:0] beat_data,
    input logic                beat_error,

    input  logic              walk_start,
    input  logic [  CoordW:0] walk_row,
    input  logic [CoordW-1:0] walk_x0,
    input  logic [WidthW-1:0] walk_width,
    input  logic              walk_half,
    output logic              walk_done,
    output logic              walk_error,
    output logic              walk_error_half,

    output logic                mask_set_valid,
    output logic                mask_set_half,
    output logic [MaskIdxW-1:0] mask_set_idx
);

  localparam int unsigned BufWords = 16;
  localparam int unsigned BufPtrW = $clog2(BufWords);
  localparam int unsigned BufCountW = $clog2(BufWords + 1);
  localparam int unsigned WordsW = ListCountW;
  localparam int unsigned EntryW = 2 * CoordW;
  localparam int unsigned BlockBeats = 16;

  typedef struct packed {
    logic                error;
    logic [AxiDataW-1:0] data;
  } buf_word_t;

  // Read-ahead buffer
  buf_word_t   [  BufWords-1:0] mem_q;
  logic        [   BufPtrW-1:0] wr_ptr_q;
  logic        [   BufPtrW-1:0] rd_ptr_q;
  logic        [ BufCountW-1:0] count_q;
  logic        [ BufCountW-1:0] inflight_q;
  logic                         buf_pop;
  buf_word_t                    head;

  // Reads still to issue
  logic        [  AxiAddrW-1:0] ptr_q;
  logic        [    WordsW-1:0] words_left_q;
  logic        [ BurstLenW-1:0] block_left;
  logic        [ BurstLenW-1:0] req_len;
  logic        [   BufCountW:0] space;

  // Walk of one row
  logic                         walk_active_q;
  logic        [      CoordW:0] row_q;
  logic        [    CoordW-1:0] x0_q;
  logic        [  MaskIdxW-1:0] xbase_q;
  logic        [    WidthW-1:0] width_q;
  logic                         half_q;
  logic        [ListCountW-1:0] entries_left_q;
  logic                         sel_q;
  logic        [    EntryW-1:0] entry;
  logic        [      CoordW:0] entry_row;
  logic signed [    CoordW+1:0] entry_dx;
  logic        [  MaskIdxW-1:0] entry_idx;
  logic                         consume;
  logic                         finish;
  logic                         mark;
  logic                         error_seen;

  // Registered outputs
  logic                         done_q;
  logic                         error_q;
  logic                         error_half_q;
  logic                         set_valid_q;
  logic                         set_half_q;
  logic        [  MaskIdxW-1:0] set_idx_q;

  assign head = mem_q[rd_ptr_q];

  // Issue a burst when the buffer has room for all of it
  assign block_left = BurstLenW'(BlockBeats) - BurstLenW'(ptr_q[6:3]);
  assign req_len = (WordsW'(block_left) < words_left_q) ? block_left : BurstLenW'(words_left_q);
  assign space = (BufCountW + 1)'(BufWords) - (BufCountW + 1)'(count_q) -
      (BufCountW + 1)'(inflight_q);

  assign list_req_valid = words_left_q != '0 && space >= (BufCountW + 1)'(req_len);
  assign list_req_addr = ptr_q;
  assign list_req_len = req_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q        <= '0;
      words_left_q <= '0;
    end else if (flush) begin
      words_left_q <= '0;
    end else if (plan_start) begin
      ptr_q        <= plan_base;
      words_left_q <= WordsW'(plan_count[ListCountW-1:1]) + WordsW'(plan_count[0]);
    end else if (list_req_grant) begin
      ptr_q        <= ptr_q + {(AxiAddrW - 3)'(req_len), 3'b000};
      words_left_q <= words_left_q - WordsW'(req_len);
    end
  end

  // Pick the entry at the head
  always_comb begin
    entry     = sel_q ? head.data[AxiDataW-1:EntryW] : head.data[EntryW-1:0];
    entry_row = {1'b0, entry[EntryW-1:CoordW]};
    entry_dx  = $signed({2'b00, entry[CoordW-1:0]}) - $signed({2'b00, x0_q});
    entry_idx = entry[MaskIdxW-1:0] - xbase_q;
  end

  // Take entries up to the row, mark those inside the window
  always_comb begin
    consume    = 1'b0;
    finish     = 1'b0;
    mark       = 1'b0;
    error_seen = 1'b0;
    if (walk_active_q) begin
      if (entries_left_q == '0) begin
        finish = 1'b1;
      end else if (count_q != '0) begin
        if (head.error) begin
          consume    = 1'b1;
          error_seen = 1'b1;
        end else if (entry_row < row_q) begin
          consume = 1'b1;
        end else if (entry_row == row_q) begin
          consume = 1'b1;
          mark    = entry_dx >= 0 && entry_dx < $signed({{(CoordW + 2 - WidthW) {1'b0}}, width_q});
        end else begin
          finish = 1'b1;
        end
      end
    end
  end

  assign buf_pop = consume && (sel_q || entries_left_q == ListCountW'(1));

  // Buffer and entry counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      inflight_q     <= '0;
      sel_q          <= 1'b0;
      entries_left_q <= '0;
    end else if (flush || plan_start) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      inflight_q     <= '0;
      sel_q          <= 1'b0;
      entries_left_q <= flush ? '0 : plan_count;
    end else begin
      if (beat_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (buf_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + BufCountW'(beat_valid) - BufCountW'(buf_pop);
      inflight_q <= inflight_q + (list_req_grant ? BufCountW'(req_len) : '0) -
          BufCountW'(beat_valid);
      if (consume) begin
        sel_q          <= !buf_pop;
        entries_left_q <= entries_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      mem_q[wr_ptr_q] <= '{error: beat_error, data: beat_data};
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      row_q         <= '0;
      x0_q          <= '0;
      xbase_q       <= '0;
      width_q       <= '0;
      half_q        <= 1'b0;
    end else if (flush || plan_start) begin
      walk_active_q <= 1'b0;
    end else if (walk_start) begin
      walk_active_q <= 1'b1;
      row_q         <= walk_row;
      x0_q          <= walk_x0;
      xbase_q       <= {walk_x0[MaskIdxW-1:LaneW], LaneW'(0)};
      width_q       <= walk_width;
      half_q        <= walk_half;
    end else if (finish) begin
      walk_active_q <= 1'b0;
    end
  end

  // Register the walk results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      error_q      <= 1'b0;
      error_half_q <= 1'b0;
      set_valid_q  <= 1'b0;
      set_half_q   <= 1'b0;
      set_idx_q    <= '0;
    end else begin
      done_q       <= finish && !flush && !plan_start;
      error_q      <= error_seen && !flush && !plan_start;
      error_half_q <= half_q;
      set_valid_q  <= mark && !flush && !plan_start;
      set_half_q   <= half_q;
      set_idx_q    <= entry_idx;
    end
  end

  assign walk_done       = done_q;
  assign walk_error      = error_q;
  assign walk_error_half = error_half_q;
  assign mask_set_valid  = set_valid_q;
  assign mask_set_half   = set_half_q;
  assign mask_set_idx    = set_idx_q;

endmodule
