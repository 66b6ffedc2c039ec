// Site beats to the permutation search

module pxt_track_search
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     search_start,
    input  pxt_perm_job_t                            search_job,
    input  pxt_track_state_t [MaxIons-1:0]           search_track_state,
    input  pxt_track_attr_t  [MaxIons-1:0]           search_attr,
    input  pxt_scores_t      [MaxIons-1:0]           search_scores,
    output logic                                     search_done,
    output pxt_perm_answer_t                         search_answer,
    output logic                                     track_perm_job_valid,
    input  logic                                     track_perm_job_ready,
    output pxt_perm_job_t                            track_perm_job,
    output logic                                     track_perm_site_valid,
    input  logic                                     track_perm_site_ready,
    output pxt_perm_site_t                           track_perm_site,
    input  logic                                     perm_track_answer_valid,
    output logic                                     perm_track_answer_ready,
    input  pxt_perm_answer_t                         perm_track_answer
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);

  pxt_perm_job_t                            job_q;
  logic                                     issue;
  logic                    [ IonIdxW-1:0]   issue_site;
  logic                                     issue_last;
  logic                                     issue_sent;
  logic                                     waiting_q;
  logic                                     done_q;
  pxt_perm_answer_t                         answer_q;

  logic                                     valid_s1;
  logic                    [ IonIdxW-1:0]   site_s1;
  // Position, velocity and coast count are not part of a site beat
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_track_state_t                         state_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     last_s1;
  logic                                     valid_s2;
  pxt_perm_site_t                           beat_s2;
  pxt_perm_site_t                           beat_compose;
  logic                    [FifoCntW-1:0]   fifo_count;

  // Beats are issued against the FIFO count, so in_ready is high on every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  pxt_track_issue #(
      .FifoDepth(FifoDepth),
      .Latency  (2)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_start     (search_start),
      .issue_sites     (search_job.sites),
      .issue_job_valid (track_perm_job_valid),
      .issue_job_ready (track_perm_job_ready),
      .issue_fifo_count(fifo_count),
      .issue_valid     (issue),
      .issue_site      (issue_site),
      .issue_last      (issue_last),
      .issue_sent      (issue_sent)
  );

  // Wait for the answer once the job and every site are issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q     <= '0;
      waiting_q <= 1'b0;
      done_q    <= 1'b0;
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      done_q   <= waiting_q && perm_track_answer_valid;
      if (search_start) begin
        job_q <= search_job;
      end
      if (issue_sent) begin
        waiting_q <= 1'b1;
      end else if (perm_track_answer_valid) begin
        waiting_q <= 1'b0;
      end
    end
  end

  // Fetch the site
  always_ff @(posedge clk) begin
    if (issue) begin
      site_s1  <= issue_site;
      state_s1 <= search_track_state[issue_site];
      last_s1  <= issue_last;
    end
  end

  // Fetch its ion
  always_comb begin
    logic present;
    present                = (state_s1.kind != KindCoast);
    beat_compose           = '0;
    beat_compose.site      = site_s1;
    beat_compose.origin    = state_s1.origin;
    beat_compose.fresh     = (state_s1.kind == KindNew);
    beat_compose.present   = present;
    beat_compose.last      = last_s1;
    if (present) begin
      beat_compose.species = state_s1.species;
      beat_compose.margin  = search_attr[state_s1.ion].margin;
      beat_compose.scores  = search_scores[state_s1.ion];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2 <= beat_compose;
    end
  end

  pxt_fifo #(
      .Width($bits(pxt_perm_site_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_ready (fifo_in_ready),
      .in_data  (beat_s2),
      .out_valid(track_perm_site_valid),
      .out_ready(track_perm_site_ready),
      .out_data (track_perm_site),
      .count    (fifo_count)
  );

  // Keep the answer for the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= '0;
    end else if (waiting_q && perm_track_answer_valid) begin
      answer_q <= perm_track_answer;
    end
  end

  assign track_perm_job          = job_q;
  assign perm_track_answer_ready = waiting_q;
  assign search_done             = done_q;
  assign search_answer           = answer_q;

endmodule
