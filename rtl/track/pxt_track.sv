// Track table

module pxt_track
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      fit_track_valid,
    output logic                                      fit_track_ready,
    input  pxt_ion_beat_t                             fit_track_beat,
    // Only the tracking fields of the live set are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pxt_live_t                                 regs_track_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [MaxIons-1:0][CostW-1:0] regs_track_gate,
    output logic                                      track_assign_job_valid,
    input  logic                                      track_assign_job_ready,
    output pxt_assign_job_t                           track_assign_job,
    output logic                                      track_assign_cost_valid,
    input  logic                                      track_assign_cost_ready,
    output pxt_cost_row_t                             track_assign_cost,
    input  logic                                      assign_track_match_valid,
    output logic                                      assign_track_match_ready,
    input  pxt_match_t                                assign_track_match,
    output logic                                      track_state_job_valid,
    input  logic                                      track_state_job_ready,
    output pxt_state_job_t                            track_state_job,
    output logic                                      track_state_site_valid,
    input  logic                                      track_state_site_ready,
    output pxt_state_site_t                           track_state_site,
    output logic                                      track_result_rec_valid,
    input  logic                                      track_result_rec_ready,
    output pxt_rec_word_t                             track_result_rec,
    output logic                                      track_result_event_valid,
    output pxt_event_t                                track_result_event,
    output logic                                      track_count_ion_lost,
    output logic                                      track_count_ion_overflow,
    output logic                                      track_perm_job_valid,
    input  logic                                      track_perm_job_ready,
    output pxt_perm_job_t                             track_perm_job,
    output logic                                      track_perm_site_valid,
    input  logic                                      track_perm_site_ready,
    output pxt_perm_site_t                            track_perm_site,
    input  logic                                      perm_track_answer_valid,
    output logic                                      perm_track_answer_ready,
    input  pxt_perm_answer_t                          perm_track_answer
);

  typedef enum logic [3:0] {
    StIdle,
    StCollect,
    StStart,
    StShift,
    StJob,
    StAssign,
    StTotal,
    StMerge,
    StSearch,
    StState,
    StRecord
  } pxt_track_state_e;

  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    pxt_mode_e            mode;
    logic [IonCntW-1:0]   ion_count;
    logic [OriginW-1:0]   win_x0;
    logic [OriginW-1:0]   win_y0;
    logic [WidthW-1:0]    win_width;
    logic [HeightW-1:0]   win_height;
  } pxt_track_frame_t;

  typedef struct packed {
    logic [GainQW-1:0]                 alpha;
    logic [GainQW-1:0]                 beta;
    logic [MaxSpecies-1:0][CoastW-1:0] coast_limit;
    logic [CostW-1:0]                  skip_site;
    logic [CostW-1:0]                  skip_ion;
    logic [ScoreW-1:0]                 acquire_margin;
    logic [3:0]                        acquire_frames;
    logic [ScoreW-1:0]                 reorder_margin;
    logic [3:0]                        reorder_frames;
    pxt_track_motion_live_t            motion;
  } pxt_track_live_t;

  pxt_track_state_e                          state_q;
  pxt_track_frame_t                          frame_q;
  pxt_track_live_t                           live_q;
  logic             [MaxIons-1:0][CostW-1:0] gate_q;
  logic                                      cal_error_q;
  logic                                      cand_overflow_q;
  logic                                      in_overflow_q;

  // Ions of the frame
  logic             [IonCntW-1:0]            kept_q;
  logic                                      overflow_q;
  logic                                      insert_valid_q;
  pxt_track_ion_t                            insert_q;
  pxt_track_attr_t  [MaxIons-1:0]            attr_q;
  pxt_scores_t      [MaxIons-1:0]            scores_q;
  pxt_track_ion_t   [MaxIons-1:0]            sorted;

  // Table state across frames
  logic                                      first_q;
  pxt_mode_e                                 prev_mode_q;
  logic             [IonCntW-1:0]            prev_count_q;
  logic             [OriginW-1:0]            prev_x0_q;
  logic             [OriginW-1:0]            prev_y0_q;
  logic signed      [  OriginW:0]            shift_dx_q;
  logic signed      [  OriginW:0]            shift_dy_q;
  logic                                      moved;
  logic                                      cleared_q;
  logic             [IonCntW-1:0]            held_q;
  logic                                      bank_q;

  // Two banks of the table: the frame reads one and merges into the other
  pxt_track_pos_t   [MaxIons-1:0]            pos0_q;
  pxt_track_pos_t   [MaxIons-1:0]            pos1_q;
  pxt_track_state_t [MaxIons-1:0]            state0_q;
  pxt_track_state_t [MaxIons-1:0]            state1_q;
  pxt_track_pos_t   [MaxIons-1:0]            cur_pos;
  pxt_track_state_t [MaxIons-1:0]            cur_state;

  logic                                      beat_fire;
  logic                                      job_fire;
  logic                                      sof_fire;
  logic                                      item_fire;
  logic                                      eof_fire;
  logic                                      assign_start;
  logic                                      clear;

  // Update results
  logic                                      update_write;
  logic             [IonIdxW-1:0]            update_write_idx;
  pxt_track_pos_t                            update_write_pos;
  pxt_track_state_t                          update_write_state;
  logic                                      update_done;
  logic             [IonCntW-1:0]            update_survivors;
  logic             [IonCntW-1:0]            update_matched;
  logic             [MaxIons-1:0]            update_ion_used;
  logic             [DpCostW-1:0]            update_cost;

  // Totals
  logic                                      total_phase_q;
  logic             [IonCntW-1:0]            unmatched_q;
  logic             [DpCostW-1:0]            skip_ions_q;
  logic             [DpCostW-1:0]            total_q;
  logic             [IonCntW-1:0]            matched_q;
  logic             [IonCntW-1:0]            survivors_q;
  logic                                      merge_start;

  logic                                      merge_write;
  logic             [IonIdxW-1:0]            merge_write_idx;
  pxt_track_pos_t                            merge_write_pos;
  pxt_track_state_t                          merge_write_state;
  logic                                      merge_done;
  logic             [IonCntW-1:0]            merge_held;

  logic                                      motion_write;
  logic             [IonIdxW-1:0]            motion_write_idx;
  pxt_track_motion_t                         motion_write_avg;
  logic                                      motion_done;

  // Ion-lost and motion events share the event port, one phase after the other
  logic                                      lost_event_valid;
  pxt_event_t                                lost_event;
  logic                                      motion_event_valid;
  pxt_event_t                                motion_event;

  logic                                      shift_start_q;
  logic                                      shift_write;
  logic             [IonIdxW-1:0]            shift_write_idx;
  pxt_track_pos_t                            shift_write_pos;
  logic                                      shift_done;

  logic                                      search_start_q;
  logic                                      search_done;
  pxt_perm_job_t                             search_job;
  pxt_perm_answer_t                          search_answer;
  logic                                      state_start_q;
  logic                                      state_done;
  pxt_state_job_t                            state_job;
  logic                                      record_start_q;
  logic                                      record_done;
  pxt_track_head_t                           head;

  assign fit_track_ready = (state_q == StIdle) || (state_q == StCollect);
  assign beat_fire = fit_track_valid && fit_track_ready;
  assign sof_fire = beat_fire && (fit_track_beat.kind == BeatSof);
  assign item_fire = beat_fire && (fit_track_beat.kind == BeatItem) && (state_q == StCollect);
  assign eof_fire = beat_fire && (fit_track_beat.kind == BeatEof) && (state_q == StCollect);
  assign job_fire = track_assign_job_valid && track_assign_job_ready;
  assign assign_start = job_fire;

  assign clear = first_q || (frame_q.mode != prev_mode_q) || (frame_q.ion_count != prev_count_q);
  assign moved = (frame_q.win_x0 != prev_x0_q) || (frame_q.win_y0 != prev_y0_q);

  assign cur_pos = bank_q ? pos1_q : pos0_q;
  assign cur_state = bank_q ? state1_q : state0_q;

  // Frame sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= StIdle;
      frame_q         <= '0;
      live_q          <= '0;
      cal_error_q     <= 1'b0;
      cand_overflow_q <= 1'b0;
      in_overflow_q   <= 1'b0;
      kept_q          <= '0;
      overflow_q      <= 1'b0;
      insert_valid_q  <= 1'b0;
      first_q         <= 1'b1;
      prev_mode_q     <= ModeLinear;
      prev_count_q    <= '0;
      prev_x0_q       <= '0;
      prev_y0_q       <= '0;
      shift_dx_q      <= '0;
      shift_dy_q      <= '0;
      shift_start_q   <= 1'b0;
      state_start_q   <= 1'b0;
      cleared_q       <= 1'b0;
      held_q          <= '0;
      bank_q          <= 1'b0;
      total_phase_q   <= 1'b0;
      unmatched_q     <= '0;
      skip_ions_q     <= '0;
      total_q         <= '0;
      matched_q       <= '0;
      survivors_q     <= '0;
      merge_start     <= 1'b0;
      search_start_q  <= 1'b0;
      record_start_q  <= 1'b0;
    end else begin
      insert_valid_q <= item_fire && (kept_q < IonCntW'(MaxIons));
      merge_start    <= 1'b0;
      shift_start_q  <= 1'b0;
      search_start_q <= 1'b0;
      state_start_q  <= 1'b0;
      record_start_q <= 1'b0;

      if (sof_fire) begin
        frame_q.frame_num     <= fit_track_beat.ctx.frame_num;
        frame_q.mode          <= fit_track_beat.ctx.cfg.mode;
        frame_q.ion_count     <= fit_track_beat.ctx.cfg.ion_count;
        frame_q.win_x0        <= fit_track_beat.ctx.cfg.win_x0;
        frame_q.win_y0        <= fit_track_beat.ctx.cfg.win_y0;
        frame_q.win_width     <= fit_track_beat.ctx.cfg.win_width;
        frame_q.win_height    <= fit_track_beat.ctx.cfg.win_height;
        live_q.alpha          <= regs_track_live.track_alpha;
        live_q.beta           <= regs_track_live.track_beta;
        live_q.coast_limit    <= regs_track_live.coast_limit;
        live_q.skip_site      <= regs_track_live.skip_site_cost;
        live_q.skip_ion       <= regs_track_live.skip_ion_cost;
        live_q.acquire_margin <= regs_track_live.acquire_margin;
        live_q.acquire_frames <= regs_track_live.acquire_frames;
        live_q.reorder_margin <= regs_track_live.reorder_margin;
        live_q.reorder_frames <= regs_track_live.reorder_frames;
        for (int unsigned s = 0; s < MaxSpecies; s++) begin
          live_q.motion.on[s] <= (regs_track_live.motion.rounds != '0) &&
              regs_track_live.motion.enable[s];
        end
        live_q.motion.rate    <= regs_track_live.motion.rate;
        live_q.motion.limit   <= regs_track_live.motion.limit;
        kept_q                <= '0;
        overflow_q            <= 1'b0;
        state_q               <= StCollect;
      end

      if (item_fire) begin
        if (kept_q < IonCntW'(MaxIons)) begin
          kept_q <= kept_q + 1'b1;
        end else begin
          overflow_q <= 1'b1;
        end
      end

      case (state_q)
        StCollect: begin
          if (eof_fire) begin
            cal_error_q     <= fit_track_beat.ctx.status.cal_error;
            cand_overflow_q <= fit_track_beat.ctx.status.cand_overflow;
            in_overflow_q   <= fit_track_beat.ctx.status.ion_overflow;
            state_q         <= fit_track_beat.ctx.status.aborted ? StIdle : StStart;
          end
        end

        StStart: begin
          cleared_q    <= clear;
          first_q      <= 1'b0;
          prev_mode_q  <= frame_q.mode;
          prev_count_q <= frame_q.ion_count;
          prev_x0_q    <= frame_q.win_x0;
          prev_y0_q    <= frame_q.win_y0;
          shift_dx_q   <= signed'({1'b0, frame_q.win_x0}) - signed'({1'b0, prev_x0_q});
          shift_dy_q   <= signed'({1'b0, frame_q.win_y0}) - signed'({1'b0, prev_y0_q});
          if (clear) begin
            held_q <= '0;
          end
          // Shift the tracks only when some are kept across the move
          if (!clear && moved && held_q != '0) begin
            shift_start_q <= 1'b1;
            state_q       <= StShift;
          end else begin
            state_q <= StJob;
          end
        end

        StShift: begin
          if (shift_done) begin
            state_q <= StJob;
          end
        end

        StJob: begin
          if (job_fire) begin
            state_q <= StAssign;
          end
        end

        StAssign: begin
          if (update_done) begin
            unmatched_q   <= kept_q - update_matched;
            matched_q     <= update_matched;
            survivors_q   <= update_survivors;
            total_phase_q <= 1'b0;
            state_q       <= StTotal;
          end
        end

        StTotal: begin
          total_phase_q <= 1'b1;
          if (!total_phase_q) begin
            skip_ions_q <= DpCostW'(unmatched_q) * DpCostW'(live_q.skip_ion);
          end else begin
            total_q     <= update_cost + skip_ions_q;
            merge_start <= 1'b1;
            state_q     <= StMerge;
          end
        end

        StMerge: begin
          if (motion_done) begin
            held_q         <= merge_held;
            bank_q         <= !bank_q;
            search_start_q <= 1'b1;
            state_q        <= StSearch;
          end
        end

        StSearch: begin
          if (search_done) begin
            state_start_q <= 1'b1;
            state_q       <= StState;
          end
        end

        StState: begin
          if (state_done) begin
            record_start_q <= 1'b1;
            state_q        <= StRecord;
          end
        end

        StRecord: begin
          if (record_done) begin
            state_q <= StIdle;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Sample the gates with the live parameters
  always_ff @(posedge clk) begin
    if (sof_fire) begin
      gate_q <= regs_track_gate;
    end
  end

  // Keep the first 64 ions
  always_ff @(posedge clk) begin
    if (item_fire && kept_q < IonCntW'(MaxIons)) begin
      attr_q[IonIdxW'(kept_q)].species    <= fit_track_beat.ion.species;
      attr_q[IonIdxW'(kept_q)].best_score <= fit_track_beat.ion.best_score;
      attr_q[IonIdxW'(kept_q)].margin     <= fit_track_beat.ion.margin;
      attr_q[IonIdxW'(kept_q)].unfitted   <= fit_track_beat.ion.flags.unfitted;
      attr_q[IonIdxW'(kept_q)].converged  <= fit_track_beat.ion.flags.converged;
      attr_q[IonIdxW'(kept_q)].clipped    <= fit_track_beat.ion.flags.clipped;
      attr_q[IonIdxW'(kept_q)].motion     <= fit_track_beat.ion.motion;
      insert_q.x                          <= fit_track_beat.ion.x;
      insert_q.y                          <= fit_track_beat.ion.y;
      insert_q.arrival                    <= IonIdxW'(kept_q);
      scores_q[IonIdxW'(kept_q)]          <= fit_track_beat.ion.scores;
    end
  end

  pxt_track_sort u_sort (
      .clk              (clk),
      .rst_n            (rst_n),
      .sort_clear       (sof_fire),
      .sort_insert_valid(insert_valid_q),
      .sort_insert      (insert_q),
      .sort_ion         (sorted)
  );

  // Assignment job
  assign track_assign_job_valid          = (state_q == StJob);
  assign track_assign_job.linear         = (frame_q.mode == ModeLinear);
  assign track_assign_job.sites          = held_q;
  assign track_assign_job.ions           = kept_q;
  assign track_assign_job.skip_site_cost = live_q.skip_site;
  assign track_assign_job.skip_ion_cost  = live_q.skip_ion;

  pxt_track_cost u_cost (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cost_start             (assign_start),
      .cost_sites             (held_q),
      .cost_ions              (kept_q),
      .cost_track_pos         (cur_pos),
      .cost_track_state       (cur_state),
      .cost_ion               (sorted),
      .cost_gate              (gate_q),
      .cost_rotating          (1'b0),
      .cost_lab_pred          ('0),
      .track_assign_cost_valid(track_assign_cost_valid),
      .track_assign_cost_ready(track_assign_cost_ready),
      .track_assign_cost      (track_assign_cost)
  );

  pxt_track_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .update_start            (assign_start),
      .update_sites            (held_q),
      .update_alpha            (live_q.alpha),
      .update_beta             (live_q.beta),
      .update_coast_limit      (live_q.coast_limit),
      .update_skip_site        (live_q.skip_site),
      .update_frame_num        (frame_q.frame_num),
      .update_track_pos        (cur_pos),
      .update_track_state      (cur_state),
      .update_ion              (sorted),
      .update_attr             (attr_q),
      .update_rotating         (1'b0),
      .update_turned           ('0),
      .update_lab_pred         ('0),
      .assign_track_match_valid(assign_track_match_valid),
      .assign_track_match_ready(assign_track_match_ready),
      .assign_track_match      (assign_track_match),
      .update_write            (update_write),
      .update_write_idx        (update_write_idx),
      .update_write_pos        (update_write_pos),
      .update_write_state      (update_write_state),
      .update_done             (update_done),
      .update_survivors        (update_survivors),
      .update_matched          (update_matched),
      .update_ion_used         (update_ion_used),
      .update_cost             (update_cost),
      .track_result_event_valid(lost_event_valid),
      .track_result_event      (lost_event),
      .track_count_ion_lost    (track_count_ion_lost)
  );

  pxt_track_merge u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .merge_start      (merge_start),
      .merge_survivors  (survivors_q),
      .merge_room       ((frame_q.ion_count > survivors_q) ? frame_q.ion_count - survivors_q : '0),
      .merge_ions       (kept_q),
      .merge_ion_used   (update_ion_used),
      .merge_track_pos  (cur_pos),
      .merge_track_state(cur_state),
      .merge_ion        (sorted),
      .merge_attr       (attr_q),
      .merge_rotating   (1'b0),
      .merge_turned     ('0),
      .merge_write      (merge_write),
      .merge_write_idx  (merge_write_idx),
      .merge_write_pos  (merge_write_pos),
      .merge_write_state(merge_write_state),
      .merge_done       (merge_done),
      .merge_held       (merge_held)
  );

  pxt_track_motion u_motion (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .motion_in_write         (merge_write),
      .motion_in_idx           (merge_write_idx),
      .motion_in_state         (merge_write_state),
      .motion_in_done          (merge_done),
      .motion_attr             (attr_q),
      .motion_live             (live_q.motion),
      .motion_frame_num        (frame_q.frame_num),
      .motion_write            (motion_write),
      .motion_write_idx        (motion_write_idx),
      .motion_write_avg        (motion_write_avg),
      .motion_done             (motion_done),
      .track_result_event_valid(motion_event_valid),
      .track_result_event      (motion_event)
  );

  assign track_result_event_valid = lost_event_valid || motion_event_valid;
  assign track_result_event       = motion_event_valid ? motion_event : lost_event;

  pxt_track_shift u_shift (
      .clk            (clk),
      .rst_n          (rst_n),
      .shift_start    (shift_start_q),
      .shift_sites    (held_q),
      .shift_dx       (shift_dx_q),
      .shift_dy       (shift_dy_q),
      .shift_track_pos(cur_pos),
      .shift_write    (shift_write),
      .shift_write_idx(shift_write_idx),
      .shift_write_pos(shift_write_pos),
      .shift_done     (shift_done)
  );

  // Shift and update write their own bank, the merge writes the other.
  // The averages follow the merge a few cycles later, always to a site that
  // the merge has already written.
  always_ff @(posedge clk) begin
    if (shift_write) begin
      if (bank_q) begin
        pos1_q[shift_write_idx] <= shift_write_pos;
      end else begin
        pos0_q[shift_write_idx] <= shift_write_pos;
      end
    end
    if (update_write) begin
      if (bank_q) begin
        pos1_q[update_write_idx]   <= update_write_pos;
        state1_q[update_write_idx] <= update_write_state;
      end else begin
        pos0_q[update_write_idx]   <= update_write_pos;
        state0_q[update_write_idx] <= update_write_state;
      end
    end
    if (merge_write) begin
      if (bank_q) begin
        pos0_q[merge_write_idx]   <= merge_write_pos;
        state0_q[merge_write_idx] <= merge_write_state;
      end else begin
        pos1_q[merge_write_idx]   <= merge_write_pos;
        state1_q[merge_write_idx] <= merge_write_state;
      end
    end
    if (motion_write) begin
      if (bank_q) begin
        state0_q[motion_write_idx].motion <= motion_write_avg;
      end else begin
        state1_q[motion_write_idx].motion <= motion_write_avg;
      end
    end
  end

  // Record header
  always_comb begin
    head                       = '0;
    head.frame_num             = frame_q.frame_num;
    head.mode                  = frame_q.mode;
    head.ion_count             = frame_q.ion_count;
    head.held                  = held_q;
    head.kept                  = kept_q;
    head.status.reserved       = 1'b0;
    head.status.tracks_cleared = cleared_q;
    head.status.ion_overflow   = overflow_q || in_overflow_q;
    head.status.cand_overflow  = cand_overflow_q;
    head.status.cal_error      = cal_error_q;
    head.matched               = matched_q;
    head.total                 = total_q;
    head.win_width             = frame_q.win_width;
    head.win_height            = frame_q.win_height;
  end

  // Search job of the frame
  always_comb begin
    search_job                = '0;
    search_job.frame_num      = frame_q.frame_num;
    search_job.mode           = frame_q.mode;
    search_job.clear          = cleared_q;
    search_job.sites          = held_q;
    search_job.acquire_margin = live_q.acquire_margin;
    search_job.acquire_frames = live_q.acquire_frames;
    search_job.reorder_margin = live_q.reorder_margin;
    search_job.reorder_frames = live_q.reorder_frames;
  end

  pxt_track_search u_search (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .search_start           (search_start_q),
      .search_job             (search_job),
      .search_track_state     (cur_state),
      .search_attr            (attr_q),
      .search_scores          (scores_q),
      .search_done            (search_done),
      .search_answer          (search_answer),
      .track_perm_job_valid   (track_perm_job_valid),
      .track_perm_job_ready   (track_perm_job_ready),
      .track_perm_job         (track_perm_job),
      .track_perm_site_valid  (track_perm_site_valid),
      .track_perm_site_ready  (track_perm_site_ready),
      .track_perm_site        (track_perm_site),
      .perm_track_answer_valid(perm_track_answer_valid),
      .perm_track_answer_ready(perm_track_answer_ready),
      .perm_track_answer      (perm_track_answer)
  );

  // State job of the frame
  always_comb begin
    state_job           = '0;
    state_job.frame_num = frame_q.frame_num;
    state_job.mode      = frame_q.mode;
    state_job.ion_count = frame_q.ion_count;
    state_job.win_x0    = frame_q.win_x0;
    state_job.win_y0    = frame_q.win_y0;
    state_job.sites     = held_q;
    state_job.cleared   = cleared_q;
  end

  pxt_track_state_job u_state_job (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_start             (state_start_q),
      .job_fields            (state_job),
      .job_track_pos         (cur_pos),
      .job_track_state       (cur_state),
      .job_conf              (search_answer.conf),
      .job_conf_species      (search_answer.species),
      .job_rotating          (1'b0),
      .job_lab_pred          ('0),
      .job_hold              (1'b0),
      .job_done              (state_done),
      .track_state_job_valid (track_state_job_valid),
      .track_state_job_ready (track_state_job_ready),
      .track_state_job       (track_state_job),
      .track_state_site_valid(track_state_site_valid),
      .track_state_site_ready(track_state_site_ready),
      .track_state_site      (track_state_site)
  );

  pxt_track_record u_record (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .record_start          (record_start_q),
      .record_head           (head),
      .record_track_pos      (cur_pos),
      .record_track_state    (cur_state),
      .record_attr           (attr_q),
      .record_answer         (search_answer),
      .record_motion_on      (live_q.motion.on),
      .record_rotating       (1'b0),
      .record_lab_pos        ('0),
      .record_hold           (1'b0),
      .record_rot0           ('0),
      .record_rot1           ('0),
      .record_done           (record_done),
      .track_result_rec_valid(track_result_rec_valid),
      .track_result_rec_ready(track_result_rec_ready),
      .track_result_rec      (track_result_rec)
  );

  // Count frames with more than 64 ions
  assign track_count_ion_overflow = (state_q == StStart) && (overflow_q || in_overflow_q);

endmodule
