// Template matcher checker

module pxt_matcher_chk
  import pxt_pkg::*;
  import pxt_match_pkg::*;
(
    input logic                          clk,
    // The reset clears the checker's flops and disables its properties
    /* verilator lint_off SYNCASYNCNET */
    input logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                          det_match_valid,
    input logic                          det_match_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the beat kind and the request type are watched
    input pxt_cand_beat_t                det_match_beat,
    input logic                          match_store_req_valid,
    input logic                          match_store_req_ready,
    input pxt_seg_req_t                  match_store_req,
    input logic                          store_match_resp_valid,
    input logic                          match_store_release,
    input logic                          regs_match_tmpl_valid,
    input logic                          match_regs_tmpl_ready,
    input pxt_tmpl_req_t                 regs_match_tmpl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          match_regs_tmpl_rvalid,
    input logic                          match_regs_frame_done,
    input logic                          match_fit_valid,
    input logic                          match_fit_ready,
    input pxt_fit_beat_t                 match_fit_beat,
    input logic                          tag_fifo_ready,
    input logic           [         3:0] tag_fifo_count,
    input logic                          result_fifo_ready,
    input logic                          result_push,
    input logic                          row_fifo_ready,
    input logic                          row_push,
    input logic                          load_start,
    input logic           [  WinAddrW:0] load_req_tag,
    input logic           [    SeqW-1:0] start_count,
    input logic           [    SeqW-1:0] loaded_count,
    input logic           [    SeqW-1:0] mac_count,
    input logic           [    SeqW-1:0] out_count,
    input logic                          win_wr_en,
    input logic           [WinAddrW-1:0] win_wr_addr
);

  localparam int unsigned TallyW = 16;

  logic              req_accept;
  logic              fit_accept;
  logic              cand_accept;
  logic              tmpl_read;
  logic [       3:0] in_flight_q;
  logic              read_open_q;
  logic              fit_open_q;
  logic              in_ion_q;
  logic [TmplRowW:0] next_row_q;
  logic [TallyW-1:0] frames_in_q;
  logic [TallyW-1:0] releases_q;
  logic [TallyW-1:0] frames_out_q;
  logic [ IonCntW:0] ions_q;

  assign req_accept  = match_store_req_valid && match_store_req_ready;
  assign fit_accept  = match_fit_valid && match_fit_ready;
  assign cand_accept = det_match_valid && det_match_ready;
  assign tmpl_read   = regs_match_tmpl_valid && match_regs_tmpl_ready && !regs_match_tmpl_req.write;

  // Handshakes hold until taken
  a_fit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_fit_valid && !match_fit_ready |=> match_fit_valid && $stable(
      match_fit_beat
  ))
  else $error("pxt_matcher_chk: fit beat changed before ready");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_store_req_valid && !match_store_req_ready |=> match_store_req_valid &&
      $stable(
      match_store_req
  ))
  else $error("pxt_matcher_chk: read request changed before ready");

  a_req_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_store_req_valid |-> !match_store_req.x[0])
  else $error("pxt_matcher_chk: read request at an odd x");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        det_match_ready,
        match_store_req_valid,
        match_store_release,
        match_regs_tmpl_ready,
        match_regs_tmpl_rvalid,
        match_regs_frame_done,
        match_fit_valid
      }
  ))
  else $error("pxt_matcher_chk: X on a control output");

  // Internal FIFOs never fill
  a_tag_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_accept |-> tag_fifo_ready)
  else $error("pxt_matcher_chk: read tag FIFO full");

  // The store answers every read four cycles after it is taken, so at most
  // four of the eight tag places are used (proved by pxt_cover_match_tag)
  a_tag_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fifo_count <= 4'd4)
  else $error("pxt_matcher_chk: %0d read tags waiting", tag_fifo_count);

  a_result_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_fifo_ready)
  else $error("pxt_matcher_chk: result FIFO full");

  a_row_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_fifo_ready)
  else $error("pxt_matcher_chk: fit row FIFO full");

  // Every response was asked for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(req_accept) - 4'(store_match_resp_valid);
    end
  end

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_match_resp_valid |-> (in_flight_q != '0) || req_accept)
  else $error("pxt_matcher_chk: response without a request");

  // One answer to a template read, before the next request is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (tmpl_read) begin
      read_open_q <= 1'b1;
    end else if (match_regs_tmpl_rvalid) begin
      read_open_q <= 1'b0;
    end
  end

  a_tmpl_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) match_regs_tmpl_rvalid |-> read_open_q)
  else $error("pxt_matcher_chk: template read data without a read");

  a_tmpl_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_open_q |-> !(regs_match_tmpl_valid && match_regs_tmpl_ready))
  else $error("pxt_matcher_chk: template request taken before the read was answered");

  // Fit stream framing: SOF, whole windows, EOF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_open_q <= 1'b0;
      in_ion_q   <= 1'b0;
      next_row_q <= '0;
      ions_q     <= '0;
    end else if (fit_accept) begin
      case (match_fit_beat.kind)
        BeatSof: begin
          fit_open_q <= 1'b1;
          ions_q     <= '0;
        end
        BeatItem: begin
          in_ion_q   <= !match_fit_beat.row.last;
          next_row_q <= match_fit_beat.row.last ? '0 : next_row_q + 1'b1;
          if (match_fit_beat.row.last) begin
            ions_q <= ions_q + 1'b1;
          end
        end
        default: begin
          fit_open_q <= 1'b0;
        end
      endcase
    end
  end

  a_fit_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_accept && match_fit_beat.kind == BeatSof |-> !fit_open_q)
  else $error("pxt_matcher_chk: SOF beat inside a frame");

  a_fit_item_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_accept && match_fit_beat.kind != BeatSof |-> fit_open_q)
  else $error("pxt_matcher_chk: row or EOF beat outside a frame");

  a_fit_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_accept && match_fit_beat.kind == BeatItem |->
      ({1'b0, match_fit_beat.row.row} == next_row_q))
  else $error("pxt_matcher_chk: window rows out of order");

  a_fit_whole_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_accept && match_fit_beat.kind == BeatEof |-> !in_ion_q)
  else $error("pxt_matcher_chk: EOF beat inside a window");

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the decoded size is checked
  pxt_match_geom_t ion_geom;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ion_geom = match_geom(match_fit_beat.ctx.cfg.tmpl_size[match_fit_beat.ion.species]);

  a_fit_row_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_accept && match_fit_beat.kind == BeatItem && match_fit_beat.row.last |->
      ({1'b0, match_fit_beat.row.row} + 1'b1 == {1'b0, ion_geom.size}))
  else $error("pxt_matcher_chk: window of the wrong size");

  a_ion_cap :
  assert property (@(posedge clk) disable iff (!rst_n) ions_q <= (IonCntW + 1)'(MaxIons))
  else $error("pxt_matcher_chk: more than 64 ions in a frame");

  a_fit_pix_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_fit_valid && match_fit_beat.kind == BeatItem |->
      ((match_fit_beat.row.pix[0] == '0 || match_fit_beat.row.valid[0]) &&
       (match_fit_beat.row.pix[8] == '0 || match_fit_beat.row.valid[8])))
  else $error("pxt_matcher_chk: invalid window pixel not zero");

  // One release and one EOF beat per frame taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_in_q  <= '0;
      releases_q   <= '0;
      frames_out_q <= '0;
    end else begin
      if (cand_accept && det_match_beat.kind == BeatSof) begin
        frames_in_q <= frames_in_q + 1'b1;
      end
      if (match_store_release) begin
        releases_q <= releases_q + 1'b1;
      end
      if (match_regs_frame_done) begin
        frames_out_q <= frames_out_q + 1'b1;
      end
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_store_release |-> releases_q < frames_in_q)
  else $error("pxt_matcher_chk: bank released twice for one frame");

  a_done_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_regs_frame_done |-> frames_out_q < releases_q)
  else $error("pxt_matcher_chk: frame done before its bank was released");

  a_done_is_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_regs_frame_done |-> fit_accept && match_fit_beat.kind == BeatEof)
  else $error("pxt_matcher_chk: frame done without the EOF beat");

  // Formal properties
  logic [SeqW-1:0] slot_held;
  logic [SeqW-1:0] slot_loaded;
  logic [SeqW-1:0] slot_matched;
  logic [SeqW-1:0] out_count_q;

  assign slot_held    = start_count - out_count;
  assign slot_loaded  = loaded_count - out_count;
  assign slot_matched = mac_count - out_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count;
    end
  end

  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_held) <= NumSlots && 32'(slot_loaded) <= 32'(slot_held) + 1 &&
      32'(slot_loaded) <= NumSlots)
  else $error("pxt_matcher_chk %m: %0d windows held, %0d loaded", slot_held, slot_loaded);

  a_slots_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_matched <= slot_loaded && slot_matched <= slot_held &&
      (out_count == out_count_q || (out_count == out_count_q + 1'b1 && start_count != out_count_q)))
  else $error("pxt_matcher_chk %m: window matched or sent before it was loaded");

  a_slot_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_wr_en |-> win_wr_addr[WinAddrW-1:WinRowW] == loaded_count[SlotW-1:0] &&
      32'(slot_loaded) < NumSlots)
  else
    $error(
        "pxt_matcher_chk %m: window row written into slot %0d, held by an earlier window",
        win_wr_addr[WinAddrW-1:WinRowW]
    );

  // Slot field of a row read tag
  logic [SlotW-1:0] load_req_slot;

  assign load_req_slot = load_req_tag[WinAddrW-:SlotW];

  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> 32'(slot_held) < NumSlots)
  else $error("pxt_matcher_chk %m: window load started with %0d windows held", slot_held);

  a_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_accept |-> 32'(slot_held) < NumSlots && load_req_slot == start_count[SlotW-1:0])
  else
    $error(
        "pxt_matcher_chk %m: row read tagged with slot %0d, window %0d is loading",
        load_req_slot,
        start_count
    );

endmodule
