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
    output logic                                      track_count_rot_coasted,
    output logic                                      track_count_rot_rejected,
    output logic                                      track_count_rot_lost,
    output logic             [ AngleW-1:0]            track_regs_rot_angle,
    output logic signed      [ AngleW-1:0]            track_regs_rot_rate,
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
    StRotPredict,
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
    logic [CenterW-1:0]   rot_center_x;
    logic [CenterW-1:0]   rot_center_y;
    logic [AngleW-1:0]    rot_step;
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
    pxt_rot_live_t                     rot;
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
  logic             [ AngleW-1:0]            prev_step_q;

  // Two banks of the table: the frame reads one and merges into the other
  pxt_track_pos_t   [MaxIons-1:0]            pos0_q;
  pxt_track_pos_t   [MaxIons-1:0]            pos1_q;
  pxt_track_state_t [MaxIons-1:0]            state0_q;
  pxt_track_state_t [MaxIons-1:0]            state1_q;
  pxt_track_pos_t   [MaxIons-1:0]            cur_pos;
  pxt_track_pos_t   [MaxIons-1:0]            other_pos;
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
  logic                                      search_wait_q;
  logic                                      search_done;
  pxt_perm_job_t                             search_job;
  pxt_perm_answer_t                          search_answer;
  logic                                      state_start_q;
  logic                                      state_done;
  pxt_state_job_t                            state_job;
  logic                                      record_start_q;
  logic                                      record_done;
  pxt_track_head_t                           head;
  pxt_perm_answer_t                          record_answer;

  // Rotating mode
  logic                                      rotating;
  logic                                      rot_start;
  logic                                      rot_predict_done;
  logic                                      rot_update_start;
  logic                                      rot_replay_valid;
  pxt_match_t                                rot_replay;
  logic                                      rot_reject;
  logic                                      rot_out_start_q;
  logic                                      rot_out_wait_q;
  logic                                      rot_out_done;
  logic                                      rot_pending_clear;
  logic                                      rot_event_valid;
  pxt_event_t                                rot_event;
  logic                                      hold_q;
  logic                                      rot_lab_write;
  logic             [IonIdxW-1:0]            rot_lab_idx;
  pxt_track_pos_t                            rot_lab_pos;
  pxt_track_pos_t   [MaxIons-1:0]            rot_turned;
  pxt_rot_word0_t                            rot_word0;
  pxt_rot_word1_t                            rot_word1;
  logic                                      update_start;
  logic                                      update_match_valid;
  pxt_match_t                                update_match;
  logic                                      update_match_ready;

  assign fit_track_ready = (state_q == StIdle) || (state_q == StCollect);
  assign beat_fire = fit_track_valid && fit_track_ready;
  assign sof_fire = beat_fire && (fit_track_beat.kind == BeatSof);
  assign item_fire = beat_fire && (fit_track_beat.kind == BeatItem) && (state_q == StCollect);
  assign eof_fire = beat_fire && (fit_track_beat.kind == BeatEof) && (state_q == StCollect);
  assign job_fire = track_assign_job_valid && track_assign_job_ready;
  assign assign_start = job_fire;

  assign rotating = (frame_q.mode == ModeRotate);
  assign clear = first_q || (frame_q.mode != prev_mode_q) || (frame_q.ion_count != prev_count_q) ||
      (rotating && rot_pending_clear);
  assign rot_start = (state_q == StStart) && rotating;
  assign moved = (frame_q.win_x0 != prev_x0_q) || (frame_q.win_y0 != prev_y0_q);

  assign cur_pos = bank_q ? pos1_q : pos0_q;
  assign other_pos = bank_q ? pos0_q : pos1_q;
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
      prev_step_q     <= '0;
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
      search_wait_q   <= 1'b0;
      rot_out_start_q <= 1'b0;
      rot_out_wait_q  <= 1'b0;
      hold_q          <= 1'b0;
      record_start_q  <= 1'b0;
    end else begin
      insert_valid_q <= item_fire && (kept_q < IonCntW'(MaxIons));
      merge_start    <= 1'b0;
      shift_start_q  <= 1'b0;
      search_start_q <= 1'b0;
      state_start_q  <= 1'b0;
      record_start_q <= 1'b0;
      rot_out_start_q <= 1'b0;
      if (search_done) begin
        search_wait_q <= 1'b0;
      end
      if (rot_out_done) begin
        rot_out_wait_q <= 1'b0;
      end

      if (sof_fire) begin
        frame_q.frame_num     <= fit_track_beat.ctx.frame_num;
        frame_q.mode          <= fit_track_beat.ctx.cfg.mode;
        frame_q.ion_count     <= fit_track_beat.ctx.cfg.ion_count;
        frame_q.win_x0        <= fit_track_beat.ctx.cfg.win_x0;
        frame_q.win_y0        <= fit_track_beat.ctx.cfg.win_y0;
        frame_q.win_width     <= fit_track_beat.ctx.cfg.win_width;
        frame_q.win_height    <= fit_track_beat.ctx.cfg.win_height;
        frame_q.rot_center_x  <= fit_track_beat.ctx.cfg.rot_center_x;
        frame_q.rot_center_y  <= fit_track_beat.ctx.cfg.rot_center_y;
        frame_q.rot_step      <= fit_track_beat.ctx.cfg.rot_step;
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
        live_q.rot            <= regs_track_live.rot;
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
          prev_step_q  <= frame_q.rot_step;
          hold_q       <= 1'b0;
          shift_dx_q   <= signed'({1'b0, frame_q.win_x0}) - signed'({1'b0, prev_x0_q});
          shift_dy_q   <= signed'({1'b0, frame_q.win_y0}) - signed'({1'b0, prev_y0_q});
          if (clear) begin
            held_q <= '0;
          end
          // Shift the tracks only when some are kept across the move. Rotating
          // mode keeps them relative to the centre and turns them first.
          if (rotating) begin
            state_q <= StRotPredict;
          end else if (!clear && moved && held_q != '0) begin
            shift_start_q <= 1'b1;
            state_q       <= StShift;
          end else begin
            state_q <= StJob;
          end
        end

        StRotPredict: begin
          if (rot_predict_done) begin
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
          // A rejected frame changes no track and skips to its outputs
          if (rot_reject) begin
            matched_q       <= '0;
            total_q         <= '0;
            hold_q          <= 1'b1;
            rot_out_start_q <= 1'b1;
            rot_out_wait_q  <= 1'b1;
            state_q         <= StSearch;
          end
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
            search_wait_q  <= 1'b1;
            if (rotating) begin
              rot_out_start_q <= 1'b1;
              rot_out_wait_q  <= 1'b1;
            end
            state_q <= StSearch;
          end
        end

        // Wait for the search and, in rotating mode, the output turns
        StSearch: begin
          if ((search_done || !search_wait_q) && (rot_out_done || !rot_out_wait_q)) begin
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
      .cost_rotating          (rotating),
      .cost_lab_pred          (other_pos),
      .track_assign_cost_valid(track_assign_cost_valid),
      .track_assign_cost_ready(track_assign_cost_ready),
      .track_assign_cost      (track_assign_cost)
  );

  pxt_track_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .update_start            (update_start),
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
      .update_rotating         (rotating),
      .update_turned           (rot_turned),
      .update_lab_pred         (other_pos),
      .assign_track_match_valid(update_match_valid),
      .assign_track_match_ready(update_match_ready),
      .assign_track_match      (update_match),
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
      .merge_rotating   (rotating),
      .merge_turned     (rot_turned),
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

  // Rotation, ion-lost and motion events come in separate phases of a frame
  assign track_result_event_valid = rot_event_valid || lost_event_valid || motion_event_valid;
  always_comb begin
    if (rot_event_valid) begin
      track_result_event = rot_event;
    end else if (motion_event_valid) begin
      track_result_event = motion_event;
    end else begin
      track_result_event = lost_event;
    end
  end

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
  // the merge has already written. In rotating mode the other bank's
  // positions hold the lab predictions until the merge and the lab
  // positions of the record after it, so the two never meet.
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
    if (rot_lab_write) begin
      if (bank_q) begin
        pos0_q[rot_lab_idx] <= rot_lab_pos;
      end else begin
        pos1_q[rot_lab_idx] <= rot_lab_pos;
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
    // The search treats rotating mode as 2D
    search_job.mode           = rotating ? Mode2d : frame_q.mode;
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
    state_job.clear_next = rotating && rot_word1.status.lost;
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
      .job_rotating          (rotating),
      .job_lab_pred          (rot_turned),
      .job_hold              (hold_q),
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
      .record_answer         (record_answer),
      .record_motion_on      (live_q.motion.on),
      .record_rotating       (rotating),
      .record_lab_pos        (other_pos),
      .record_hold           (hold_q),
      .record_rot0           (rotating ? rot_word0 : '0),
      .record_rot1           (rotating ? rot_word1 : '0),
      .record_done           (record_done),
      .track_result_rec_valid(track_result_rec_valid),
      .track_result_rec_ready(track_result_rec_ready),
      .track_result_rec      (track_result_rec)
  );

  // A rejected frame repeats the last answer without its reorder and acquired flags
  always_comb begin
    record_answer = search_answer;
    if (hold_q) begin
      record_answer.word2[57:56] = '0;
    end
  end

  // Match beats reach the update directly, or in rotating mode held until the lock decision
  assign update_start             = rotating ? rot_update_start : assign_start;
  assign update_match_valid       = rotating ? rot_replay_valid : assign_track_match_valid;
  assign update_match             = rotating ? rot_replay : assign_track_match;
  assign assign_track_match_ready = rotating || update_match_ready;

  pxt_track_rotate u_rotate (
      .clk               (clk),
      .rst_n             (rst_n),
      .rot_start         (rot_start),
      .rot_acquire       (clear),
      .rot_frame_num     (frame_q.frame_num),
      .rot_step          (frame_q.rot_step),
      .rot_step_changed  (frame_q.rot_step != prev_step_q),
      .rot_center_x      (frame_q.rot_center_x),
      .rot_center_y      (frame_q.rot_center_y),
      .rot_win_x0        (frame_q.win_x0),
      .rot_win_y0        (frame_q.win_y0),
      .rot_live          (live_q.rot),
      .rot_sites         (clear ? '0 : held_q),
      .rot_ions          (kept_q),
      .rot_track_pos     (cur_pos),
      .rot_track_state   (cur_state),
      .rot_ion           (sorted),
      .rot_match_valid   (rotating && assign_track_match_valid),
      .rot_match         (assign_track_match),
      .rot_predict_done  (rot_predict_done),
      .rot_update_start  (rot_update_start),
      .rot_replay_valid  (rot_replay_valid),
      .rot_replay        (rot_replay),
      .rot_reject        (rot_reject),
      .rot_out_start     (rot_out_start_q),
      .rot_out_sites     (held_q),
      .rot_out_done      (rot_out_done),
      .rot_lab_write     (rot_lab_write),
      .rot_lab_idx       (rot_lab_idx),
      .rot_lab_pos       (rot_lab_pos),
      .rot_turned        (rot_turned),
      .rot_pending_clear (rot_pending_clear),
      .rot_event_valid   (rot_event_valid),
      .rot_event         (rot_event),
      .rot_count_coasted (track_count_rot_coasted),
      .rot_count_rejected(track_count_rot_rejected),
      .rot_count_lost    (track_count_rot_lost),
      .rot_angle         (track_regs_rot_angle),
      .rot_rate          (track_regs_rot_rate),
      .rot_word0         (rot_word0),
      .rot_word1         (rot_word1)
  );

  // Count frames with more than 64 ions
  assign track_count_ion_overflow = (state_q == StStart) && (overflow_q || in_overflow_q);

endmodule
