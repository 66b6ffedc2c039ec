// Bound checker for pxt_track

module pxt_track_chk
  import pxt_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            fit_track_valid,
    input logic            fit_track_ready,
    input pxt_ion_beat_t   fit_track_beat,
    input logic            track_assign_job_valid,
    input logic            track_assign_job_ready,
    input pxt_assign_job_t track_assign_job,
    input logic            track_assign_cost_valid,
    input logic            track_assign_cost_ready,
    input pxt_cost_row_t   track_assign_cost,
    input logic            assign_track_match_valid,
    input logic            assign_track_match_ready,
    input pxt_match_t      assign_track_match,
    input logic            track_state_job_valid,
    input logic            track_state_job_ready,
    input pxt_state_job_t  track_state_job,
    input logic            track_state_site_valid,
    input logic            track_state_site_ready,
    input pxt_state_site_t track_state_site,
    input logic            track_result_rec_valid,
    input logic            track_result_rec_ready,
    input pxt_rec_word_t   track_result_rec,
    input logic            track_result_event_valid,
    input pxt_event_t      track_result_event,
    input logic            track_count_ion_lost,
    input logic [MaxSpecies-1:0] motion_on,
    input logic            lost_event_valid,
    input logic            motion_event_valid,
    // Site and record FIFOs, pushed against their counts
    input logic            perm_site_push,
    input logic            perm_site_push_ready,
    input logic            state_site_push,
    input logic            state_site_push_ready,
    input logic            rec_push,
    input logic            rec_push_ready,
    input pxt_rec_word_t   rec_push_data,
    // Rotating mode
    input logic            track_count_rot_coasted,
    input logic            track_count_rot_rejected,
    input logic            track_count_rot_lost,
    input logic [AngleW-1:0] track_regs_rot_angle,
    input logic [AngleW-1:0] track_regs_rot_rate,
    input logic            rotating,
    input logic            rot_hold,
    input logic            rot_match_valid,
    input logic            update_open,
    input logic            update_start,
    input logic            update_match_valid,
    input pxt_match_t      update_match,
    input logic [IonCntW-1:0] rot_sites,
    input logic            merge_start,
    input logic            search_start,
    input logic            shift_start,
    input logic            cordic_start,
    input logic            cordic_busy,
    input logic            pass_start,
    input logic            pass_issuing,
    input logic            pass_sum_beat,
    input logic [3:0]      pass_flight,
    input logic            lab_write,
    input logic            merge_write
);

  localparam int unsigned RisingBit = IonIdxW;
  localparam int unsigned AlarmBit = 61;

  logic rec_fire;
  logic state_job_fire;
  logic state_site_fire;
  assign rec_fire = track_result_rec_valid && track_result_rec_ready;
  assign state_job_fire = track_state_job_valid && track_state_job_ready;
  assign state_site_fire = track_state_site_valid && track_state_site_ready;

  // Hold every offer until it is taken
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_track_valid && !fit_track_ready |=> fit_track_valid && $stable(
      fit_track_beat
  ))
  else $error("pxt_track_chk %m: ion beat offer changed before ready");

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_assign_job_valid && !track_assign_job_ready |=>
      track_assign_job_valid && $stable(
      track_assign_job
  ))
  else $error("pxt_track_chk %m: job offer changed before ready");

  a_cost_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_assign_cost_valid && !track_assign_cost_ready |=>
      track_assign_cost_valid && $stable(
      track_assign_cost
  ))
  else $error("pxt_track_chk %m: cost row offer changed before ready");

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_rec_valid && !track_result_rec_ready |=>
      track_result_rec_valid && $stable(
      track_result_rec
  ))
  else $error("pxt_track_chk %m: record word offer changed before ready");

  a_state_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_state_job_valid && !track_state_job_ready |=>
      track_state_job_valid && $stable(
      track_state_job
  ))
  else $error("pxt_track_chk %m: state job offer changed before ready");

  a_state_site_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_state_site_valid && !track_state_site_ready |=>
      track_state_site_valid && $stable(
      track_state_site
  ))
  else $error("pxt_track_chk %m: state site offer changed before ready");

  a_state_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) track_state_job_valid |-> !$isunknown(
      track_state_job
  ))
  else $error("pxt_track_chk %m: X on a state job");

  a_state_site_known :
  assert property (@(posedge clk) disable iff (!rst_n) track_state_site_valid |-> !$isunknown(
      track_state_site
  ))
  else $error("pxt_track_chk %m: X on a state site beat");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fit_track_ready,
        track_assign_job_valid,
        track_assign_cost_valid,
        assign_track_match_ready,
        track_state_job_valid,
        track_state_site_valid,
        track_result_rec_valid,
        track_result_event_valid,
        track_count_ion_lost
      }
  ))
  else $error("pxt_track_chk %m: X on a control output");

  a_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) track_result_rec_valid |-> !$isunknown(
      track_result_rec
  ))
  else $error("pxt_track_chk %m: X on a record word");

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_event_valid |-> track_result_event.kind inside {EvIonLost, EvMotion, EvRotation})
  else $error("pxt_track_chk %m: event of kind %0d", track_result_event.kind);

  a_lost_event_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_event_valid && track_result_event.kind == EvIonLost |->
      track_result_event.merged == '0 &&
      track_result_event.payload[EvPayloadW-1:IonIdxW] == '0)
  else $error("pxt_track_chk %m: malformed ion-lost event");

  // A rotation event carries locked or lost, never both, and only in rotating mode
  a_rot_event_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_event_valid && track_result_event.kind == EvRotation |->
      rotating && track_result_event.merged == '0 &&
      (track_result_event.payload == EvPayloadW'(1 << EvRotLocked) ||
       track_result_event.payload == EvPayloadW'(1 << EvRotLost)))
  else $error("pxt_track_chk %m: malformed rotation event");

  a_rot_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_count_rot_lost == (track_result_event_valid &&
      track_result_event.kind == EvRotation && track_result_event.payload[EvRotLost]))
  else $error("pxt_track_chk %m: rotation-lost counter pulse without its event");

  a_rot_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_count_rot_coasted && track_count_rot_rejected) &&
      (track_count_rot_lost -> track_count_rot_rejected) &&
      ((track_count_rot_coasted || track_count_rot_rejected) -> rotating))
  else $error("pxt_track_chk %m: rotation counter pulses %0b%0b%0b", track_count_rot_coasted,
               track_count_rot_rejected, track_count_rot_lost);

  // ROT_ANGLE and ROT_RATE move only in rotating mode
  a_rot_regs_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$stable({track_regs_rot_angle, track_regs_rot_rate}) |-> rotating)
  else $error("pxt_track_chk %m: ROT_ANGLE or ROT_RATE changed outside rotating mode");

  // Rotating mode holds the assignment's beats and replays them after the lock decision
  a_rot_beats_held :
  assert property (@(posedge clk) disable iff (!rst_n) rot_match_valid |-> !update_open)
  else $error("pxt_track_chk %m: match beat reached the update before the lock decision");

  // A rejected frame moves no track and asks no search
  a_rot_hold_skips :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_hold |-> !update_start && !merge_start && !search_start)
  else $error("pxt_track_chk %m: rejected frame started the update, merge or search");

  a_rot_no_shift :
  assert property (@(posedge clk) disable iff (!rst_n) rotating |-> !shift_start)
  else $error("pxt_track_chk %m: origin shift in rotating mode");

  a_cordic_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_start |-> !cordic_busy)
  else $error("pxt_track_chk %m: CORDIC started while busy");

  a_pass_restart :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !pass_issuing)
  else $error("pxt_track_chk %m: turn pass started over one still issuing");

  // A matched beat of the sums takes the item slot and would drop a pass item
  a_pass_sum_apart :
  assert property (@(posedge clk) disable iff (!rst_n) pass_sum_beat |-> !pass_issuing)
  else $error("pxt_track_chk %m: matched sums beat while a turn pass is issuing");

  // Lab vectors share the other bank with the merge, in phases apart
  a_lab_merge_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(lab_write && merge_write))
  else $error("pxt_track_chk %m: lab vector and merge write the other bank in one cycle");

  a_pass_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pass_flight != 4'hf)
  else $error("pxt_track_chk %m: turn pass in-flight count at its limit");

  a_motion_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_result_event_valid && track_result_event.kind == EvMotion |->
      track_result_event.merged == '0 &&
      track_result_event.payload[EvPayloadW-1:RisingBit+1] == '0)
  else $error("pxt_track_chk %m: malformed motion event");

  a_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_count_ion_lost == (track_result_event_valid && track_result_event.kind == EvIonLost))
  else $error("pxt_track_chk %m: lost counter pulse without its event");

  // Keep the rotation, ion-lost and motion events apart
  // They share the event output, so an event beside another would be lost.
  a_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({lost_event_valid, motion_event_valid,
                track_result_event_valid && track_result_event.kind == EvRotation}))
  else $error("pxt_track_chk %m: two event kinds in one cycle");

  // Accept every push into the site and record FIFOs
  // Their producers issue against the FIFO count and leave in_ready unused.
  a_perm_site_push :
  assert property (@(posedge clk) disable iff (!rst_n) perm_site_push |-> perm_site_push_ready)
  else $error("pxt_track_chk %m: search site FIFO refused a beat");

  a_state_site_push :
  assert property (@(posedge clk) disable iff (!rst_n) state_site_push |-> state_site_push_ready)
  else $error("pxt_track_chk %m: state site FIFO refused a beat");

  a_rec_push :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_push_ready)
  else $error("pxt_track_chk %m: record FIFO refused a word");

  int unsigned                 words_seen;
  int unsigned                 words_due;
  logic        [FrameNumW-1:0] rec_frame;

  // State job framing: the job, then its sites in order, all before the record
  int unsigned                 sites_left;
  int unsigned                 site_next;
  logic                        job_seen;
  logic        [FrameNumW-1:0] job_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sites_left <= 0;
      site_next  <= 0;
      job_seen   <= 1'b0;
      job_frame  <= '0;
    end else begin
      if (state_job_fire) begin
        if (sites_left != 0) begin
          $error("pxt_track_chk %m: state job with %0d site beats of the last one due", sites_left);
        end
        if (int'(track_state_job.sites) > MaxIons) begin
          $error("pxt_track_chk %m: state job of %0d sites", track_state_job.sites);
        end
        sites_left <= int'(track_state_job.sites);
        site_next  <= 0;
        job_seen   <= 1'b1;
        job_frame  <= track_state_job.frame_num;
      end
      if (state_site_fire) begin
        if (sites_left == 0 || state_job_fire) begin
          $error("pxt_track_chk %m: state site beat without its job");
        end else begin
          if (int'(track_state_site.site) != site_next) begin
            $error("pxt_track_chk %m: state site beat %0d where %0d is due", track_state_site.site,
                   site_next);
          end
          if (track_state_site.last != (sites_left == 1)) begin
            $error("pxt_track_chk %m: last %0b on state site beat %0d", track_state_site.last,
                   track_state_site.site);
          end
          sites_left <= sites_left - 1;
          site_next  <= site_next + 1;
        end
      end
      if (rec_fire && words_seen == 0) begin
        if (!job_seen || job_frame != track_result_rec.frame_num || sites_left != 0 ||
            state_job_fire || state_site_fire) begin
          $error("pxt_track_chk %m: record of frame %0d before its state job and site beats",
                 track_result_rec.frame_num);
        end
        job_seen <= 1'b0;
      end
    end
  end

  // Event order of a frame: ion-lost events, then motion events in site order,
  // all before the frame's first record word
  logic                        motion_seen;
  logic                        other_seen;
  logic                        rot_seen;
  int unsigned                 motion_last_site;
  logic                        rec_frame_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      motion_seen      <= 1'b0;
      other_seen       <= 1'b0;
      rot_seen         <= 1'b0;
      motion_last_site <= 0;
      rec_frame_valid  <= 1'b0;
    end else begin
      if (track_result_event_valid) begin
        other_seen <= other_seen || (track_result_event.kind != EvRotation);
        rot_seen   <= rot_seen || (track_result_event.kind == EvRotation);
      end
      if (track_result_event_valid) begin
        if (rec_frame_valid && track_result_event.frame_num == rec_frame) begin
          $error("pxt_track_chk %m: event of frame %0d after its first record word",
                 track_result_event.frame_num);
        end
        if (track_result_event.kind == EvRotation) begin
          if (motion_seen || other_seen || rot_seen) begin
            $error("pxt_track_chk %m: rotation event after another event of its frame");
          end
        end else if (track_result_event.kind == EvMotion) begin
          if (motion_seen && int'(track_result_event.payload[IonIdxW-1:0]) <= motion_last_site) begin
            $error("pxt_track_chk %m: motion event of site %0d after site %0d",
                   track_result_event.payload[IonIdxW-1:0], motion_last_site);
          end
          motion_seen      <= 1'b1;
          motion_last_site <= int'(track_result_event.payload[IonIdxW-1:0]);
        end else if (motion_seen) begin
          $error("pxt_track_chk %m: ion-lost event after a motion event of its frame");
        end
      end
      if (state_job_fire) begin
        motion_seen <= 1'b0;
        other_seen  <= 1'b0;
        rot_seen    <= 1'b0;
      end
      if (rec_fire && words_seen == 0) begin
        rec_frame_valid <= 1'b1;
        if (track_result_event_valid && track_result_event.frame_num == track_result_rec.frame_num)
        begin
          $error("pxt_track_chk %m: event of frame %0d with its first record word",
                 track_result_rec.frame_num);
        end
      end
    end
  end

  // Alarms of the held sites, followed through the state site beats. A motion
  // event changes the alarm of a site after the frame's reorder, which the site
  // beats that follow name by origin, so a rise needs a clear alarm, a fall a
  // set one, and no event concerns a lost, fresh or disabled track.
  logic [MaxIons-1:0] alarm_held;
  logic [MaxIons-1:0] alarm_next;
  logic [MaxIons-1:0] alarm_rose;
  logic [MaxIons-1:0] alarm_fell;
  logic [MaxSpecies-1:0] job_motion_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_held    <= '0;
      alarm_next    <= '0;
      alarm_rose    <= '0;
      alarm_fell    <= '0;
      job_motion_on <= '0;
    end else begin
      if (track_result_event_valid && track_result_event.kind == EvMotion) begin
        if (track_result_event.payload[RisingBit]) begin
          alarm_rose[track_result_event.payload[IonIdxW-1:0]] <= 1'b1;
        end else begin
          alarm_fell[track_result_event.payload[IonIdxW-1:0]] <= 1'b1;
        end
      end
      if (state_job_fire) begin
        job_motion_on <= motion_on;
        if (track_state_job.sites == '0) begin
          if ((alarm_rose | alarm_fell) != '0) begin
            $error("pxt_track_chk %m: motion event in frame %0d, which holds no track",
                   track_state_job.frame_num);
          end
          alarm_held <= '0;
          alarm_rose <= '0;
          alarm_fell <= '0;
        end
      end
      if (state_site_fire && sites_left != 0 && !state_job_fire) begin
        logic prior;
        logic on;
        logic result;
        int unsigned site;
        logic [MaxIons-1:0] held;
        site   = int'(track_state_site.site);
        prior = !track_state_site.fresh && alarm_held[track_state_site.origin];
        on     = job_motion_on[track_state_site.species];
        result = on && (alarm_rose[site] || (prior && !alarm_fell[site]));
        if (alarm_rose[site] && (prior || !on)) begin
          $error("pxt_track_chk %m: rising motion event of site %0d, alarm %0b, estimator %0b",
                 site, prior, on);
        end
        if (alarm_fell[site] && (!prior || !on)) begin
          $error("pxt_track_chk %m: falling motion event of site %0d, alarm %0b, estimator %0b",
                 site, prior, on);
        end
        alarm_next[site] <= result;
        if (track_state_site.last) begin
          held = alarm_next;
          held[site] = result;
          for (int unsigned later = site + 1; later < MaxIons; later++) begin
            held[later] = 1'b0;
            if (alarm_rose[later] || alarm_fell[later]) begin
              $error("pxt_track_chk %m: motion event of site %0d past the %0d sites held", later,
                     site + 1);
            end
          end
          alarm_held <= held;
          alarm_next <= '0;
          alarm_rose <= '0;
          alarm_fell <= '0;
        end
      end
    end
  end

  // Record framing: four header words, two words a site, one motion word a
  // site, two rotation words, last on the final one. A motion word past the
  // sites held is 0, and a held site's word carries the alarm that its events
  // left.
  int unsigned rec_ions;
  int unsigned rec_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ions <= 0;
      rec_held <= 0;
    end else if (rec_fire) begin
      if (words_seen == 0) begin
        rec_ions <= int'(track_result_rec.data[39:32]);
        rec_held <= int'(track_result_rec.data[47:40]);
      end else if (words_seen >= RecHeaderWords + RecEntryWords * rec_ions &&
                   words_seen < RecHeaderWords + (RecEntryWords + RecMotionWords) * rec_ions) begin
        int unsigned site;
        site = words_seen - RecHeaderWords - RecEntryWords * rec_ions;
        if (site >= rec_held && track_result_rec.data != '0) begin
          $error("pxt_track_chk %m: motion word %0d past the %0d tracks held is not 0", site,
                 rec_held);
        end
        if (site < rec_held && track_result_rec.data[AlarmBit] != alarm_held[site]) begin
          $error("pxt_track_chk %m: alarm %0b in the motion word of site %0d, events left %0b",
                 track_result_rec.data[AlarmBit], site, alarm_held[site]);
        end
      end
    end
  end


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen <= 0;
      words_due  <= 0;
      rec_frame  <= '0;
    end else if (rec_fire) begin
      if (words_seen == 0) begin
        words_due <= RecHeaderWords + (RecEntryWords + RecMotionWords) *
            int'(track_result_rec.data[39:32]) + RecRotWords;
        rec_frame <= track_result_rec.frame_num;
        if (track_result_rec.frame_num != track_result_rec.data[31:0]) begin
          $error("pxt_track_chk %m: header frame number %0d on a word of frame %0d",
                 track_result_rec.data[31:0], track_result_rec.frame_num);
        end
        if (track_result_rec.data[39:32] > MaxIons) begin
          $error("pxt_track_chk %m: record of %0d ions", track_result_rec.data[39:32]);
        end
      end else if (track_result_rec.frame_num != rec_frame) begin
        $error("pxt_track_chk %m: frame number changed inside a record");
      end
      if (track_result_rec.header != (words_seen < RecHeaderWords)) begin
        $error("pxt_track_chk %m: header %0b on word %0d", track_result_rec.header, words_seen);
      end
      if (words_seen == 0) begin
        if (track_result_rec.last != (RecHeaderWords + (RecEntryWords + RecMotionWords) *
            int'(track_result_rec.data[39:32]) + RecRotWords == 1)) begin
          $error("pxt_track_chk %m: last wrong on word 0");
        end
      end else if (track_result_rec.last != (words_seen + 1 == words_due)) begin
        $error("pxt_track_chk %m: last %0b on word %0d of %0d", track_result_rec.last, words_seen,
               words_due);
      end
      words_seen <= track_result_rec.last ? 0 : words_seen + 1;
    end
  end

  // Rotation words, checked as they enter the record FIFO while the frame is
  // still the table's own: zero outside rotating mode, and in it the angle and
  // rate that ROT_ANGLE and ROT_RATE show. Exactly one of accepted, coasted,
  // rejected and acquired is set, lost only with rejected, locked only with
  // accepted, and a frame without an angle estimate has no delta or residual.
  pxt_rec_word_t rec_push_last;
  int unsigned   rec_push_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_push_last  <= '0;
      rec_push_count <= 0;
    end else if (rec_push) begin
      pxt_rot_word0_t word0;
      pxt_rot_word1_t word1;
      rec_push_last  <= rec_push_data;
      rec_push_count <= rec_push_data.last ? 0 : rec_push_count + 1;
      if (rec_push_count == 1 && rot_hold && rec_push_data.data[39:8] != '0) begin
        $error("pxt_track_chk %m: rejected frame reports %0d matched, cost %0d",
               rec_push_data.data[15:8], rec_push_data.data[39:16]);
      end
      if (rec_push_count == 2 && rot_hold && rec_push_data.data[57:56] != '0) begin
        $error("pxt_track_chk %m: rejected frame repeats the reorder or acquired flag");
      end
      if (rec_push_data.last) begin
        word0 = rec_push_last.data;
        word1 = rec_push_data.data;
        if (!rotating && (word0 != '0 || word1 != '0)) begin
          $error("pxt_track_chk %m: rotation words are not 0 outside rotating mode");
        end
        if (rotating) begin
          if (word0.theta != track_regs_rot_angle || word0.omega != track_regs_rot_rate) begin
            $error("pxt_track_chk %m: rotation word 0 shows theta %0h omega %0h, ROT_ANGLE %0h ROT_RATE %0h",
                   word0.theta, word0.omega, track_regs_rot_angle, track_regs_rot_rate);
          end
          if (!$onehot({word1.status.accepted, word1.status.coasted, word1.status.rejected,
                        word1.status.acquired}) ||
              (word1.status.lost && !word1.status.rejected) ||
              (word1.status.locked && !word1.status.accepted) || word1.reserved != '0 ||
              word0.reserved != '0) begin
            $error("pxt_track_chk %m: rotation status %06b", word1.status);
          end
          if ((word1.status.coasted || word1.status.acquired) &&
              (word1.delta != '0 || word1.residual != '0)) begin
            $error("pxt_track_chk %m: delta or residual on a frame without an angle estimate");
          end
          if (word1.status.acquired && (word0.k != '0 || word0.used != '0 || word0.theta != '0))
          begin
            $error("pxt_track_chk %m: acquiring frame with k %0d, %0d tracks used, theta %0h",
                   word0.k, word0.used, word0.theta);
          end
          if (word1.status.rejected != rot_hold) begin
            $error("pxt_track_chk %m: rejected status %0b on a frame held %0b",
                   word1.status.rejected, rot_hold);
          end
        end
      end
    end
  end

  // Replayed match beats: every site once in order, last on the final one
  int unsigned replay_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_next <= 0;
    end else if (update_start) begin
      replay_next <= 0;
    end else if (rotating && update_match_valid) begin
      if (int'(update_match.site) != replay_next && rot_sites != '0) begin
        $error("pxt_track_chk %m: replayed beat of site %0d where %0d is due", update_match.site,
               replay_next);
      end
      if (update_match.last != (replay_next + 1 >= int'(rot_sites))) begin
        $error("pxt_track_chk %m: last %0b on replayed beat %0d of %0d", update_match.last,
               replay_next, rot_sites);
      end
      replay_next <= replay_next + 1;
    end
  end

endmodule
