// Detector read sequencer

module pxt_det_read_seq
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ctrl_seq_start,
    input  logic                                    ctrl_seq_kill,
    input  logic            [  BankW-1:0]           ctrl_seq_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only width, height and radius are used here
    input  pxt_det_params_t                         ctrl_seq_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    det_store_req_valid,
    input  logic                                    det_store_req_ready,
    output pxt_seg_req_t                            det_store_req,
    input  logic                                    store_det_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The aborted flag is watched by the frame control
    input  pxt_seg_resp_t                           store_det_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    seq_ctrl_reads_done,
    output logic                                    seq_ctrl_drained,
    output logic            [BufCntW-1:0]           seq_ctrl_used,
    output logic                                    seq_colsum_valid,
    output pxt_det_tag_t                            seq_colsum_tag,
    output logic            [        1:0][PixW-1:0] seq_colsum_enter,
    output logic            [        1:0][PixW-1:0] seq_colsum_centre,
    output logic            [        1:0][PixW-1:0] seq_colsum_leave
);

  localparam int unsigned SumRowW = RowTagW + 1;
  localparam int unsigned PadW = $clog2(PadElems);
  localparam int unsigned GapW = $clog2(MinPassCycles);

  // Frame constants
  logic [PairW-1:0] last_pair_q;
  logic [SegIdxW-1:0] last_seg_q;
  logic signed [RowTagW-1:0] last_row_q;
  logic signed [RowTagW-1:0] radius_q;
  logic [PairCntW-1:0] pairs;
  logic [WidthW-1:0] width_up;

  // Request generator
  logic rq_active_q;
  logic signed [RowTagW-1:0] rq_y_q;
  logic [SegIdxW-1:0] rq_seg_q;
  logic [1:0] rq_sub_q;
  logic rq_valid_q;
  pxt_seg_req_t rq_q;
  logic [BufCntW-1:0] used_q;
  logic [BufCntW-1:0] outstanding_q;
  logic rq_accept;
  logic rq_load;
  logic rq_final;
  logic signed [SumRowW-1:0] row_enter;
  logic signed [SumRowW-1:0] row_leave;
  logic [RowTagW-1:0] row_pick;

  // Segment buffer
  logic [BufTriples-1:0][2:0][SegPixels-1:0][PixW-1:0] buf_q;
  logic buf_wr_slot_q;
  logic [1:0] buf_wr_sub_q;
  logic buf_rd_slot_q;
  logic [1:0] buf_full_q;
  logic [SegPixels-1:0][PixW-1:0] resp_pix_masked;
  logic buf_fill;
  logic buf_free;

  // Element generator
  logic eg_active_q;
  pxt_det_pass_e eg_kind_q;
  pxt_det_pass_e eg_kind_next;
  logic signed [RowTagW-1:0] eg_y_q;
  logic signed [RowTagW-1:0] eg_y_next;
  logic [HSlotW-1:0] eg_slot_q;
  logic [PairW-1:0] eg_m_q;
  logic [PadW-1:0] eg_pad_q;
  logic [GapW-1:0] eg_gap_q;
  logic eg_reading;
  logic eg_data_ok;
  logic eg_gap_ok;
  logic short_row;
  logic eg_issue;
  logic eg_seg_end;
  logic eg_pass_end;
  logic [3:0] eg_lane;

  // Derive frame constants
  assign width_up = ctrl_seq_params.width + WidthW'(1);
  assign pairs    = PairCntW'(width_up >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair_q <= '0;
      last_seg_q  <= '0;
      last_row_q  <= '0;
      radius_q    <= '0;
    end else if (ctrl_seq_start) begin
      last_pair_q <= PairW'(pairs - PairCntW'(1));
      last_seg_q  <= SegIdxW'((ctrl_seq_params.width - WidthW'(1)) >> 5);
      last_row_q  <= RowTagW'(ctrl_seq_params.height) - RowTagW'(1);
      radius_q    <= RowTagW'(ctrl_seq_params.radius);
    end
  end

  // Pick the row of the next request
  assign row_enter = SumRowW'(rq_y_q) + SumRowW'(radius_q);
  assign row_leave = SumRowW'(rq_y_q) - SumRowW'(radius_q) - SumRowW'(1);

  always_comb begin
    case (rq_sub_q)
      2'd0: row_pick = (row_enter > SumRowW'(last_row_q)) ? last_row_q : RowTagW'(row_enter);
      2'd1: row_pick = (rq_y_q < 0) ? '0 : rq_y_q;
      default: row_pick = (row_leave < 0) ? '0 : RowTagW'(row_leave);
    endcase
  end

  assign rq_accept = rq_valid_q && det_store_req_ready;
  assign rq_load = rq_active_q && (!rq_valid_q || det_store_req_ready) &&
      (used_q < BufCntW'(BufSegs));
  assign rq_final = (rq_y_q == last_row_q) && (rq_seg_q == last_seg_q) && (rq_sub_q == 2'd2);

  // Walk rows, segments and the three row roles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_active_q <= 1'b0;
      rq_y_q      <= '0;
      rq_seg_q    <= '0;
      rq_sub_q    <= '0;
    end else if (ctrl_seq_start) begin
      rq_active_q <= 1'b1;
      rq_y_q      <= -RowTagW'(ctrl_seq_params.radius);
      rq_seg_q    <= '0;
      rq_sub_q    <= '0;
    end else if (ctrl_seq_kill) begin
      rq_active_q <= 1'b0;
    end else if (rq_load) begin
      if (rq_final) begin
        rq_active_q <= 1'b0;
      end
      if (rq_sub_q != 2'd2) begin
        rq_sub_q <= rq_sub_q + 2'd1;
      end else begin
        rq_sub_q <= '0;
        if (rq_seg_q != last_seg_q) begin
          rq_seg_q <= rq_seg_q + SegIdxW'(1);
        end else begin
          rq_seg_q <= '0;
          rq_y_q   <= rq_y_q + RowTagW'(1);
        end
      end
    end
  end

  // Hold each request until the store takes it, also across a kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= 1'b0;
      rq_q       <= '0;
    end else if (rq_load && !ctrl_seq_kill && !ctrl_seq_start) begin
      rq_valid_q <= 1'b1;
      rq_q.bank  <= ctrl_seq_bank;
      rq_q.row   <= ReadYW'(row_pick);
      rq_q.x     <= ReadXW'({rq_seg_q, 5'd0});
    end else if (rq_accept) begin
      rq_valid_q <= 1'b0;
    end
  end

  // Count buffer credits and responses in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q        <= '0;
      outstanding_q <= '0;
    end else begin
      if (ctrl_seq_start) begin
        used_q <= '0;
      end else begin
        used_q <= used_q + BufCntW'(rq_load && !ctrl_seq_kill) - (buf_free ? BufCntW'(3) : '0);
      end
      outstanding_q <= outstanding_q + BufCntW'(rq_accept) - BufCntW'(store_det_resp_valid);
    end
  end

  assign det_store_req_valid = rq_valid_q;
  assign det_store_req       = rq_q;
  assign seq_ctrl_drained    = !rq_valid_q && (outstanding_q == '0);
  assign seq_ctrl_reads_done = !rq_active_q && seq_ctrl_drained;
  assign seq_ctrl_used       = used_q;

  // Zero lanes outside the window
  always_comb begin
    for (int lane = 0; lane < SegPixels; lane++) begin
      resp_pix_masked[lane] = store_det_resp.pix_valid[lane] ? store_det_resp.pix[lane] : '0;
    end
  end

  assign buf_fill = store_det_resp_valid && (buf_wr_sub_q == 2'd2);
  assign buf_free = eg_issue && eg_reading && eg_seg_end;

  // Store responses in arrival order
  always_ff @(posedge clk) begin
    if (store_det_resp_valid) begin
      buf_q[buf_wr_slot_q][buf_wr_sub_q] <= resp_pix_masked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_slot_q <= 1'b0;
      buf_wr_sub_q  <= '0;
      buf_rd_slot_q <= 1'b0;
      buf_full_q    <= '0;
    end else if (ctrl_seq_start) begin
      buf_wr_slot_q <= 1'b0;
      buf_wr_sub_q  <= '0;
      buf_rd_slot_q <= 1'b0;
      buf_full_q    <= '0;
    end else begin
      if (store_det_resp_valid) begin
        if (buf_wr_sub_q == 2'd2) begin
          buf_wr_sub_q  <= '0;
          buf_wr_slot_q <= !buf_wr_slot_q;
        end else begin
          buf_wr_sub_q <= buf_wr_sub_q + 2'd1;
        end
      end
      if (buf_free) begin
        buf_rd_slot_q <= !buf_rd_slot_q;
      end
      buf_full_q <= buf_full_q + 2'(buf_fill) - 2'(buf_free);
    end
  end

  // Issue one pair a cycle
  assign eg_reading = (eg_kind_q == PassPrologue) || (eg_kind_q == PassMain);
  assign eg_data_ok = !eg_reading || (buf_full_q != '0);
  assign short_row = last_pair_q < PairW'(MinPassCycles - 1);
  assign eg_gap_ok   = (eg_m_q != '0) || ((eg_kind_q == PassPad) && !short_row) ||
      (eg_gap_q >= GapW'(MinPassCycles - 1));
  assign eg_issue = eg_active_q && eg_data_ok && eg_gap_ok && !ctrl_seq_kill;
  assign eg_seg_end = (eg_m_q[SegIdxW-1:0] == 4'hf) || (eg_m_q == last_pair_q);
  assign eg_pass_end = (eg_m_q == last_pair_q);
  assign eg_lane = eg_m_q[SegIdxW-1:0];
  assign eg_y_next = eg_y_q + RowTagW'(1);

  // Pass kind of the following row
  always_comb begin
    if (eg_y_next < 0) begin
      eg_kind_next = PassPrologue;
    end else if (eg_y_next <= last_row_q) begin
      eg_kind_next = PassMain;
    end else if (eg_y_next <= last_row_q + RowTagW'(3)) begin
      eg_kind_next = PassGauss;
    end else begin
      eg_kind_next = PassPad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_active_q <= 1'b0;
      eg_kind_q   <= PassPrologue;
      eg_y_q      <= '0;
      eg_slot_q   <= '0;
      eg_m_q      <= '0;
      eg_pad_q    <= '0;
      eg_gap_q    <= '0;
    end else if (ctrl_seq_start) begin
      eg_active_q <= 1'b1;
      eg_kind_q   <= PassPrologue;
      eg_y_q      <= -RowTagW'(ctrl_seq_params.radius);
      eg_slot_q   <= '0;
      eg_m_q      <= '0;
      eg_pad_q    <= '0;
      eg_gap_q    <= GapW'(MinPassCycles - 1);
    end else if (ctrl_seq_kill) begin
      eg_active_q <= 1'b0;
    end else begin
      if (eg_issue && (eg_m_q == '0)) begin
        eg_gap_q <= '0;
      end else if (eg_gap_q != GapW'(MinPassCycles - 1)) begin
        eg_gap_q <= eg_gap_q + GapW'(1);
      end
      if (eg_issue) begin
        if (eg_kind_q == PassPad) begin
          eg_pad_q <= eg_pad_q + PadW'(1);
          if (eg_pad_q == PadW'(PadElems - 1)) begin
            eg_active_q <= 1'b0;
          end
        end else if (eg_pass_end) begin
          eg_m_q <= '0;
          eg_y_q <= eg_y_next;
          eg_kind_q <= eg_kind_next;
          if ((eg_y_next == '0) || (eg_slot_q == HSlotW'(HSlots - 1))) begin
            eg_slot_q <= '0;
          end else begin
            eg_slot_q <= eg_slot_q + HSlotW'(1);
          end
        end else begin
          eg_m_q <= eg_m_q + PairW'(1);
        end
      end
    end
  end

  // Element output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_colsum_valid <= 1'b0;
    end else begin
      seq_colsum_valid <= eg_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (eg_issue) begin
      seq_colsum_tag.kind <= eg_kind_q;
      seq_colsum_tag.init <= (eg_kind_q == PassPrologue) && (eg_y_q == -radius_q);
      seq_colsum_tag.sub  <= (eg_kind_q == PassMain) && (eg_y_q != '0);
      seq_colsum_tag.y    <= eg_y_q;
      seq_colsum_tag.slot <= eg_slot_q;
      seq_colsum_tag.m    <= eg_m_q;
      seq_colsum_tag.last <= (eg_kind_q == PassGauss) && (eg_kind_next == PassPad) && eg_pass_end;
      for (int lane = 0; lane < 2; lane++) begin
        seq_colsum_enter[lane]  <= buf_q[buf_rd_slot_q][0][{eg_lane, lane[0]}];
        seq_colsum_centre[lane] <= buf_q[buf_rd_slot_q][1][{eg_lane, lane[0]}];
        seq_colsum_leave[lane]  <= buf_q[buf_rd_slot_q][2][{eg_lane, lane[0]}];
      end
    end
  end

endmodule
