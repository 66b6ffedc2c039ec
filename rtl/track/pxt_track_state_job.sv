// Job and site beats to the state discriminator

module pxt_track_state_job
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_start,
    input  pxt_state_job_t                               job_fields,
    input  pxt_track_pos_t   [MaxIons-1:0]               job_track_pos,
    input  pxt_track_state_t [MaxIons-1:0]               job_track_state,
    input  logic             [MaxIons-1:0]               job_conf,
    input  logic             [MaxIons-1:0][SpeciesW-1:0] job_conf_species,
    input  logic                                         job_rotating,
    input  pxt_track_pos_t   [MaxIons-1:0]               job_lab_pred,
    input  logic                                         job_hold,
    output logic                                         job_done,
    output logic                                         track_state_job_valid,
    input  logic                                         track_state_job_ready,
    output pxt_state_job_t                               track_state_job,
    output logic                                         track_state_site_valid,
    input  logic                                         track_state_site_ready,
    output pxt_state_site_t                              track_state_site
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);

  pxt_state_job_t                  job_q;
  logic                            issue;
  logic             [ IonIdxW-1:0] issue_site;
  logic                            issue_last;
  logic                            issue_sent;
  logic                            site_fire;
  logic                            done_q;

  logic                            valid_s1;
  logic             [ IonIdxW-1:0] site_s1;
  pxt_track_pos_t                  pos_s1;
  // Only the velocity, species, kind and origin go into a site beat
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_track_state_t                state_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            conf_s1;
  logic             [SpeciesW-1:0] conf_species_s1;
  logic                            last_s1;
  logic                            valid_s2;
  pxt_state_site_t                 beat_s2;
  logic             [FifoCntW-1:0] fifo_count;

  // Beats are issued against the FIFO count, so in_ready is high on every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign site_fire = track_state_site_valid && track_state_site_ready;

  pxt_track_issue #(
      .FifoDepth(FifoDepth),
      .Latency  (2)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_start     (job_start),
      .issue_sites     (job_fields.sites),
      .issue_job_valid (track_state_job_valid),
      .issue_job_ready (track_state_job_ready),
      .issue_fifo_count(fifo_count),
      .issue_valid     (issue),
      .issue_site      (issue_site),
      .issue_last      (issue_last),
      .issue_sent      (issue_sent)
  );

  // Finish on the job of an empty table or on the last site beat taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q    <= '0;
      done_q   <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      done_q   <= (issue_sent && job_q.sites == '0) || (site_fire && track_state_site.last);
      if (job_start) begin
        job_q <= job_fields;
      end
    end
  end

  // Fetch the site and its answer. In rotating mode take the lab prediction
  // with no velocity, which the predict stage passes through unchanged.
  always_ff @(posedge clk) begin
    if (issue) begin
      site_s1  <= issue_site;
      state_s1 <= job_track_state[issue_site];
      if (job_rotating) begin
        pos_s1         <= job_lab_pred[issue_site];
        state_s1.vel_x <= '0;
        state_s1.vel_y <= '0;
      end else begin
        pos_s1 <= job_track_pos[issue_site];
      end
      conf_s1         <= job_conf[issue_site];
      conf_species_s1 <= job_conf_species[issue_site];
      last_s1         <= issue_last;
    end
  end

  // Predict the next frame
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2.site <= site_s1;
      if (job_hold) begin
        beat_s2.origin <= site_s1;
        beat_s2.fresh  <= 1'b0;
      end else begin
        beat_s2.origin <= (state_s1.kind == KindNew) ? '0 : state_s1.origin;
        beat_s2.fresh  <= (state_s1.kind == KindNew);
      end
      beat_s2.species      <= state_s1.species;
      beat_s2.confirmed    <= conf_s1;
      beat_s2.conf_species <= conf_s1 ? conf_species_s1 : '0;
      beat_s2.pred_x       <= predict(pos_s1.x, state_s1.vel_x);
      beat_s2.pred_y       <= predict(pos_s1.y, state_s1.vel_y);
      beat_s2.last         <= last_s1;
    end
  end

  pxt_fifo #(
      .Width($bits(pxt_state_site_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_ready (fifo_in_ready),
      .in_data  (beat_s2),
      .out_valid(track_state_site_valid),
      .out_ready(track_state_site_ready),
      .out_data (track_state_site),
      .count    (fifo_count)
  );

  assign track_state_job = job_q;
  assign job_done        = done_q;

endmodule
