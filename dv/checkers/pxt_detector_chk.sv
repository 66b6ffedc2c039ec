// Detector checker

module pxt_detector_chk
  import pxt_pkg::*;
  import pxt_det_pkg::*;
(
    input logic                         clk,
    // The reset clears the checker's flops and disables its properties
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                         ingest_det_ctx_valid,
    input logic                         ingest_det_ctx_ready,
    input logic           [  BankW-1:0] ingest_det_ctx_bank,
    input logic                         det_store_req_valid,
    input logic                         det_store_req_ready,
    input pxt_seg_req_t                 det_store_req,
    input logic                         store_det_resp_valid,
    input logic                         det_store_release,
    input logic           [  BankW-1:0] det_store_release_bank,
    input logic                         det_match_valid,
    input logic                         det_match_ready,
    input pxt_cand_beat_t               det_match_beat,
    input logic           [BufCntW-1:0] seq_ctrl_used
);

  localparam int unsigned TallyW = 16;

  logic              req_accept;
  logic              ctx_accept;
  logic              beat_accept;
  logic [ BufCntW:0] in_flight_q;
  logic [TallyW-1:0] frames_q;
  logic [TallyW-1:0] releases_q;
  logic [ BankW-1:0] bank_q;
  logic              in_frame_q;
  logic              have_item_q;
  logic [    XW-1:0] last_x_q;
  logic [    YW-1:0] last_y_q;
  logic [CandCntW:0] items_q;
  logic [    XW-1:0] cand_x;
  logic [    YW-1:0] cand_y;

  assign req_accept  = det_store_req_valid && det_store_req_ready;
  assign ctx_accept  = ingest_det_ctx_valid && ingest_det_ctx_ready;
  assign beat_accept = det_match_valid && det_match_ready;
  assign cand_x      = det_match_beat.cand.x;
  assign cand_y      = det_match_beat.cand.y;

  // Handshakes hold until taken
  a_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_match_valid && !det_match_ready |=> det_match_valid && $stable(
      det_match_beat
  ))
  else $error("pxt_detector_chk: output beat changed before ready");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_store_req_valid && !det_store_req_ready |=> det_store_req_valid && $stable(
      det_store_req
  ))
  else $error("pxt_detector_chk: read request changed before ready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ingest_det_ctx_ready, det_store_req_valid, det_store_release, det_match_valid}
  ))
  else $error("pxt_detector_chk: X on a control output");

  // Responses in flight never exceed the segment buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + (BufCntW + 1)'(req_accept) - (BufCntW + 1)'(store_det_resp_valid);
    end
  end

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) store_det_resp_valid |-> (in_flight_q != '0))
  else $error("pxt_detector_chk: response with no read in flight");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_flight_q <= (BufCntW + 1)'(seq_ctrl_used)) && (seq_ctrl_used <= BufCntW'(BufSegs)))
  else
    $error(
        "pxt_detector_chk: %0d reads in flight, %0d buffer entries taken",
        in_flight_q,
        seq_ctrl_used
    );

  // One release per frame, for the frame's bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q   <= '0;
      releases_q <= '0;
      bank_q     <= '0;
    end else begin
      if (ctx_accept) begin
        frames_q <= frames_q + TallyW'(1);
        bank_q   <= ingest_det_ctx_bank;
      end
      if (det_store_release) begin
        releases_q <= releases_q + TallyW'(1);
      end
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_store_release |-> (releases_q + TallyW'(1) == frames_q) &&
      (det_store_release_bank == bank_q))
  else
    $error(
        "pxt_detector_chk: release %0d of bank %0d, %0d frames started",
        releases_q + 1,
        det_store_release_bank,
        frames_q
    );

  a_start_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_accept |-> (releases_q + TallyW'(det_store_release) == frames_q))
  else $error("pxt_detector_chk: frame started before the last one released its bank");

  // Frame structure and raster order of the candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q  <= 1'b0;
      have_item_q <= 1'b0;
      last_x_q    <= '0;
      last_y_q    <= '0;
      items_q     <= '0;
    end else if (beat_accept) begin
      case (det_match_beat.kind)
        BeatSof: begin
          in_frame_q  <= 1'b1;
          have_item_q <= 1'b0;
          items_q     <= '0;
        end
        BeatItem: begin
          have_item_q <= 1'b1;
          last_x_q    <= cand_x;
          last_y_q    <= cand_y;
          items_q     <= items_q + (CandCntW + 1)'(1);
        end
        default: begin
          in_frame_q <= 1'b0;
        end
      endcase
    end
  end

  a_beat_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept |-> (det_match_beat.kind == BeatSof) ? !in_frame_q :
                      ((det_match_beat.kind == BeatItem) || (det_match_beat.kind == BeatEof)) &&
                      in_frame_q)
  else $error("pxt_detector_chk: beat kind %0d out of order", det_match_beat.kind);

  a_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept && (det_match_beat.kind == BeatItem) && have_item_q |->
      (cand_y > last_y_q) || ((cand_y == last_y_q) && (cand_x > last_x_q)))
  else
    $error(
        "pxt_detector_chk: candidate (%0d, %0d) after (%0d, %0d)",
        cand_x,
        cand_y,
        last_x_q,
        last_y_q
    );

  a_max_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_accept && (det_match_beat.kind == BeatItem) |-> (items_q < (CandCntW + 1)'(MaxCands)))
  else $error("pxt_detector_chk: more than %0d candidates in a frame", MaxCands);

endmodule
