// Rotating-mode lock rule checker

module pxt_track_rotate_chk
  import pxt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          rot_start,
    input logic          rot_acquire,
    input pxt_rot_live_t rot_live,
    input logic          rot_event_valid,
    input pxt_event_t    rot_event,
    input logic          rot_count_coasted,
    input logic          rot_count_rejected,
    input logic          rot_count_lost
);

  logic [RotCoastW-1:0] rejects_q;
  logic [RotCoastW-1:0] rejects_next;
  logic                 started_q;
  logic                 acquire_q;
  logic                 lost_q;
  logic                 lost_event_q;
  logic                 locked_event_q;
  logic                 locked_q;
  logic                 lost_event;
  logic                 locked_event;
  logic                 outcome;
  logic                 accepted;

  // Follow the consecutive rejected frames and what each frame raised
  pxt_track_rotate_follow u_follow (
      .clk               (clk),
      .rst_n             (rst_n),
      .rot_start         (rot_start),
      .rot_acquire       (rot_acquire),
      .rot_event_valid   (rot_event_valid),
      .rot_event         (rot_event),
      .rot_count_coasted (rot_count_coasted),
      .rot_count_rejected(rot_count_rejected),
      .rot_count_lost    (rot_count_lost),
      .rejects_q         (rejects_q),
      .rejects_next      (rejects_next),
      .started_q         (started_q),
      .acquire_q         (acquire_q),
      .lost_q            (lost_q),
      .lost_event_q      (lost_event_q),
      .locked_event_q    (locked_event_q),
      .locked_q          (locked_q),
      .lost_event        (lost_event),
      .locked_event      (locked_event),
      .outcome           (outcome),
      .accepted          (accepted)
  );

  // Loss on the ROT_COAST-th rejected frame in a row, and only on a rejected one
  a_lost_at_coast :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_count_rejected |-> rot_count_lost == (rejects_next >= rot_live.coast))
  else
    $error(
        "pxt_track_rotate_chk %m: loss not on rejected frame %0d of ROT_COAST %0d",
        rejects_next,
        rot_live.coast
    );

  a_lost_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) rot_count_lost |-> rot_count_rejected)
  else $error("pxt_track_rotate_chk %m: loss without a rejected frame");

  // One outcome a frame, none on an acquiring frame or outside a frame
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_count_coasted || rot_count_rejected |->
      !(rot_count_coasted && rot_count_rejected) && !outcome && started_q && !acquire_q
      && !rot_start)
  else $error("pxt_track_rotate_chk %m: second outcome in a frame, or one on an acquiring frame");

  // Rotation events: well formed, one of each kind a frame at most
  a_event_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_event_valid |-> rot_event.kind == EvRotation && rot_event.merged == '0
      && (lost_event != locked_event) && rot_event.payload[EvPayloadW-1:2] == '0)
  else $error("pxt_track_rotate_chk %m: malformed rotation event");

  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lost_event && lost_event_q) && !(locked_event && (locked_event_q || locked_q)))
  else $error("pxt_track_rotate_chk %m: second lost or locked event");

  a_lost_event :
  assert property (@(posedge clk) disable iff (!rst_n) lost_event |-> lost_q || rot_count_lost)
  else $error("pxt_track_rotate_chk %m: lost event before its loss");

  // At the next frame: a lost event for every loss, a locked event on the
  // first accepted frame after a clear and on no other
  a_lost_event_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rot_start |-> lost_event_q == lost_q)
  else $error("pxt_track_rotate_chk %m: loss without its lost event");

  a_locked_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_start && started_q |-> locked_event_q == (accepted && !locked_q))
  else $error("pxt_track_rotate_chk %m: locked event on the wrong frame");

  c_lost_at_coast_three :
  cover property (@(posedge clk) disable iff (!rst_n)
      rot_count_lost && rot_live.coast == RotCoastW'(3));

  c_coasted_between_rejects :
  cover property (@(posedge clk) disable iff (!rst_n) rot_count_coasted && rejects_q != '0);

endmodule
