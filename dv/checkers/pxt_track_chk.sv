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
    input logic            track_result_rec_valid,
    input logic            track_result_rec_ready,
    input pxt_rec_word_t   track_result_rec,
    input logic            track_result_event_valid,
    input pxt_event_t      track_result_event,
    input logic            track_count_ion_lost
);

  logic rec_fire;
  assign rec_fire = track_result_rec_valid && track_result_rec_ready;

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

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fit_track_ready,
        track_assign_job_valid,
        track_assign_cost_valid,
        assign_track_match_ready,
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

  // Record framing: four header words, two words a site, last on the final one
  int unsigned                 words_seen;
  int unsigned                 words_due;
  logic        [FrameNumW-1:0] rec_frame;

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
