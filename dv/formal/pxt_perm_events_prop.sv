// Permutation search event formal properties

module pxt_perm_events_prop
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       events_frame_valid,
    input logic       [FrameNumW-1:0] events_frame_num,
    input logic                       events_declare,
    input logic       [  IonCntW-1:0] events_acquired,
    input logic                       perm_result_event_valid,
    input pxt_event_t                 perm_result_event,
    input logic                       perm_result_report_valid,
    input logic                       perm_result_report_ready,
    input pxt_event_t                 perm_result_report,
    // Internal state
    input logic                       raise_new,
    input logic                       release_hold,
    input logic                       hold_valid,
    input logic       [ EvMergeW-1:0] hold_count
);

  logic                       frame_seen_q;
  logic                       reorder_new;
  logic                       take;
  // The solver drives the pick
  /* verilator lint_off UNDRIVEN */
  (* anyseq *)
  logic                       pick;
  /* verilator lint_on UNDRIVEN */
  logic                       token_q;
  logic                       token_held_q;
  logic                       token_out_q;
  logic                       token_direct_q;
  logic       [FrameNumW-1:0] token_frame_q;
  logic                       acq_q;
  logic                       acq_out_q;
  logic                       report_wait_q;
  pxt_event_t                 report_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign reorder_new = events_frame_valid && events_declare;
  assign take = reorder_new && pick && !token_q;

  // Follow one declared reorder, every acquisition and the held report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seen_q   <= 1'b0;
      token_q        <= 1'b0;
      token_held_q   <= 1'b0;
      token_out_q    <= 1'b0;
      token_direct_q <= 1'b0;
      token_frame_q  <= '0;
      acq_q          <= 1'b0;
      acq_out_q      <= 1'b0;
      report_wait_q  <= 1'b0;
      report_q       <= '0;
    end else begin
      frame_seen_q  <= events_frame_valid;
      token_out_q   <= 1'b0;
      acq_q         <= events_frame_valid && events_acquired != '0;
      acq_out_q     <= acq_q;
      report_wait_q <= perm_result_report_valid && !perm_result_report_ready;
      report_q      <= perm_result_report;
      if (take) begin
        token_q        <= 1'b1;
        token_held_q   <= !raise_new;
        token_out_q    <= raise_new;
        token_direct_q <= raise_new;
        token_frame_q  <= events_frame_num;
      end else if (token_out_q) begin
        token_q        <= 1'b0;
        token_direct_q <= 1'b0;
      end else if (token_held_q && release_hold) begin
        token_held_q <= 1'b0;
        token_out_q  <= 1'b1;
      end
    end
  end

  // Environment: the search ends a frame at most every other cycle
  always_comb begin
    if (rst_n) begin
      assume (!(events_frame_valid && frame_seen_q));
    end
  end

  // Reach a reorder held behind a waiting report, one raised after merges,
  // and an acquisition beside a waiting report
  always_comb begin
    if (rst_n) begin
      cover (token_held_q && report_wait_q);
      cover (token_held_q && release_hold && hold_count > EvMergeW'(1));
      cover (acq_out_q && report_wait_q);
    end
  end

  // Reorders and acquisitions are raised or held, never dropped, and a
  // report holds until it is taken
  always_comb begin
    if (rst_n) begin
      assert (!token_held_q || (hold_valid && hold_count != '0));
      assert (!token_out_q || (perm_result_event_valid && perm_result_event.kind == EvReorder));
      assert (!(token_out_q && token_direct_q) || perm_result_event.frame_num == token_frame_q);
      assert (!acq_out_q || (perm_result_event_valid && perm_result_event.kind == EvOrderAcquired));
      assert (!report_wait_q || (perm_result_report_valid && perm_result_report == report_q));
    end
  end

endmodule

bind pxt_perm_events pxt_perm_events_prop u_pxt_perm_events_prop (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .events_frame_valid      (events_frame_valid),
    .events_frame_num        (events_frame_num),
    .events_declare          (events_declare),
    .events_acquired         (events_acquired),
    .perm_result_event_valid (perm_result_event_valid),
    .perm_result_event       (perm_result_event),
    .perm_result_report_valid(perm_result_report_valid),
    .perm_result_report_ready(perm_result_report_ready),
    .perm_result_report      (perm_result_report),
    .raise_new               (raise_new),
    .release_hold            (release_hold),
    .hold_valid              (hold_valid_q),
    .hold_count              (hold_count_q)
);
