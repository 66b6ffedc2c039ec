// Rotating-mode lock rule follower

module pxt_track_rotate_follow
  import pxt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 rot_start,
    input  logic                 rot_acquire,
    input  logic                 rot_event_valid,
    input  pxt_event_t           rot_event,
    input  logic                 rot_count_coasted,
    input  logic                 rot_count_rejected,
    input  logic                 rot_count_lost,
    output logic [RotCoastW-1:0] rejects_q,
    output logic [RotCoastW-1:0] rejects_next,
    output logic                 started_q,
    output logic                 acquire_q,
    output logic                 lost_q,
    output logic                 lost_event_q,
    output logic                 locked_event_q,
    output logic                 locked_q,        // locked before this frame
    output logic                 lost_event,
    output logic                 locked_event,
    output logic                 outcome,
    output logic                 accepted
);

  localparam int unsigned RejectMax = (1 << RotCoastW) - 1;

  logic coasted_q;
  logic rejected_q;

  assign lost_event   = rot_event_valid && rot_event.payload[EvRotLost];
  assign locked_event = rot_event_valid && rot_event.payload[EvRotLocked];
  assign outcome      = coasted_q || rejected_q;
  assign accepted     = started_q && !acquire_q && !outcome;
  assign rejects_next = (rejects_q == RotCoastW'(RejectMax)) ? rejects_q : rejects_q + 1'b1;

  // Follow the consecutive rejected frames and what each frame raised
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rejects_q      <= '0;
      started_q      <= 1'b0;
      acquire_q      <= 1'b0;
      coasted_q      <= 1'b0;
      rejected_q     <= 1'b0;
      lost_q         <= 1'b0;
      lost_event_q   <= 1'b0;
      locked_event_q <= 1'b0;
      locked_q       <= 1'b0;
    end else begin
      if (rot_start) begin
        started_q      <= 1'b1;
        acquire_q      <= rot_acquire;
        coasted_q      <= 1'b0;
        rejected_q     <= 1'b0;
        lost_q         <= 1'b0;
        lost_event_q   <= 1'b0;
        locked_event_q <= 1'b0;
        locked_q       <= !rot_acquire && (locked_q || locked_event_q);
        if (rot_acquire || accepted) begin
          rejects_q <= '0;
        end
      end else begin
        coasted_q      <= coasted_q || rot_count_coasted;
        rejected_q     <= rejected_q || rot_count_rejected;
        lost_q         <= lost_q || rot_count_lost;
        lost_event_q   <= lost_event_q || lost_event;
        locked_event_q <= locked_event_q || locked_event;
        if (rot_count_rejected) begin
          rejects_q <= rot_count_lost ? '0 : rejects_next;
        end
      end
    end
  end

endmodule
