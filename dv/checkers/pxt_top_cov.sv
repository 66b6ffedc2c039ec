// Top-level cover points

module pxt_top_cov
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        s_axis_pix_tvalid,
    input logic        s_axis_pix_tready,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [ 1:0] m_axi_rresp,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        m_axis_res_tvalid,
    input logic        m_axis_res_tready,

    input pxt_cfg_t                           regs_ingest_cfg,
    input logic                               regs_ingest_commit_pending,
    input logic                               ingest_regs_capture,
    input logic                               ingest_regs_frame_active,
    input logic                               ingest_regs_frame_start,
    input logic                               ingest_store_wr_valid,
    input pxt_pix_wr_t                        ingest_store_wr,
    input logic          [NumAbortCauses-1:0] ingest_count_abort_cause,
    input logic                               match_fit_valid,
    input logic                               match_fit_ready,
    input pxt_fit_beat_t                      match_fit_beat,
    input logic                               fit_track_valid,
    input logic                               fit_track_ready,
    input pxt_ion_beat_t                      fit_track_beat,
    input logic                               state_result_rec_valid,
    input logic                               state_result_rec_ready,
    input pxt_rec_word_t                      state_result_rec,
    input logic                               track_result_event_valid,
    input pxt_event_t                         track_result_event,
    input logic                               perm_result_event_valid,
    input pxt_event_t                         perm_result_event,
    input logic                               state_result_report_valid,
    input logic                               result_count_state_dropped
);

  localparam int unsigned TmplWordsBase = 16'h1000;
  localparam int unsigned TmplWordsEnd = 16'h1FFF;
  localparam int unsigned History = 8;
  localparam int unsigned ReorderWindow = 6;
  localparam int unsigned ModeWindow = 3;
  localparam int unsigned FlagMode = 56;
  localparam int unsigned FlagReorder = 56;
  localparam int unsigned SpeciesLsb = 38;
  localparam int unsigned FlagCoasting = 41;
  localparam int unsigned FlagEmpty = 46;
  localparam int unsigned RecIonsLsb = 32;

  typedef logic [PosW-1:0] pos_t;

  // Entries of the record on the record stream
  logic [           7:0]                rec_word;
  pos_t                                 rec_x            [MaxIons];
  pos_t                                 rec_y            [MaxIons];
  logic [  SpeciesW-1:0]                rec_species      [MaxIons];
  logic [   MaxIons-1:0]                rec_held;
  logic [   MaxIons-1:0]                rec_coasting;
  // Set for a record of 2D or rotating mode
  logic                                 rec_mode;
  logic                                 rec_done;
  logic [ FrameNumW-1:0]                rec_frame;
  logic                                 rec_reorder;
  logic [MaxSpecies-1:0][PsfWidthW-1:0] psf_width;

  // Close pairs of the last records
  logic [   History-1:0]                close_history;
  logic [ FrameNumW-1:0]                close_frame      [History];
  logic                                 zigzag_close_hit;

  // Tell whether two entries lie within one PSF width along the chain
  function automatic logic close_along_chain(input int a, input int b);
    int unsigned gap;
    int unsigned reach;
    logic [PsfWidthW-1:0] width_a;
    logic [PsfWidthW-1:0] width_b;
    width_a = psf_width[rec_species[a]];
    width_b = psf_width[rec_species[b]];
    gap     = (rec_x[a] > rec_x[b]) ? 32'(rec_x[a] - rec_x[b]) : 32'(rec_x[b] - rec_x[a]);
    reach   = 32'(width_a > width_b ? width_a : width_b) << 4;
    return gap < reach;
  endfunction

  // Tell whether any two held entries of the record are close
  function automatic logic record_close_pair();
    logic found;
    found = 1'b0;
    for (int a = 0; a < int'(MaxIons); a++) begin
      for (int b = a + 1; b < int'(MaxIons); b++) begin
        if (rec_held[a] && rec_held[b] && close_along_chain(a, b)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // Tell whether the held entries sit on both sides of the axis, at least two
  // on each side and spread by more than the narrowest PSF width
  function automatic logic zigzag_shape();
    pos_t                        low;
    pos_t                        high;
    int unsigned                 middle;
    int unsigned                 above;
    int unsigned                 below;
    logic        [PsfWidthW-1:0] width;
    low   = '1;
    high  = '0;
    above = 0;
    below = 0;
    width = '1;
    for (int k = 0; k < int'(MaxIons); k++) begin
      if (rec_held[k]) begin
        low   = (rec_y[k] < low) ? rec_y[k] : low;
        high  = (rec_y[k] > high) ? rec_y[k] : high;
        width = (psf_width[rec_species[k]] < width) ? psf_width[rec_species[k]] : width;
      end
    end
    middle = (32'(low) + 32'(high)) / 2;
    for (int k = 0; k < int'(MaxIons); k++) begin
      if (rec_held[k]) begin
        above += (32'(rec_y[k]) > middle) ? 1 : 0;
        below += (32'(rec_y[k]) < middle) ? 1 : 0;
      end
    end
    return high > low && 32'(high - low) > (32'(width) << 4) && above >= 2 && below >= 2;
  endfunction

  // Tell whether a reorder of this frame follows a close pair within six frames
  function automatic logic close_before(input logic [FrameNumW-1:0] frame);
    logic found;
    found = 1'b0;
    for (int k = 0; k < int'(History); k++) begin
      if (close_history[k] && frame - close_frame[k] <= FrameNumW'(ReorderWindow)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic perm_reorder;
  assign perm_reorder = perm_result_event_valid && perm_result_event.kind == EvReorder;

  // Ion at the window edge with a clipped template
  logic [  TmplSizeW-1:0] edge_size;
  logic [  TmplSizeW-1:0] edge_half;
  logic [MaxTmplSize-1:0] edge_mask;
  logic                   edge_near;
  logic                   edge_row_clipped;

  assign edge_size = match_fit_beat.ctx.cfg.tmpl_size[match_fit_beat.ion.species];
  assign edge_half = edge_size >> 1;
  assign edge_mask = MaxTmplSize'((1 << edge_size) - 1);
  assign edge_near = 32'(match_fit_beat.ion.x) < 32'(edge_half)
      || 32'(match_fit_beat.ion.y) < 32'(edge_half)
      || 32'(match_fit_beat.ion.x) + 32'(edge_half) >= 32'(match_fit_beat.ctx.cfg.win_width)
      || 32'(match_fit_beat.ion.y) + 32'(edge_half) >= 32'(match_fit_beat.ctx.cfg.win_height);
  assign edge_row_clipped = match_fit_valid && match_fit_ready && match_fit_beat.kind == BeatItem
      && edge_near && (match_fit_beat.row.valid & edge_mask) != edge_mask;

  // Dark ion coasting beside a neighbour that is then lost
  logic        [MaxIons-1:0] shared_coast;
  logic        [IonIdxW-1:0] lost_site;
  logic                      lost_event;
  logic                      lost_beside_dark;
  int unsigned               entry;
  logic        [IonCntW-1:0] rec_ions;

  assign lost_event = track_result_event_valid && track_result_event.kind == EvIonLost;
  assign lost_site = track_result_event.payload[IonIdxW-1:0];
  assign lost_beside_dark = lost_event && shared_coast[lost_site];
  assign entry = (32'(rec_word) - 4) / 2;

  // Collect the entries of each record. In the cycle after its last word, look for close
  // pairs and the zig-zag shape, and mark the sites that coast beside a
  // coasting neighbour since the last declared reorder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_word         <= '0;
      rec_done         <= 1'b0;
      rec_frame        <= '0;
      rec_held         <= '0;
      rec_coasting     <= '0;
      rec_mode         <= 1'b0;
      rec_reorder      <= 1'b0;
      rec_ions         <= '0;
      psf_width        <= '0;
      close_history    <= '0;
      zigzag_close_hit <= 1'b0;
      shared_coast     <= '0;
      for (int k = 0; k < int'(History); k++) begin
        close_frame[k] <= '0;
      end
    end else begin
      zigzag_close_hit <= 1'b0;
      if (fit_track_valid && fit_track_ready && fit_track_beat.kind == BeatSof) begin
        psf_width <= fit_track_beat.ctx.cfg.psf_width;
      end
      if (state_result_rec_valid && state_result_rec_ready) begin
        rec_word <= state_result_rec.last ? 8'd0 : rec_word + 8'd1;
        if (rec_word == 8'd0) begin
          rec_mode <= |state_result_rec.data[FlagMode+1:FlagMode];
          rec_ions <= state_result_rec.data[RecIonsLsb+:IonCntW];
        end
        if (rec_word == 8'd2) begin
          rec_reorder <= state_result_rec.data[FlagReorder];
        end
        // Stop at the motion words behind the entries
        if (rec_word >= 8'd4 && entry < MaxIons && entry < 32'(rec_ions)) begin
          if (!rec_word[0]) begin
            rec_x[entry] <= state_result_rec.data[PosW-1:0];
            rec_y[entry] <= state_result_rec.data[32+:PosW];
          end else begin
            rec_species[entry]  <= state_result_rec.data[SpeciesLsb+:SpeciesW];
            rec_held[entry]     <= !state_result_rec.data[FlagEmpty];
            rec_coasting[entry] <= state_result_rec.data[FlagCoasting];
          end
        end
      end
      rec_done <= state_result_rec_valid && state_result_rec_ready && state_result_rec.last;
      if (state_result_rec_valid && state_result_rec_ready && state_result_rec.last) begin
        rec_frame <= state_result_rec.frame_num;
      end
      if (rec_done) begin
        close_history  <= {close_history[History-2:0], record_close_pair()};
        close_frame[0] <= rec_frame;
        for (int k = 1; k < int'(History); k++) begin
          close_frame[k] <= close_frame[k-1];
        end
        zigzag_close_hit <= !rec_mode && record_close_pair() && zigzag_shape();
        if (rec_reorder) begin
          shared_coast <= '0;
        end else begin
          shared_coast <= shared_coast | (rec_coasting & ((rec_coasting << 1) | (rec_coasting >> 1)));
        end
        rec_held     <= '0;
        rec_coasting <= '0;
      end
      if (lost_event) begin
        shared_coast[lost_site] <= 1'b0;
      end
    end
  end

  // Mode change committed while a frame is in flight
  logic            commit_in_frame;
  pxt_mode_e       mode_before;
  logic      [1:0] mode_wait;
  logic            mode_changed_in_flight;

  assign mode_changed_in_flight = mode_wait != 0 && commit_in_frame && regs_ingest_cfg.mode != mode_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_in_frame <= 1'b0;
      mode_before     <= ModeLinear;
      mode_wait       <= '0;
    end else begin
      if (regs_ingest_commit_pending && ingest_regs_frame_active) begin
        commit_in_frame <= 1'b1;
      end
      if (ingest_regs_capture) begin
        mode_before <= regs_ingest_cfg.mode;
        mode_wait   <= 2'(ModeWindow);
      end else if (mode_wait != 0) begin
        mode_wait <= mode_wait - 2'd1;
        if (mode_wait == 2'd1) begin
          commit_in_frame <= 1'b0;
        end
      end
    end
  end

  // Malformed frame under backpressure on any port
  logic backpressure;
  logic backpressure_in_frame;

  assign backpressure = (s_axis_pix_tvalid && !s_axis_pix_tready)
      || (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready)
      || (m_axis_res_tvalid && !m_axis_res_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backpressure_in_frame <= 1'b0;
    end else if (ingest_regs_frame_start) begin
      backpressure_in_frame <= backpressure;
    end else if (backpressure) begin
      backpressure_in_frame <= 1'b1;
    end
  end

  // Template write refused while its set is in use
  logic [15:0] tmpl_offset;
  logic        tmpl_mapped;
  logic        tmpl_refused;

  assign tmpl_offset = paddr - 16'(TmplWordsBase);
  assign tmpl_mapped = 32'(paddr) >= TmplWordsBase && 32'(paddr) <= TmplWordsEnd
      && tmpl_offset[9:6] < 4'd9 && tmpl_offset[5:2] < 4'd9 && tmpl_offset[1:0] == 2'd0;
  assign tmpl_refused = psel && penable && pready && pwrite && pstrb == 4'hF && tmpl_mapped && pslverr;

  // Requirement corner cases
  c_close_pair_swap :
  cover property (@(posedge clk) disable iff (!rst_n) perm_reorder && close_before(
      perm_result_event.frame_num
  ));

  c_close_pair_zigzag :
  cover property (@(posedge clk) disable iff (!rst_n) zigzag_close_hit);

  c_edge_clipped_template :
  cover property (@(posedge clk) disable iff (!rst_n) edge_row_clipped);

  c_saturated_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingest_store_wr_valid && ingest_store_wr.data == PixW'(16'h7FFF));

  c_dark_coast_neighbour_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost_beside_dark);

  c_mode_change_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) mode_changed_in_flight);

  c_state_report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) result_count_state_dropped);

  c_state_report_under_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_result_report_valid && m_axis_res_tvalid && !m_axis_res_tready);

  c_malformed_under_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingest_count_abort_cause != '0 && (backpressure_in_frame || backpressure));

  // Hard cases of the design
  c_axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  c_tmpl_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tmpl_refused);

  c_reorder_held_in_search :
  cover property (@(posedge clk) disable iff (!rst_n)
    perm_reorder && perm_result_event.merged != '0);

endmodule
