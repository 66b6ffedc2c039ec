// Detector non-maximum suppression

module pxt_det_nms
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ctrl_all_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage reads only its own fields of the frame parameters
    input  pxt_det_params_t                  ctrl_nms_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             vgauss_nms_valid,
    input  pxt_det_tag_t                     vgauss_nms_tag,
    input  logic            [1:0][PeakW-1:0] vgauss_nms_peak,
    input  logic            [1:0][ PixW-1:0] vgauss_nms_bg,
    output logic                             nms_cand_valid,
    output pxt_cand_t                        nms_cand,
    output logic                             nms_ctrl_done
);

  localparam int unsigned AddrW = $clog2(MaxPairs);
  localparam int unsigned SumRowW = RowTagW + 1;
  localparam int unsigned EdgeW = WidthW + 1;
  localparam int unsigned Elems = 2 * NmsPairs;
  localparam int unsigned Checks = 9;
  localparam int unsigned TailChecks = 6;

  typedef struct packed {
    logic [1:0][PeakW-1:0] peak;
    logic [1:0][PixW-1:0]  bg;
  } line_t;

  // One pair of the three-row window
  typedef struct packed {
    logic                  decide;
    logic                  up_ok;
    logic                  down_ok;
    logic                  tail;
    logic                  tail_up_ok;
    pxt_det_tag_t          tag;
    logic [1:0][PeakW-1:0] above;
    logic [1:0][PeakW-1:0] centre;
    logic [1:0][PeakW-1:0] below;
    logic [1:0][PixW-1:0]  bg;
    logic [1:0][PixW-1:0]  below_bg;
  } column_t;

  logic signed  [ SumRowW-1:0]                 last_row;
  logic signed  [ SumRowW-1:0]                 out_row;
  logic signed  [ SumRowW-1:0]                 dec_row;
  logic                                        write_row;

  logic         [         1:0]                 ram_wr_en;
  line_t        [         1:0]                 ram_rd_data;
  line_t                                       line_in;

  logic                                        valid_s1;
  pxt_det_tag_t                                tag_s1;
  line_t                                       line_s1;
  logic                                        write_s1;
  logic                                        valid_s2;
  pxt_det_tag_t                                tag_s2;
  logic         [         1:0][     PeakW-1:0] below_s2;
  logic         [         1:0][      PixW-1:0] below_bg_s2;
  line_t        [         1:0]                 rows_s2;
  column_t                                     column;

  // Of the outer pairs only the peaks are read
  /* verilator lint_off UNUSEDSIGNAL */
  column_t      [NmsPairs-1:0]                 win_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [NmsPairs-1:1]                 win_valid_q;
  logic                                        shift_q;

  logic         [   Elems-1:0][     PeakW-1:0] above_elems;
  logic         [   Elems-1:0][     PeakW-1:0] centre_elems;
  logic         [   Elems-1:0][     PeakW-1:0] below_elems;

  logic         [         1:0][    Checks-1:0] checks;
  logic         [         1:0]                 pixel_ok;
  logic         [         1:0][    Checks-1:0] checks_s3;
  logic         [         1:0]                 pixel_ok_s3;
  logic                                        valid_s3;
  logic         [   PairW-1:0]                 pair_s3;
  logic                                        last_s3;
  logic         [         1:0][     PeakW-1:0] peak_s3;
  logic         [         1:0][      PixW-1:0] bg_s3;
  logic         [      YW-1:0]                 row_s3;
  logic         [         1:0]                 is_cand;

  // Last row of the frame
  logic         [         1:0][TailChecks-1:0] tail_checks;
  logic         [         1:0]                 tail_ok;
  logic         [         1:0][TailChecks-1:0] tail_checks_s3;
  logic         [         1:0]                 tail_ok_s3;
  logic         [         1:0][     PeakW-1:0] tail_peak_s3;
  logic         [         1:0][      PixW-1:0] tail_bg_s3;
  logic         [         1:0]                 is_tail;
  logic                                        tail_push_s4;
  pxt_cand_t                                   tail_cand_s4;
  logic                                        frame_end_s4;
  logic         [CandCntW-1:0]                 tail_count_q;
  logic                                        tail_spill_q;
  logic                                        tail_drain_q;
  logic         [CandCntW-1:0]                 tail_rd_q;
  logic         [CandCntW-1:0]                 tail_total;
  logic                                        tail_wr_en;
  logic                                        tail_rd_en;
  logic                                        tail_done;
  pxt_cand_t                                   tail_rd_data;
  logic                                        tail_read_s1;
  logic                                        tail_out_valid_s2;
  pxt_cand_t                                   tail_out_s2;

  assign last_row = SumRowW'(ctrl_nms_params.height) - SumRowW'(1);
  assign line_in = '{peak: vgauss_nms_peak, bg: vgauss_nms_bg};

  // Row leaving the vertical filter and row being decided
  assign out_row = SumRowW'(vgauss_nms_tag.y) - SumRowW'(GaussRadius);
  assign dec_row = SumRowW'(tag_s2.y) - SumRowW'(GaussRadius + 1);
  assign write_row = ((vgauss_nms_tag.kind == PassMain) || (vgauss_nms_tag.kind == PassGauss)) &&
      (out_row >= 0) && (out_row <= last_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= vgauss_nms_valid;
      valid_s2 <= valid_s1;
    end
  end

  // Stage 1: line buffer read in flight
  always_ff @(posedge clk) begin
    if (vgauss_nms_valid) begin
      tag_s1   <= vgauss_nms_tag;
      line_s1  <= line_in;
      write_s1 <= write_row;
    end
  end

  // Row y-3 goes to the slot that held row y-5, after that was read
  assign ram_wr_en[0] = valid_s1 && write_s1 && tag_s1.y[0];
  assign ram_wr_en[1] = valid_s1 && write_s1 && !tag_s1.y[0];

  for (genvar slot = 0; slot < 2; slot++) begin : g_line
    pxt_ram_1r1w #(
        .Depth(MaxPairs),
        .Width($bits(line_t))
    ) u_line_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[slot]),
        .wr_addr(AddrW'(tag_s1.m)),
        .wr_data(line_s1),
        .rd_en  (vgauss_nms_valid),
        .rd_addr(AddrW'(vgauss_nms_tag.m)),
        .rd_data(ram_rd_data[slot])
    );
  end

  // Stage 2: register the line buffer outputs
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_s2 <= tag_s1;
      below_s2 <= line_s1.peak;
      below_bg_s2 <= line_s1.bg;
      rows_s2 <= ram_rd_data;
    end
  end

  // Three rows of one pair, row y-4 in the middle
  always_comb begin
    column.tag = tag_s2;
    column.decide = (tag_s2.kind != PassPrologue) && (tag_s2.kind != PassPad) &&
        (dec_row >= 0) && (dec_row <= last_row);
    column.up_ok = dec_row >= SumRowW'(1);
    column.down_ok = dec_row < last_row;
    column.tail = (tag_s2.kind == PassGauss) && (dec_row + SumRowW'(1) == last_row);
    column.tail_up_ok = dec_row >= 0;
    column.above = rows_s2[!tag_s2.y[0]].peak;
    column.centre = rows_s2[tag_s2.y[0]].peak;
    column.bg = rows_s2[tag_s2.y[0]].bg;
    column.below = below_s2;
    column.below_bg = below_bg_s2;
  end

  // Shift one pair in for every pair that arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= '0;
      shift_q     <= 1'b0;
    end else if (ctrl_all_clear) begin
      win_valid_q <= '0;
      shift_q     <= 1'b0;
    end else begin
      shift_q <= valid_s2;
      if (valid_s2) begin
        win_valid_q <= {1'b1, win_valid_q[NmsPairs-1:2]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      win_q <= {column, win_q[NmsPairs-1:1]};
    end
  end

  always_comb begin
    for (int pair = 0; pair < NmsPairs; pair++) begin
      for (int lane = 0; lane < 2; lane++) begin
        above_elems[2*pair+lane]  = win_q[pair].above[lane];
        centre_elems[2*pair+lane] = win_q[pair].centre[lane];
        below_elems[2*pair+lane]  = win_q[pair].below[lane];
      end
    end
  end

  // Compare each pixel of the centre pair with its neighbours and the threshold
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [PeakW-1:0] value;
      logic [EdgeW-1:0] x;
      logic left_ok;
      logic right_ok;
      value = $signed(centre_elems[2+lane]);
      x = EdgeW'({win_q[1].tag.m, lane[0]});
      left_ok = x != '0;
      right_ok = (x + EdgeW'(1)) < EdgeW'(ctrl_nms_params.width);
      pixel_ok[lane] = win_q[1].decide && (x < EdgeW'(ctrl_nms_params.width));
      checks[lane][0] = value > ctrl_nms_params.threshold;
      checks[lane][1] = !(win_q[1].up_ok && left_ok) || (value > $signed(above_elems[1+lane]));
      checks[lane][2] = !win_q[1].up_ok || (value > $signed(above_elems[2+lane]));
      checks[lane][3] = !(win_q[1].up_ok && right_ok) || (value > $signed(above_elems[3+lane]));
      checks[lane][4] = !left_ok || (value > $signed(centre_elems[1+lane]));
      checks[lane][5] = !right_ok || (value >= $signed(centre_elems[3+lane]));
      checks[lane][6] = !(win_q[1].down_ok && left_ok) || (value >= $signed(below_elems[1+lane]));
      checks[lane][7] = !win_q[1].down_ok || (value >= $signed(below_elems[2+lane]));
      checks[lane][8] = !(win_q[1].down_ok && right_ok) || (value >= $signed(below_elems[3+lane]));
    end
  end

  // The final pass also decides the last row, which arrives as the row below
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic signed [PeakW-1:0] value;
      logic [EdgeW-1:0] x;
      logic left_ok;
      logic right_ok;
      value = $signed(below_elems[2+lane]);
      x = EdgeW'({win_q[1].tag.m, lane[0]});
      left_ok = x != '0;
      right_ok = (x + EdgeW'(1)) < EdgeW'(ctrl_nms_params.width);
      tail_ok[lane] = win_q[1].tail && (x < EdgeW'(ctrl_nms_params.width));
      tail_checks[lane][0] = value > ctrl_nms_params.threshold;
      tail_checks[lane][1] = !(win_q[1].tail_up_ok && left_ok) ||
          (value > $signed(centre_elems[1+lane]));
      tail_checks[lane][2] = !win_q[1].tail_up_ok || (value > $signed(centre_elems[2+lane]));
      tail_checks[lane][3] = !(win_q[1].tail_up_ok && right_ok) ||
          (value > $signed(centre_elems[3+lane]));
      tail_checks[lane][4] = !left_ok || (value > $signed(below_elems[1+lane]));
      tail_checks[lane][5] = !right_ok || (value >= $signed(below_elems[3+lane]));
    end
  end

  // Stage 3: compare results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (ctrl_all_clear) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= shift_q && win_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (shift_q) begin
      checks_s3      <= checks;
      pixel_ok_s3    <= pixel_ok;
      pair_s3        <= win_q[1].tag.m;
      last_s3        <= win_q[1].tag.last;
      peak_s3        <= win_q[1].centre;
      bg_s3          <= win_q[1].bg;
      row_s3         <= YW'(win_q[1].tag.y - RowTagW'(GaussRadius + 1));
      tail_checks_s3 <= tail_checks;
      tail_ok_s3     <= tail_ok;
      tail_peak_s3   <= win_q[1].below;
      tail_bg_s3     <= win_q[1].below_bg;
    end
  end

  // Stage 4: at most one pixel of a pair can be a local maximum
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      is_cand[lane] = pixel_ok_s3[lane] && (&checks_s3[lane]);
      is_tail[lane] = tail_ok_s3[lane] && (&tail_checks_s3[lane]);
    end
  end

  // Park the last row's candidates until the row above has been sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_push_s4 <= 1'b0;
      frame_end_s4 <= 1'b0;
    end else if (ctrl_all_clear) begin
      tail_push_s4 <= 1'b0;
      frame_end_s4 <= 1'b0;
    end else begin
      tail_push_s4 <= valid_s3 && (|is_tail);
      frame_end_s4 <= valid_s3 && last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && (|is_tail)) begin
      tail_cand_s4.x          <= {pair_s3, is_tail[1]};
      tail_cand_s4.y          <= YW'(last_row);
      tail_cand_s4.peak       <= is_tail[1] ? tail_peak_s3[1] : tail_peak_s3[0];
      tail_cand_s4.background <= is_tail[1] ? tail_bg_s3[1] : tail_bg_s3[0];
    end
  end

  // A last row can hold more candidates than the queue. One extra entry is then
  // replayed, so that the candidate buffer, full by that time, drops it and flags the frame.
  assign tail_wr_en = tail_push_s4 && (tail_count_q != CandCntW'(MaxCands));
  assign tail_total = tail_count_q + CandCntW'(tail_spill_q);
  assign tail_rd_en = tail_drain_q && (tail_rd_q != tail_total);
  assign tail_done  = tail_drain_q && (tail_rd_q == tail_total) && !tail_read_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_count_q <= '0;
      tail_spill_q <= 1'b0;
      tail_drain_q <= 1'b0;
      tail_rd_q    <= '0;
    end else if (ctrl_all_clear || tail_done) begin
      tail_count_q <= '0;
      tail_spill_q <= 1'b0;
      tail_drain_q <= 1'b0;
      tail_rd_q    <= '0;
    end else begin
      if (tail_wr_en) begin
        tail_count_q <= tail_count_q + CandCntW'(1);
      end
      if (tail_push_s4 && !tail_wr_en) begin
        tail_spill_q <= 1'b1;
      end
      if (frame_end_s4) begin
        tail_drain_q <= 1'b1;
      end
      if (tail_rd_en) begin
        tail_rd_q <= tail_rd_q + CandCntW'(1);
      end
    end
  end

  pxt_ram_1r1w #(
      .Depth(MaxCands),
      .Width($bits(pxt_cand_t))
  ) u_tail_ram (
      .clk    (clk),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_count_q[CandIdxW-1:0]),
      .wr_data(tail_cand_s4),
      .rd_en  (tail_rd_en),
      .rd_addr(tail_rd_q[CandIdxW-1:0]),
      .rd_data(tail_rd_data)
  );

  // Register the queue output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_read_s1      <= 1'b0;
      tail_out_valid_s2 <= 1'b0;
    end else if (ctrl_all_clear) begin
      tail_read_s1      <= 1'b0;
      tail_out_valid_s2 <= 1'b0;
    end else begin
      tail_read_s1      <= tail_rd_en;
      tail_out_valid_s2 <= tail_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_read_s1) begin
      tail_out_s2 <= tail_rd_data;
    end
  end

  // Candidates of the row being decided, then the parked last row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nms_cand_valid <= 1'b0;
      nms_ctrl_done  <= 1'b0;
    end else if (ctrl_all_clear) begin
      nms_cand_valid <= 1'b0;
      nms_ctrl_done  <= 1'b0;
    end else begin
      nms_cand_valid <= (valid_s3 && (|is_cand)) || tail_out_valid_s2;
      nms_ctrl_done  <= tail_done;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_out_valid_s2) begin
      nms_cand <= tail_out_s2;
    end else if (valid_s3 && (|is_cand)) begin
      nms_cand.x          <= {pair_s3, is_cand[1]};
      nms_cand.y          <= row_s3;
      nms_cand.peak       <= is_cand[1] ? peak_s3[1] : peak_s3[0];
      nms_cand.background <= is_cand[1] ? bg_s3[1] : bg_s3[0];
    end
  end

endmodule
