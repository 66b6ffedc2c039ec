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
    input logic            track_count_ion_lost
);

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
      track_result_event_valid |->
      track_result_event.kind == EvIonLost && track_result_event.merged == '0 &&
      track_result_event.payload[EvPayloadW-1:IonIdxW] == '0)
  else $error("pxt_track_chk %m: malformed ion-lost event");

  a_lost_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_count_ion_lost == track_result_event_valid)
  else $error("pxt_track_chk %m: lost counter pulse without its event");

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

  // Record framing: four header words, two words a site, last on the final one

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen <= 0;
      words_due  <= 0;
      rec_frame  <= '0;
    end else if (rec_fire) begin
      if (words_seen == 0) begin
        words_due <= RecHeaderWords + RecEntryWords * int'(track_result_rec.data[39:32]);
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
        if (track_result_rec.last !=
            (RecHeaderWords + RecEntryWords * int'(track_result_rec.data[39:32]) == 1)) begin
          $error("pxt_track_chk %m: last wrong on word 0");
        end
      end else if (track_result_rec.last != (words_seen + 1 == words_due)) begin
        $error("pxt_track_chk %m: last %0b on word %0d of %0d", track_result_rec.last, words_seen,
               words_due);
      end
      words_seen <= track_result_rec.last ? 0 : words_seen + 1;
    end
  end

endmodule
