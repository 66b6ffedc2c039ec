// State discriminator

module pxt_state
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ingest_state_ctx_take,
    // Only the number, bank and window of the context and the state fields of
    // the live set are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_frame_ctx_t                   ingest_state_ctx,
    input  pxt_live_t                        regs_state_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pxt_bank_state_t   [NumBanks-1:0] store_state_bank_state,
    output logic                             state_store_req_valid,
    input  logic                             state_store_req_ready,
    output pxt_seg_req_t                     state_store_req,
    input  logic                             store_state_resp_valid,
    input  pxt_seg_resp_t                    store_state_resp,
    output logic                             state_store_release,
    output logic              [   BankW-1:0] state_store_release_bank,
    input  logic                             track_state_job_valid,
    output logic                             track_state_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_state_job_t                   track_state_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             track_state_site_valid,
    output logic                             track_state_site_ready,
    input  pxt_state_site_t                  track_state_site,
    input  logic                             track_state_rec_valid,
    output logic                             track_state_rec_ready,
    input  pxt_rec_word_t                    track_state_rec,
    output logic                             state_result_rec_valid,
    input  logic                             state_result_rec_ready,
    output pxt_rec_word_t                    state_result_rec,
    output logic                             state_result_report_valid,
    output pxt_state_report_t                state_result_report,
    input  logic                             regs_state_level_req,
    input  logic              [ IonIdxW+1:0] regs_state_level_addr,
    output logic                             state_regs_level_ack,
    output logic              [ApbDataW-1:0] state_regs_level_data
);

  localparam int unsigned ReportBits = StateMaxEvents * StateTracksPerEvent * 2;
  localparam int unsigned ReportTrackBits = StateTracksPerEvent * 2;
  localparam int unsigned ClassW = $bits(pxt_state_fields_t);

  typedef enum logic [3:0] {
    FrIdle,
    FrRead,
    FrRelease,
    FrClassify,
    FrReport,
    FrJob,
    FrSites,
    FrRemap
  } frame_state_e;

  // Track result carried beside the level pipeline
  typedef struct packed {
    logic [TrackW-1:0]                track;
    logic                             discriminated;
    logic signed [StateRecCountW-1:0] count;
    logic                             clipped;
    logic                             saturated;
    pxt_state_key_t                   key;
  } class_side_t;

  frame_state_e                            state_q;
  pxt_state_frame_t                        frame_q;
  pxt_state_frame_t                        frame_read;
  logic                 [  MaxSpecies-1:0] disc_enable;
  logic                                    start_q;
  logic                                    aborted_q;

  // Context queue
  pxt_state_ctx_t                          ctx_in;
  pxt_state_ctx_t                          ctx_head;
  logic                                    ctx_valid;
  logic                                    ctx_pop;
  // The detector takes at most one frame a bank, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    ctx_room;
  logic                 [             1:0] ctx_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bound job
  pxt_mode_e                               job_mode_q;
  logic                 [     IonCntW-1:0] job_ion_count_q;
  logic                                    job_clear_next_q;
  logic                 [     OriginW-1:0] job_x0_q;
  logic                 [     OriginW-1:0] job_y0_q;
  logic                 [     IonCntW-1:0] job_sites_q;
  logic                 [     IonCntW-1:0] new_sites_q;
  logic                 [   FrameNumW-1:0] new_frame_num_q;
  logic                                    level_copy_q;

  // Tables
  logic                                    site_rd_en;
  logic                 [      TrackW-1:0] site_rd_addr;
  pxt_state_track_t                        site_rd_data;
  logic                                    site_wr_en;
  logic                 [      TrackW-1:0] site_wr_addr;
  pxt_state_track_t                        site_wr_data;
  logic                                    read_track_en;
  logic                 [      TrackW-1:0] read_track_addr;
  logic                                    sum_wr_en;
  logic                 [      TrackW-1:0] sum_wr_addr;
  pxt_state_sum_t                          sum_wr_data;
  logic                                    sum_rd_en;
  pxt_state_sum_t                          sum_rd_data;
  logic                                    level_rd_en;
  logic                 [  LevelAddrW-1:0] level_rd_addr;
  pxt_state_levels_t                       level_rd_data;
  logic                                    level_wr_en;
  logic                 [  LevelAddrW-1:0] level_wr_addr;
  pxt_state_levels_t                       level_wr_data;
  logic                                    window_rd_en;
  logic                 [  LevelAddrW-1:0] window_rd_addr;
  logic                                    class_wr_en;
  logic                 [      TrackW-1:0] class_wr_addr;
  pxt_state_fields_t                       class_wr_data;
  logic                                    class_rd_en;
  pxt_state_fields_t                       class_rd_data;

  // Reader
  logic                                    read_busy;
  logic                                    bank_complete;
  logic                                    bank_aborted;

  // Classification
  logic                 [     IonCntW-1:0] class_next_q;
  logic                                    class_issue;
  logic                                    class_valid_c1;
  logic                 [      TrackW-1:0] class_track_c1;
  logic                                    level_in_valid;
  pxt_state_level_in_t                     level_in;
  logic                                    level_out_valid;
  pxt_state_level_out_t                    level_out;
  class_side_t                             side_c1;
  class_side_t                             side_q          [LevelLatency];
  class_side_t                             side_out;
  logic                 [LevelLatency-1:0] side_valid_q;
  logic                 [  ReportBits-1:0] report_bits_q;

  // Remap
  logic                                    site_fire;
  logic                                    site_valid_s1;
  logic                 [      TrackW-1:0] site_next_q;
  logic                 [      TrackW-1:0] site_index_s1;
  // The site number and last mark are checked, not used
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_state_site_t                         site_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_state_key_t                          site_key_s1;
  logic                                    fields_publish;
  logic                                    fields_held;
  logic                                    fields_wr_en;
  pxt_state_fields_t                       fields_wr_data;

  // Take every frame context with the live parameters of that moment
  always_comb begin
    ctx_in            = '0;
    ctx_in.frame_num  = ingest_state_ctx.frame_num;
    ctx_in.bank       = ingest_state_ctx.bank;
    ctx_in.mode       = ingest_state_ctx.cfg.mode;
    ctx_in.ion_count  = ingest_state_ctx.cfg.ion_count;
    ctx_in.win_x0     = ingest_state_ctx.cfg.win_x0;
    ctx_in.win_y0     = ingest_state_ctx.cfg.win_y0;
    ctx_in.win_width  = ingest_state_ctx.cfg.win_width;
    ctx_in.win_height = ingest_state_ctx.cfg.win_height;
    ctx_in.live       = regs_state_live.state;
  end

  pxt_fifo #(
      .Width($bits(pxt_state_ctx_t)),
      .Depth(NumBanks)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ingest_state_ctx_take),
      .in_ready (ctx_room),
      .in_data  (ctx_in),
      .out_valid(ctx_valid),
      .out_ready(ctx_pop),
      .out_data (ctx_head),
      .count    (ctx_count)
  );

  assign ctx_pop = state_q == FrRelease;

  // Frame steps
  assign bank_complete = store_state_bank_state[frame_q.bank].complete;
  assign bank_aborted = store_state_bank_state[frame_q.bank].aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= FrIdle;
      start_q   <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        FrIdle: begin
          if (ctx_valid) begin
            state_q <= FrRead;
            start_q <= 1'b1;
          end
        end
        FrRead: begin
          if (!start_q && !read_busy && bank_complete) begin
            state_q   <= FrRelease;
            aborted_q <= bank_aborted;
          end
        end
        FrRelease: begin
          state_q <= aborted_q ? FrIdle : FrClassify;
        end
        FrClassify: begin
          if (class_next_q == frame_q.tracks && !class_valid_c1 && side_valid_q == '0) begin
            state_q <= FrReport;
          end
        end
        FrReport: begin
          state_q <= FrJob;
        end
        FrJob: begin
          if (track_state_job_valid && track_state_job_ready) begin
            state_q <= (track_state_job.sites == '0) ? FrRemap : FrSites;
          end
        end
        FrSites: begin
          if (site_fire && track_state_site.last) begin
            state_q <= FrRemap;
          end
        end
        FrRemap: begin
          if (!site_valid_s1) begin
            state_q <= FrIdle;
          end
        end
        default: begin
          state_q <= FrIdle;
        end
      endcase
    end
  end

  // Bind the frame to the last job: no tracks after a change of mode or ion
  // count, or after a job whose frame declared the rotation lost. The remap has bound the last job taken by the time a frame starts,
  // so its number is that of the bound job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (state_q == FrIdle && ctx_valid) begin
      frame_q.frame_num <= ctx_head.frame_num;
      frame_q.bank      <= ctx_head.bank;
      frame_q.width     <= ctx_head.win_width;
      frame_q.height    <= ctx_head.win_height;
      frame_q.shift_x   <= $signed({1'b0, ctx_head.win_x0}) - $signed({1'b0, job_x0_q});
      frame_q.shift_y   <= $signed({1'b0, ctx_head.win_y0}) - $signed({1'b0, job_y0_q});
      frame_q.live      <= ctx_head.live;
      frame_q.stale     <= ctx_head.mode == ModeRotate &&
          ctx_head.frame_num != new_frame_num_q + FrameNumW'(1);
      if (ctx_head.mode == job_mode_q && ctx_head.ion_count == job_ion_count_q &&
          !job_clear_next_q) begin
        frame_q.tracks <= job_sites_q;
      end else begin
        frame_q.tracks <= '0;
      end
    end
  end

  // A rotating frame whose job is not from the frame just before it reads no
  // pixel and discriminates no track, and still reports and remaps its tracks
  assign disc_enable = frame_q.stale ? '0 : frame_q.live.enable;

  always_comb begin
    frame_read             = frame_q;
    frame_read.live.enable = disc_enable;
  end

  // Release the bank once its marker has passed and every read is back
  assign state_store_release      = state_q == FrRelease;
  assign state_store_release_bank = frame_q.bank;

  pxt_state_read u_read (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_start           (start_q),
      .frame                 (frame_read),
      .read_busy             (read_busy),
      .track_rd_en           (read_track_en),
      .track_rd_addr         (read_track_addr),
      .track_rd_data         (site_rd_data),
      .state_store_req_valid (state_store_req_valid),
      .state_store_req_ready (state_store_req_ready),
      .state_store_req       (state_store_req),
      .store_state_resp_valid(store_state_resp_valid),
      .store_state_resp      (store_state_resp),
      .sum_wr_en             (sum_wr_en),
      .sum_wr_addr           (sum_wr_addr),
      .sum_wr_data           (sum_wr_data)
  );

  // Track table of the bound job
  assign site_rd_en   = read_track_en || class_issue;
  assign site_rd_addr = class_issue ? class_next_q[TrackW-1:0] : read_track_addr;

  pxt_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(pxt_state_track_t))
  ) u_site_table (
      .clk    (clk),
      .wr_en  (site_wr_en),
      .wr_addr(site_wr_addr),
      .wr_data(site_wr_data),
      .rd_en  (site_rd_en),
      .rd_addr(site_rd_addr),
      .rd_data(site_rd_data)
  );

  // Aperture sums of the frame
  assign sum_rd_en = class_issue;

  pxt_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(pxt_state_sum_t))
  ) u_sum_table (
      .clk    (clk),
      .wr_en  (sum_wr_en),
      .wr_addr(sum_wr_addr),
      .wr_data(sum_wr_data),
      .rd_en  (sum_rd_en),
      .rd_addr(class_next_q[TrackW-1:0]),
      .rd_data(sum_rd_data)
  );

  // Levels in two copies: the bound job's tracks and the next job's sites
  always_comb begin
    level_rd_en   = class_issue || site_fire || window_rd_en;
    level_rd_addr = {level_copy_q, class_next_q[TrackW-1:0]};
    if (site_fire) begin
      level_rd_addr = {level_copy_q, track_state_site.origin};
    end else if (window_rd_en) begin
      level_rd_addr = window_rd_addr;
    end
  end

  // Host reads of the bound copy in cycles that the frame leaves free. A read
  // also waits out a write of its own entry, because the macro returns an
  // undefined word on a read during a write of the same address.
  logic window_wait;
  assign window_wait = class_issue || site_fire || (level_wr_en && level_wr_addr == window_rd_addr);

  pxt_state_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_state_level_req (regs_state_level_req),
      .regs_state_level_addr(regs_state_level_addr),
      .state_regs_level_ack (state_regs_level_ack),
      .state_regs_level_data(state_regs_level_data),
      .port_busy            (window_wait),
      .level_copy           (level_copy_q),
      .tracks_held          (job_sites_q),
      .weight               (regs_state_live.state.weight),
      .level_rd_en          (window_rd_en),
      .level_rd_addr        (window_rd_addr),
      .level_rd_data        (level_rd_data)
  );

  pxt_ram_1r1w #(
      .Depth(LevelDepth),
      .Width($bits(pxt_state_levels_t))
  ) u_level_table (
      .clk    (clk),
      .wr_en  (level_wr_en),
      .wr_addr(level_wr_addr),
      .wr_data(level_wr_data),
      .rd_en  (level_rd_en),
      .rd_addr(level_rd_addr),
      .rd_data(level_rd_data)
  );

  // Classification results of the frame by track
  assign class_rd_en = site_fire;

  pxt_ram_1r1w #(
      .Depth(TableDepth),
      .Width(ClassW)
  ) u_class_table (
      .clk    (clk),
      .wr_en  (class_wr_en),
      .wr_addr(class_wr_addr),
      .wr_data(class_wr_data),
      .rd_en  (class_rd_en),
      .rd_addr(track_state_site.origin),
      .rd_data(class_rd_data)
  );

  // Classify the tracks in order, one a cycle
  assign class_issue = state_q == FrClassify && class_next_q < frame_q.tracks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_next_q   <= '0;
      class_valid_c1 <= 1'b0;
    end else begin
      class_valid_c1 <= class_issue;
      if (state_q == FrRelease) begin
        class_next_q <= '0;
      end else if (class_issue) begin
        class_next_q <= class_next_q + IonCntW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (class_issue) begin
      class_track_c1 <= class_next_q[TrackW-1:0];
    end
  end

  logic        [     SpeciesW-1:0] class_species_c1;
  logic signed [StateCountW-4-1:0] whole_c1;

  always_comb begin
    class_species_c1      = site_rd_data.key.species;

    level_in_valid        = class_valid_c1;
    level_in.count        = sum_rd_data.count;
    level_in.dark         = level_rd_data.dark;
    level_in.bright       = level_rd_data.bright;
    level_in.weight       = frame_q.live.weight[class_species_c1];
    level_in.rate         = frame_q.live.rate[class_species_c1];
    level_in.band_low     = frame_q.live.band_low[class_species_c1];
    level_in.band_high    = frame_q.live.band_high[class_species_c1];
    level_in.hold         = sum_rd_data.clipped || sum_rd_data.saturated;

    // Whole photoelectrons, saturated to the record's width
    whole_c1              = sum_rd_data.count[StateCountW-1:4];
    side_c1               = '0;
    side_c1.track         = class_track_c1;
    side_c1.discriminated = disc_enable[class_species_c1];
    side_c1.clipped       = sum_rd_data.clipped;
    side_c1.saturated     = sum_rd_data.saturated;
    side_c1.key           = level_rd_data.key;
    if (whole_c1 > $signed(16'((1 << (StateRecCountW - 1)) - 1))) begin
      side_c1.count = StateRecCountW'((1 << (StateRecCountW - 1)) - 1);
    end else if (whole_c1 < -$signed(16'(1 << (StateRecCountW - 1)))) begin
      side_c1.count = StateRecCountW'(1 << (StateRecCountW - 1));
    end else begin
      side_c1.count = whole_c1[StateRecCountW-1:0];
    end
  end

  pxt_state_level u_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .level_in_valid (level_in_valid),
      .level_in       (level_in),
      .level_out_valid(level_out_valid),
      .level_out      (level_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[LevelLatency-2:0], class_valid_c1};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= side_c1;
    for (int unsigned stage = 1; stage < LevelLatency; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  assign side_out = side_q[LevelLatency-1];

  // Write back the levels of discriminated tracks and every track's result
  logic remap_write;
  assign remap_write = site_valid_s1;

  always_comb begin
    class_wr_en   = level_out_valid;
    class_wr_addr = side_out.track;
    class_wr_data = '0;
    if (side_out.discriminated) begin
      class_wr_data.count         = side_out.count;
      class_wr_data.bright        = level_out.bright_state;
      class_wr_data.discriminated = 1'b1;
      class_wr_data.clipped       = side_out.clipped;
      class_wr_data.saturated     = side_out.saturated;
    end
  end

  // Gather the report bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_bits_q <= '0;
    end else if (state_q == FrRelease) begin
      report_bits_q <= '0;
    end else if (level_out_valid && side_out.discriminated) begin
      report_bits_q[2*side_out.track]   <= level_out.bright_state;
      report_bits_q[2*side_out.track+1] <= 1'b1;
    end
  end

  // Offer the series in one cycle when a species is enabled
  pxt_state_report_t report;
  logic [StateBeatsW-1:0] report_beats_n;

  always_comb begin
    report_beats_n   = report_beats(frame_q.tracks);
    report           = '0;
    report.frame_num = frame_q.frame_num;
    report.beats     = report_beats_n;
    for (int unsigned event_idx = 0; event_idx < StateMaxEvents; event_idx++) begin
      report.payload[event_idx][ReportTrackBits-1:0] =
          report_bits_q[event_idx*ReportTrackBits+:ReportTrackBits];
      report.payload[event_idx][ReportTrackBits+:StateBeatsW] = StateBeatsW'(event_idx);
      report.payload[event_idx][ReportTrackBits+StateBeatsW] =
          StateBeatsW'(event_idx) == report_beats_n - StateBeatsW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_result_report_valid <= 1'b0;
    end else begin
      state_result_report_valid <= state_q == FrReport && frame_q.live.enable != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FrReport) begin
      state_result_report <= report;
    end
  end

  // Take the frame's job once the previous record has taken its fields
  assign track_state_job_ready = state_q == FrJob && !fields_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_mode_q       <= ModeLinear;
      job_ion_count_q  <= '0;
      job_clear_next_q <= 1'b0;
      job_x0_q         <= '0;
      job_y0_q         <= '0;
      job_sites_q      <= '0;
      new_sites_q      <= '0;
      new_frame_num_q  <= '0;
      level_copy_q     <= 1'b0;
    end else begin
      if (track_state_job_valid && track_state_job_ready) begin
        job_mode_q       <= track_state_job.mode;
        job_ion_count_q  <= track_state_job.ion_count;
        job_clear_next_q <= track_state_job.clear_next;
        job_x0_q         <= track_state_job.win_x0;
        job_y0_q         <= track_state_job.win_y0;
        new_sites_q      <= track_state_job.sites;
        new_frame_num_q  <= track_state_job.frame_num;
      end
      if (fields_publish) begin
        job_sites_q  <= new_sites_q;
        level_copy_q <= !level_copy_q;
      end
    end
  end

  // Sites of the job, one a cycle: read the origin's levels and result
  assign track_state_site_ready = state_q == FrSites;
  assign site_fire = track_state_site_valid && track_state_site_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      site_valid_s1 <= 1'b0;
      site_next_q   <= '0;
    end else begin
      site_valid_s1 <= site_fire;
      if (state_q == FrJob) begin
        site_next_q <= '0;
      end else if (site_fire) begin
        site_next_q <= site_next_q + TrackW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (site_fire) begin
      site_index_s1 <= site_next_q;
      site_s1       <= track_state_site;
    end
  end

  assign fields_publish = state_q == FrRemap && !site_valid_s1;

  // Keep the origin's levels unless the site is fresh or its key changed
  logic site_known_s1;
  logic site_inherit_s1;
  logic site_result_s1;

  always_comb begin
    site_key_s1.confirmed = site_s1.confirmed;
    site_key_s1.species = site_s1.confirmed ? site_s1.conf_species : site_s1.species;
    site_known_s1 = !site_s1.fresh && IonCntW'(site_s1.origin) < job_sites_q;
    site_inherit_s1 = site_known_s1 && level_rd_data.key == site_key_s1;
    site_result_s1 = !site_s1.fresh && IonCntW'(site_s1.origin) < frame_q.tracks;

    site_wr_en = remap_write;
    site_wr_addr = site_index_s1;
    site_wr_data.cx = CentreW'((site_s1.pred_x + TrackPosW'(128)) >>> PosFracW);
    site_wr_data.cy = CentreW'((site_s1.pred_y + TrackPosW'(128)) >>> PosFracW);
    site_wr_data.key = site_key_s1;

    fields_wr_en = remap_write;
    fields_wr_data = site_result_s1 ? class_rd_data : '0;
  end

  // Level writes: classification into the bound copy, remap into the other
  always_comb begin
    level_wr_en   = 1'b0;
    level_wr_addr = {level_copy_q, side_out.track};
    level_wr_data = '0;
    if (remap_write) begin
      level_wr_en       = 1'b1;
      level_wr_addr     = {!level_copy_q, site_index_s1};
      level_wr_data.key = site_key_s1;
      if (site_inherit_s1) begin
        level_wr_data.dark   = level_rd_data.dark;
        level_wr_data.bright = level_rd_data.bright;
      end else begin
        level_wr_data.dark   = frame_q.live.dark[site_key_s1.species];
        level_wr_data.bright = frame_q.live.bright[site_key_s1.species];
      end
    end else if (level_out_valid && side_out.discriminated) begin
      level_wr_en          = 1'b1;
      level_wr_data.dark   = level_out.dark;
      level_wr_data.bright = level_out.bright;
      level_wr_data.key    = side_out.key;
    end
  end

  pxt_state_rec u_rec (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fields_wr_en          (fields_wr_en),
      .fields_wr_addr        (site_index_s1),
      .fields_wr_data        (fields_wr_data),
      .fields_publish        (fields_publish),
      .fields_sites          (new_sites_q),
      .fields_frame_num      (new_frame_num_q),
      .fields_held           (fields_held),
      .track_state_rec_valid (track_state_rec_valid),
      .track_state_rec_ready (track_state_rec_ready),
      .track_state_rec       (track_state_rec),
      .state_result_rec_valid(state_result_rec_valid),
      .state_result_rec_ready(state_result_rec_ready),
      .state_result_rec      (state_result_rec)
  );

endmodule
