// Bound checker for pxt_perm

module pxt_perm_chk
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             track_perm_job_valid,
    input logic                             track_perm_job_ready,
    input pxt_perm_job_t                    track_perm_job,
    input logic                             track_perm_site_valid,
    input logic                             track_perm_site_ready,
    input pxt_perm_site_t                   track_perm_site,
    input logic                             perm_track_answer_valid,
    input logic                             perm_track_answer_ready,
    input pxt_perm_answer_t                 perm_track_answer,
    input logic                             perm_result_event_valid,
    input pxt_event_t                       perm_result_event,
    input logic                             perm_result_report_valid,
    input logic                             perm_result_report_ready,
    input pxt_event_t                       perm_result_report,
    input logic                             events_frame_valid,
    input logic             [FrameNumW-1:0] events_frame_num,
    input logic                             events_declare,
    input logic             [  IonCntW-1:0] events_acquired,
    input logic                             events_raise_new,
    input logic                             events_hold_valid,
    input logic             [ EvMergeW-1:0] events_hold_count
);

  // Hold every offer until it is taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_perm_job_valid && !track_perm_job_ready |=> track_perm_job_valid && $stable(
      track_perm_job
  ))
  else $error("pxt_perm_chk %m: job offer changed before ready");

  a_site_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_perm_site_valid && !track_perm_site_ready |=> track_perm_site_valid && $stable(
      track_perm_site
  ))
  else $error("pxt_perm_chk %m: site beat changed before ready");

  a_answer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_track_answer_valid && !perm_track_answer_ready |=> perm_track_answer_valid && $stable(
      perm_track_answer
  ))
  else $error("pxt_perm_chk %m: answer changed before ready");

  a_report_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_result_report_valid && !perm_result_report_ready |=> perm_result_report_valid &&
      $stable(
      perm_result_report
  ))
  else $error("pxt_perm_chk %m: order report changed before ready");

  // Event kinds on each port
  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_result_event_valid |-> perm_result_event.kind inside {EvOrderAcquired, EvReorder})
  else $error("pxt_perm_chk %m: event of a foreign kind");

  a_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_result_report_valid |-> perm_result_report.kind == EvOrderReport &&
      perm_result_report.merged == '0)
  else $error("pxt_perm_chk %m: order report of the wrong kind or merged");

  // Reorder events are at least a quiet period apart, so the queue's merge
  // answer always arrives before the next one
  a_reorder_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_result_event_valid && perm_result_event.kind == EvReorder |=>
      !(perm_result_event_valid && perm_result_event.kind == EvReorder) [* 4])
  else $error("pxt_perm_chk %m: reorder events too close together");

  // A series never overlaps a reorder event
  a_series_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_result_report_valid |-> !(perm_result_event_valid && perm_result_event.kind == EvReorder))
  else $error("pxt_perm_chk %m: reorder event during an order-report series");

  // Reserved answer bit
  a_site_confirmed_species :
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_track_answer_valid |-> perm_track_answer.word3[63] == 1'b0)
  else $error("pxt_perm_chk %m: reserved answer bit set");

  // Formal properties
  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) events_frame_valid |=> !events_frame_valid)
  else $error("pxt_perm_chk %m: search ended frames in two adjacent cycles");

  a_reorder_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_frame_valid && events_declare |=>
      (perm_result_event_valid && perm_result_event.kind == EvReorder) ||
      (events_hold_valid && events_hold_count != '0))
  else $error("pxt_perm_chk %m: reorder neither raised nor held");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_hold_valid && !events_raise_new |=>
      events_hold_valid || (perm_result_event_valid && perm_result_event.kind == EvReorder))
  else $error("pxt_perm_chk %m: held reorder dropped");

  // Frame number of a reorder raised at once
  logic [FrameNumW-1:0] frame_num_q;

  always_ff @(posedge clk) begin
    frame_num_q <= events_frame_num;
  end

  a_reorder_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_frame_valid && events_declare && events_raise_new |=>
      perm_result_event_valid && perm_result_event.kind == EvReorder &&
      perm_result_event.frame_num == frame_num_q)
  else
    $error(
        "pxt_perm_chk %m: direct reorder of frame %0d carries frame %0d",
        frame_num_q,
        perm_result_event.frame_num
    );

  a_acquired_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_frame_valid && events_acquired != '0 |=> ##1
      perm_result_event_valid && perm_result_event.kind == EvOrderAcquired)
  else $error("pxt_perm_chk %m: order-acquired event dropped");

endmodule
