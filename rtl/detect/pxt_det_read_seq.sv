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
  logic request_active_q;
  logic signed [RowTagW-1:0] request_y_q;
  logic [SegIdxW-1:0] request_seg_q;
  logic [1:0] request_role_q;
  logic request_valid_q;
  pxt_seg_req_t request_q;
  logic [BufCntW-1:0] used_q;
  logic [BufCntW-1:0] outstanding_q;
  logic request_accept;
  logic request_load;
  logic request_final;
  logic signed [SumRowW-1:0] row_enter;
  logic signed [SumRowW-1:0] row_leave;
  logic [RowTagW-1:0] row_pick;

  // Segment buffer
  logic [BufTriples-1:0][2:0][SegPixels-1:0][PixW-1:0] buf_q;
  logic buf_write_slot_q;
  logic [1:0] buf_write_role_q;
  logic buf_read_slot_q;
  logic [1:0] buf_full_q;
  logic [SegPixels-1:0][PixW-1:0] resp_pix_masked;
  logic buf_fill;
  logic buf_free;

  // Element generator
  logic element_active_q;
  pxt_det_pass_e element_kind_q;
  pxt_det_pass_e element_kind_next;
  logic signed [RowTagW-1:0] element_y_q;
  logic signed [RowTagW-1:0] element_y_next;
  logic [HSlotW-1:0] element_slot_q;
  logic [PairW-1:0] element_m_q;
  logic [PadW-1:0] element_pad_q;
  logic [GapW-1:0] element_gap_q;
  logic element_reading;
  logic element_data_ok;
  logic element_gap_ok;
  logic short_row;
  logic element_issue;
  logic element_seg_end;
  logic element_pass_end;
  logic [SegIdxW-1:0] element_lane;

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
      last_seg_q  <= SegIdxW'((ctrl_seq_params.width - WidthW'(1)) >> SegAddrW);
      last_row_q  <= RowTagW'(ctrl_seq_params.height) - RowTagW'(1);
      radius_q    <= RowTagW'(ctrl_seq_params.radius);
    end
  end

  // Pick the row of the next request
  assign row_enter = SumRowW'(request_y_q) + SumRowW'(radius_q);
  assign row_leave = SumRowW'(request_y_q) - SumRowW'(radius_q) - SumRowW'(1);

  always_comb begin
    case (request_role_q)
      RoleEnter: row_pick = (row_enter > SumRowW'(last_row_q)) ? last_row_q : RowTagW'(row_enter);
      RoleCentre: row_pick = (request_y_q < 0) ? '0 : request_y_q;
      default: row_pick = (row_leave < 0) ? '0 : RowTagW'(row_leave);
    endcase
  end

  assign request_accept = request_valid_q && det_store_req_ready;
  assign request_load = request_active_q && (!request_valid_q || det_store_req_ready) &&
      (used_q < BufCntW'(BufSegs));
  assign request_final = (request_y_q == last_row_q) && (request_seg_q == last_seg_q) &&
      (request_role_q == RoleLeave);

  // Walk rows, segments and the three row roles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_active_q <= 1'b0;
      request_y_q      <= '0;
      request_seg_q    <= '0;
      request_role_q   <= '0;
    end else if (ctrl_seq_start) begin
      request_active_q <= 1'b1;
      request_y_q      <= -RowTagW'(ctrl_seq_params.radius);
      request_seg_q    <= '0;
      request_role_q   <= '0;
    end else if (ctrl_seq_kill) begin
      request_active_q <= 1'b0;
    end else if (request_load) begin
      if (request_final) begin
        request_active_q <= 1'b0;
      end
      if (request_role_q != RoleLeave) begin
        request_role_q <= request_role_q + 2'd1;
      end else begin
        request_role_q <= RoleEnter;
        if (request_seg_q != last_seg_q) begin
          request_seg_q <= request_seg_q + SegIdxW'(1);
        end else begin
          request_seg_q <= '0;
          request_y_q   <= request_y_q + RowTagW'(1);
        end
      end
    end
  end

  // Hold each request until the store takes it, also across a kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else if (request_load && !ctrl_seq_kill && !ctrl_seq_start) begin
      request_valid_q <= 1'b1;
      request_q.bank  <= ctrl_seq_bank;
      request_q.row   <= ReadYW'(row_pick);
      request_q.x     <= ReadXW'({request_seg_q, SegAddrW'(0)});
    end else if (request_accept) begin
      request_valid_q <= 1'b0;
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
        used_q <= used_q + BufCntW'(request_load && !ctrl_seq_kill) - (buf_free ? BufCntW'(3) : '0);
      end
      outstanding_q <= outstanding_q + BufCntW'(request_accept) - BufCntW'(store_det_resp_valid);
    end
  end

  assign det_store_req_valid = request_valid_q;
  assign det_store_req       = request_q;
  assign seq_ctrl_drained    = !request_valid_q && (outstanding_q == '0);
  assign seq_ctrl_reads_done = !request_active_q && seq_ctrl_drained;
  assign seq_ctrl_used       = used_q;

  // Zero lanes outside the window
  always_comb begin
    for (int lane = 0; lane < SegPixels; lane++) begin
      resp_pix_masked[lane] = store_det_resp.pix_valid[lane] ? store_det_resp.pix[lane] : '0;
    end
  end

  assign buf_fill = store_det_resp_valid && (buf_write_role_q == RoleLeave);
  assign buf_free = element_issue && element_reading && element_seg_end;

  // Store responses in arrival order
  always_ff @(posedge clk) begin
    if (store_det_resp_valid) begin
      buf_q[buf_write_slot_q][buf_write_role_q] <= resp_pix_masked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_write_slot_q <= 1'b0;
      buf_write_role_q  <= '0;
      buf_read_slot_q <= 1'b0;
      buf_full_q    <= '0;
    end else if (ctrl_seq_start) begin
      buf_write_slot_q <= 1'b0;
      buf_write_role_q  <= '0;
      buf_read_slot_q <= 1'b0;
      buf_full_q    <= '0;
    end else begin
      if (store_det_resp_valid) begin
        if (buf_write_role_q == RoleLeave) begin
          buf_write_role_q <= RoleEnter;
          buf_write_slot_q <= !buf_write_slot_q;
        end else begin
          buf_write_role_q <= buf_write_role_q + 2'd1;
        end
      end
      if (buf_free) begin
        buf_read_slot_q <= !buf_read_slot_q;
      end
      buf_full_q <= buf_full_q + 2'(buf_fill) - 2'(buf_free);
    end
  end

  // Issue one pair a cycle
  assign element_reading = (element_kind_q == PassPrologue) || (element_kind_q == PassMain);
  assign element_data_ok = !element_reading || (buf_full_q != '0);
  assign short_row = last_pair_q < PairW'(MinPassCycles - 1);
  assign element_gap_ok   = (element_m_q != '0) || ((element_kind_q == PassPad) && !short_row) ||
      (element_gap_q >= GapW'(MinPassCycles - 1));
  assign element_issue = element_active_q && element_data_ok && element_gap_ok && !ctrl_seq_kill;
  assign element_seg_end = (element_m_q[SegIdxW-1:0] == '1) || (element_m_q == last_pair_q);
  assign element_pass_end = (element_m_q == last_pair_q);
  assign element_lane = element_m_q[SegIdxW-1:0];
  assign element_y_next = element_y_q + RowTagW'(1);

  // Pass kind of the following row
  always_comb begin
    if (element_y_next < 0) begin
      element_kind_next = PassPrologue;
    end else if (element_y_next <= last_row_q) begin
      element_kind_next = PassMain;
    end else if (element_y_next <= last_row_q + RowTagW'(GaussRadius)) begin
      element_kind_next = PassGauss;
    end else begin
      element_kind_next = PassPad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_active_q <= 1'b0;
      element_kind_q   <= PassPrologue;
      element_y_q      <= '0;
      element_slot_q   <= '0;
      element_m_q      <= '0;
      element_pad_q    <= '0;
      element_gap_q    <= '0;
    end else if (ctrl_seq_start) begin
      element_active_q <= 1'b1;
      element_kind_q   <= PassPrologue;
      element_y_q      <= -RowTagW'(ctrl_seq_params.radius);
      element_slot_q   <= '0;
      element_m_q      <= '0;
      element_pad_q    <= '0;
      element_gap_q    <= GapW'(MinPassCycles - 1);
    end else if (ctrl_seq_kill) begin
      element_active_q <= 1'b0;
    end else begin
      if (element_issue && (element_m_q == '0)) begin
        element_gap_q <= '0;
      end else if (element_gap_q != GapW'(MinPassCycles - 1)) begin
        element_gap_q <= element_gap_q + GapW'(1);
      end
      if (element_issue) begin
        if (element_kind_q == PassPad) begin
          element_pad_q <= element_pad_q + PadW'(1);
          if (element_pad_q == PadW'(PadElems - 1)) begin
            element_active_q <= 1'b0;
          end
        end else if (element_pass_end) begin
          element_m_q <= '0;
          element_y_q <= element_y_next;
          element_kind_q <= element_kind_next;
          if ((element_y_next == '0) || (element_slot_q == HSlotW'(HSlots - 1))) begin
            element_slot_q <= '0;
          end else begin
            element_slot_q <= element_slot_q + HSlotW'(1);
          end
        end else begin
          element_m_q <= element_m_q + PairW'(1);
        end
      end
    end
  end

  // Element output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_colsum_valid <= 1'b0;
    end else begin
      seq_colsum_valid <= element_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (element_issue) begin
      seq_colsum_tag.kind <= element_kind_q;
      seq_colsum_tag.init <= (element_kind_q == PassPrologue) && (element_y_q == -radius_q);
      seq_colsum_tag.sub <= (element_kind_q == PassMain) && (element_y_q != '0);
      seq_colsum_tag.y <= element_y_q;
      seq_colsum_tag.slot <= element_slot_q;
      seq_colsum_tag.m <= element_m_q;
      seq_colsum_tag.last <= (element_kind_q == PassGauss) && (element_kind_next == PassPad) &&
          element_pass_end;
      for (int lane = 0; lane < 2; lane++) begin
        seq_colsum_enter[lane]  <= buf_q[buf_read_slot_q][RoleEnter][{element_lane, lane[0]}];
        seq_colsum_centre[lane] <= buf_q[buf_read_slot_q][RoleCentre][{element_lane, lane[0]}];
        seq_colsum_leave[lane]  <= buf_q[buf_read_slot_q][RoleLeave][{element_lane, lane[0]}];
      end
    end
  end

endmodule
