// Rotating-mode lock rule formal properties

module pxt_track_rotate_prop
  import pxt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          rot_start,
    input logic          rot_acquire,
    input pxt_rot_live_t rot_live,
    input logic          rot_out_start,
    input logic          rot_out_done,
    input logic          rot_event_valid,
    input pxt_event_t    rot_event,
    input logic          rot_count_coasted,
    input logic          rot_count_rejected,
    input logic          rot_count_lost
);

  logic          [RotCoastW-1:0] rejects_q;
  logic          [RotCoastW-1:0] rejects_next;
  logic                          started_q;
  logic                          acquire_q;
  logic                          lost_q;
  logic                          lost_event_q;
  logic                          locked_event_q;
  logic                          locked_q;
  logic                          lost_event;
  logic                          locked_event;
  logic                          outcome;
  logic                          accepted;
  logic                          flight_q;
  logic                          out_asked_q;
  pxt_rot_live_t                 live_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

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

  // Frames one at a time, each with one output pass, live values held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q    <= 1'b0;
      out_asked_q <= 1'b0;
      live_q      <= '0;
    end else if (rot_start) begin
      flight_q    <= 1'b1;
      out_asked_q <= 1'b0;
      live_q      <= rot_live;
    end else begin
      if (rot_out_done) begin
        flight_q <= 1'b0;
      end
      if (rot_out_start) begin
        out_asked_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(rot_start && flight_q));
      assume (!(rot_out_start && (out_asked_q || !flight_q || rot_start)));
      assume (!flight_q || rot_live == live_q);
    end
  end

  // The lock rule's counts and the rotation events
  always_comb begin
    if (rst_n) begin
      assert (!rot_count_rejected || rot_count_lost == (rejects_next >= rot_live.coast));
      assert (!rot_count_lost || rot_count_rejected);
      assert (!(rot_count_coasted && rot_count_rejected));
      assert (!(rot_count_coasted || rot_count_rejected)
              || (!outcome && started_q && !acquire_q && !rot_start));
      assert (!rot_event_valid || (rot_event.kind == EvRotation && rot_event.merged == '0
              && lost_event != locked_event && rot_event.payload[EvPayloadW-1:2] == '0));
      assert (!(lost_event && lost_event_q));
      assert (!(locked_event && (locked_event_q || locked_q)));
      assert (!lost_event || lost_q || rot_count_lost);
      assert (!(rot_start && started_q) || lost_event_q == lost_q);
      assert (!(rot_start && started_q) || locked_event_q == (accepted && !locked_q));
    end
  end

  // Reach a loss on the second rejected frame, a coasted frame inside a run
  // and a locked event
  always_comb begin
    if (rst_n) begin
      cover (rot_count_lost && rejects_q == RotCoastW'(1));
      cover (rot_count_coasted && rejects_q != '0);
      cover (locked_event);
    end
  end

endmodule

bind pxt_track_rotate pxt_track_rotate_prop u_pxt_track_rotate_prop (
    .clk               (clk),
    .rst_n             (rst_n),
    .rot_start         (rot_start),
    .rot_acquire       (rot_acquire),
    .rot_live          (rot_live),
    .rot_out_start     (rot_out_start),
    .rot_out_done      (rot_out_done),
    .rot_event_valid   (rot_event_valid),
    .rot_event         (rot_event),
    .rot_count_coasted (rot_count_coasted),
    .rot_count_rejected(rot_count_rejected),
    .rot_count_lost    (rot_count_lost)
);
