// Bound checker for pxt_assign

module pxt_assign_chk
  import pxt_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       track_assign_job_valid,
    input logic                                       track_assign_job_ready,
    input pxt_assign_job_t                            track_assign_job,
    input logic                                       track_assign_cost_valid,
    input logic                                       track_assign_cost_ready,
    input pxt_cost_row_t                              track_assign_cost,
    input logic                                       assign_track_match_valid,
    input logic                                       assign_track_match_ready,
    input pxt_match_t                                 assign_track_match,
    input logic            [MaxIons-1:0]              km_held,
    input logic            [MaxIons-1:0]              km_held_real,
    input logic            [MaxIons-1:0][IonIdxW-1:0] km_held_row,
    input logic            [IonIdxW-1:0]              km_answer_site,
    input logic                                       km_answer_matched,
    input logic            [IonIdxW-1:0]              km_answer_ion
);

  logic job_fire;
  logic cost_fire;
  logic match_fire;
  assign job_fire   = track_assign_job_valid && track_assign_job_ready;
  assign cost_fire  = track_assign_cost_valid && track_assign_cost_ready;
  assign match_fire = assign_track_match_valid && assign_track_match_ready;

  // Hold the match offer until it is taken
  a_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      assign_track_match_valid && !assign_track_match_ready |=>
      assign_track_match_valid && $stable(
      assign_track_match
  ))
  else $error("pxt_assign_chk %m: match offer changed before ready");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {track_assign_job_ready, track_assign_cost_ready, assign_track_match_valid}
  ))
  else $error("pxt_assign_chk %m: X on a control output");

  a_match_known :
  assert property (@(posedge clk) disable iff (!rst_n) assign_track_match_valid |-> !$isunknown(
      assign_track_match
  ))
  else $error("pxt_assign_chk %m: X on a match beat");

  // Track each job: rows in site order, beats in site order, matching a
  // partial permutation, which in linear mode keeps the order of the ions
  logic                      job_open;
  logic                      job_linear;
  logic        [IonCntW-1:0] job_sites;
  logic        [IonCntW-1:0] job_ions;
  logic        [MaxIons-1:0] site_seen;
  logic        [MaxIons-1:0] ion_seen;
  int unsigned               rows_seen;
  int unsigned               beats_seen;
  int                        last_ion;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      job_linear <= 1'b0;
      job_sites  <= '0;
      site_seen  <= '0;
      ion_seen   <= '0;
      job_ions   <= '0;
      rows_seen  <= 0;
      beats_seen <= 0;
      last_ion   <= -1;
    end else begin
      if (job_fire) begin
        if (job_open) begin
          $error("pxt_assign_chk %m: job taken while the previous one is open");
        end
        if (track_assign_job.sites > MaxIons || track_assign_job.ions > MaxIons) begin
          $error("pxt_assign_chk %m: job of %0d sites and %0d ions", track_assign_job.sites,
                 track_assign_job.ions);
        end
        job_open   <= 1'b1;
        job_linear <= track_assign_job.linear;
        job_sites  <= track_assign_job.sites;
        site_seen  <= '0;
        ion_seen   <= '0;
        job_ions   <= track_assign_job.ions;
        rows_seen  <= 0;
        beats_seen <= 0;
        last_ion   <= -1;
      end
      if (cost_fire) begin
        if (!job_open || rows_seen >= job_sites) begin
          $error("pxt_assign_chk %m: cost row beyond the job's %0d sites", job_sites);
        end
        if (track_assign_cost.site != IonIdxW'(rows_seen)) begin
          $error("pxt_assign_chk %m: cost row of site %0d, expected %0d", track_assign_cost.site,
                 rows_seen);
        end
        rows_seen <= rows_seen + 1;
      end
      if (match_fire) begin
        if (!job_open) begin
          $error("pxt_assign_chk %m: match beat with no job open");
        end
        if (job_sites != 0 && rows_seen != job_sites) begin
          $error("pxt_assign_chk %m: match beat before all %0d cost rows", job_sites);
        end
        if (assign_track_match.site != IonIdxW'(beats_seen)) begin
          $error("pxt_assign_chk %m: beat for site %0d, expected %0d", assign_track_match.site,
                 beats_seen);
        end
        if (assign_track_match.last != (beats_seen + 1 >= job_sites)) begin
          $error("pxt_assign_chk %m: last %0b on beat %0d of %0d", assign_track_match.last,
                 beats_seen, job_sites);
        end
        if (assign_track_match.matched) begin
          if (job_sites == 0) begin
            $error("pxt_assign_chk %m: match in a job with no sites");
          end
          if (int'(assign_track_match.ion) >= int'(job_ions)) begin
            $error("pxt_assign_chk %m: ion %0d matched, only %0d ions", assign_track_match.ion,
                   job_ions);
          end
          if (job_linear && int'(assign_track_match.ion) <= last_ion) begin
            $error("pxt_assign_chk %m: ion %0d matched after ion %0d", assign_track_match.ion,
                   last_ion);
          end
          last_ion <= int'(assign_track_match.ion);
          ion_seen[assign_track_match.ion] <= 1'b1;
        end else if (assign_track_match.ion != '0) begin
          $error("pxt_assign_chk %m: unmatched beat for site %0d names ion %0d",
                 assign_track_match.site, assign_track_match.ion);
        end
        site_seen[assign_track_match.site] <= 1'b1;
        beats_seen <= beats_seen + 1;
        if (assign_track_match.last) begin
          job_open <= 1'b0;
        end
      end
    end
  end

  // Partial permutation: no site answered twice and no ion matched twice in
  // one answer
  a_site_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_fire && job_open |-> !site_seen[assign_track_match.site])
  else $error("pxt_assign_chk %m: site %0d answered twice", assign_track_match.site);

  a_ion_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_fire && job_open && assign_track_match.matched |-> !ion_seen[assign_track_match.ion])
  else $error("pxt_assign_chk %m: ion %0d matched twice", assign_track_match.ion);

  // Formal properties
  logic [MaxIons-1:0] km_row_taken;
  logic               km_row_twice;

  always_comb begin
    km_row_taken = '0;
    km_row_twice = 1'b0;
    for (int unsigned j = 0; j < MaxIons; j++) begin
      if (km_held[j]) begin
        km_row_twice |= km_row_taken[km_held_row[j]];
        km_row_taken[km_held_row[j]] = 1'b1;
      end
    end
  end

  a_km_site_once :
  assert property (@(posedge clk) disable iff (!rst_n) !km_row_twice)
  else $error("pxt_assign_chk %m: solver holds one site for two ions");

  a_km_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      km_answer_matched |-> km_held[km_answer_ion] && km_held_real[km_answer_ion] &&
      km_held_row[km_answer_ion] == km_answer_site)
  else $error("pxt_assign_chk %m: solver answer for site %0d not held", km_answer_site);

endmodule
