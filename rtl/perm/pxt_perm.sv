// Permutation search

module pxt_perm
  import pxt_pkg::*;
  import pxt_perm_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             track_perm_job_valid,
    output logic             track_perm_job_ready,
    input  pxt_perm_job_t    track_perm_job,
    input  logic             track_perm_site_valid,
    output logic             track_perm_site_ready,
    input  pxt_perm_site_t   track_perm_site,
    output logic             perm_track_answer_valid,
    input  logic             perm_track_answer_ready,
    output pxt_perm_answer_t perm_track_answer,
    output logic             perm_result_event_valid,
    output pxt_event_t       perm_result_event,
    output logic             perm_result_report_valid,
    input  logic             perm_result_report_ready,
    output pxt_event_t       perm_result_report,
    input  logic             result_perm_reorder_merged,
    output logic             perm_count_reorder,
    output logic             perm_count_order_acquired
);

  typedef enum logic [2:0] {
    StIdle,
    StIntake,
    StSearch,
    StRank,
    StDecide,
    StApply,
    StAcquire,
    StAnswer
  } pxt_perm_state_e;

  localparam int unsigned RankDelay = 4;

  pxt_perm_state_e                                      state_q;
  // The clear bit acts at the job's acceptance, not from the register
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_perm_job_t                                        job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [IonCntW-1:0]                       prev_sites_q;
  logic                                                 edit_q;
  logic             [        2:0]                       wait_q;

  // Per-site state: confirmed order, acquisition, the frame's ions
  pxt_perm_entry_t  [MaxIons-1:0]                       entry_q;
  pxt_perm_acq_t    [MaxIons-1:0]                       acq_q;
  pxt_perm_entry_t  [MaxIons-1:0]                       old_entry_q;
  pxt_perm_acq_t    [MaxIons-1:0]                       old_acq_q;
  logic             [MaxIons-1:0]                       present_q;
  logic             [MaxIons-1:0][SpeciesW-1:0]         species_q;
  logic             [MaxIons-1:0][  ScoreW-1:0]         margin_q;
  logic             [MaxIons-1:0][MaxSpecies-1:0][TermW-1:0] term_q;

  // Intake pipeline
  logic                                                 site_fire;
  logic                                                 in_valid_s1;
  pxt_perm_site_t                                       in_site_s1;
  logic                                                 in_valid_s2;
  // The last bit has done its work in the intake state
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_perm_site_t                                       in_site_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_perm_entry_t                                      in_entry_s2;
  pxt_perm_acq_t                                        in_acq_s2;
  logic             [MaxSpecies-1:0][TermW-1:0]         in_row;
  logic                                                 in_cand;
  logic signed      [ ScoreW-1:0]                       in_cand_gain;

  // Search
  logic                                                 linear_start;
  logic                                                 linear_done;
  pxt_perm_hyp_t    [NumLanes-1:0]                      linear_lane;
  logic                                                 exchange_start;
  logic                                                 exchange_done;
  pxt_perm_hyp_t    [NumLanes-1:0]                      exchange_lane;
  pxt_perm_hyp_t    [NumLanes-1:0]                      rank_lane;
  pxt_perm_hyp_t                                        best;
  pxt_perm_hyp_t                                        runner;

  // Decision
  logic             [StreakW-1:0]                       streak_q;
  pxt_perm_code_t                                       prev_code_q;
  logic             [StreakW-1:0]                       streak_report_q;
  logic                                                 declare_q;
  pxt_perm_hyp_t                                        best_q;
  // Only the best hypothesis is reported with its eligibility
  /* verilator lint_off UNUSEDSIGNAL */
  pxt_perm_hyp_t                                        runner_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pxt_perm_entry_t  [        3:0]                       pick_q;
  logic             [MaxIons-1:0]                       acquired_q;
  logic             [IonCntW-1:0]                       acquired_cnt_q;
  logic             [IonCntW-1:0]                       confirmed_cnt_q;
  logic                                                 answer_valid_q;
  logic                                                 frame_done_q;
  logic                                                 count_reorder_q;
  logic                                                 count_acquired_q;
  pxt_perm_snap_t                                       snap;

  function automatic logic [MaxSpecies-1:0][TermW-1:0] clamp_row(pxt_scores_t scores);
    logic [MaxSpecies-1:0][TermW-1:0] row;
    for (int unsigned s = 0; s < MaxSpecies; s++) begin
      row[s] = scores[s][ScoreW-1] ? '0 : scores[s][TermW-1:0];
    end
    return row;
  endfunction

  assign track_perm_job_ready  = (state_q == StIdle);
  assign track_perm_site_ready = (state_q == StIntake);
  assign site_fire             = track_perm_site_valid && track_perm_site_ready;

  // Frame sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= StIdle;
      job_q        <= '0;
      prev_sites_q <= '0;
      edit_q       <= 1'b0;
      wait_q       <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (track_perm_job_valid) begin
            job_q        <= track_perm_job;
            prev_sites_q <= track_perm_job.sites;
            edit_q       <= (track_perm_job.sites != prev_sites_q);
            state_q      <= (track_perm_job.sites == '0) ? StDecide : StIntake;
            wait_q       <= '0;
          end
        end

        StIntake: begin
          if (site_fire && track_perm_site.last) begin
            wait_q  <= '0;
            state_q <= StSearch;
          end
        end

        // Let the last beat land before the pass reads the arrays
        StSearch: begin
          if (wait_q != 3'd3) begin
            wait_q <= wait_q + 1'b1;
          end
          if ((job_q.mode == ModeLinear && linear_done) || (job_q.mode == Mode2d && exchange_done)) begin
            wait_q  <= '0;
            state_q <= StRank;
          end
        end

        StRank: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 3'(RankDelay)) begin
            state_q <= StDecide;
          end
        end

        // Skip the apply step of an empty job, which has nothing to declare
        StDecide: state_q <= (job_q.sites == '0) ? StAcquire : StApply;
        StApply: state_q <= StAcquire;
        StAcquire: state_q <= StAnswer;

        StAnswer: begin
          if (perm_track_answer_ready && answer_valid_q) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase

      if (in_valid_s2 && (in_site_s2.fresh || in_site_s2.origin != in_site_s2.site)) begin
        edit_q <= 1'b1;
      end
    end
  end

  assign linear_start   = (state_q == StSearch) && (wait_q == 3'd2) && (job_q.mode == ModeLinear);
  assign exchange_start = (state_q == StSearch) && (wait_q == 3'd2) && (job_q.mode == Mode2d);

  // Take a site beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_valid_s2 <= 1'b0;
    end else begin
      in_valid_s1 <= site_fire;
      in_valid_s2 <= in_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (site_fire) begin
      in_site_s1 <= track_perm_site;
    end
  end

  // Carry the old entry to the new site
  always_ff @(posedge clk) begin
    if (in_valid_s1) begin
      in_site_s2 <= in_site_s1;
      if (in_site_s1.fresh) begin
        in_entry_s2 <= '0;
        in_acq_s2   <= '0;
      end else begin
        in_entry_s2 <= old_entry_q[in_site_s1.origin];
        in_acq_s2   <= old_acq_q[in_site_s1.origin];
      end
    end
  end

  assign in_row = (in_entry_s2.conf && in_site_s2.present) ? clamp_row(in_site_s2.scores) : '0;
  assign in_cand = in_valid_s2 && in_entry_s2.conf && in_site_s2.present &&
      (in_site_s2.species != in_entry_s2.species);
  assign in_cand_gain = ScoreW'(in_row[in_site_s2.species]) - ScoreW'(in_row[in_entry_s2.species]);

  // Per-site state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q     <= '0;
      acq_q       <= '0;
      old_entry_q <= '0;
      old_acq_q   <= '0;
      present_q   <= '0;
      acquired_q  <= '0;
    end else begin
      if (state_q == StIdle && track_perm_job_valid) begin
        old_entry_q <= track_perm_job.clear ? '0 : entry_q;
        old_acq_q   <= track_perm_job.clear ? '0 : acq_q;
        entry_q     <= '0;
        acq_q       <= '0;
        present_q   <= '0;
        acquired_q  <= '0;
      end

      if (in_valid_s2) begin
        entry_q[in_site_s2.site]   <= in_entry_s2;
        acq_q[in_site_s2.site]     <= in_acq_s2;
        present_q[in_site_s2.site] <= in_site_s2.present;
      end

      // Apply the declared hypothesis
      if (state_q == StApply && declare_q) begin
        for (int unsigned i = 0; i < MaxIons; i++) begin
          logic [IonIdxW-1:0] a;
          logic [IonIdxW-1:0] b;
          a = best_q.code.a;
          b = best_q.code.b;
          case (best_q.code.kind)
            HypSwap, HypDoubleSwap: begin
              if (IonIdxW'(i) == a || (best_q.code.kind == HypDoubleSwap && IonIdxW'(i) == b)) begin
                entry_q[i] <= entry_q[(i+1)%MaxIons];
              end else if (IonIdxW'(i) == a + 1'b1 ||
                           (best_q.code.kind == HypDoubleSwap && IonIdxW'(i) == b + 1'b1)) begin
                entry_q[i] <= entry_q[(i+MaxIons-1)%MaxIons];
              end
            end
            HypRotateLeft: begin
              if (IonIdxW'(i) == a || IonIdxW'(i) == a + 1'b1) begin
                entry_q[i] <= entry_q[(i+1)%MaxIons];
              end else if (IonIdxW'(i) == a + IonIdxW'(2)) begin
                entry_q[i] <= entry_q[(i+MaxIons-2)%MaxIons];
              end
            end
            HypRotateRight: begin
              if (IonIdxW'(i) == a) begin
                entry_q[i] <= entry_q[(i+2)%MaxIons];
              end else if (IonIdxW'(i) == a + 1'b1 || IonIdxW'(i) == a + IonIdxW'(2)) begin
                entry_q[i] <= entry_q[(i+MaxIons-1)%MaxIons];
              end
            end
            HypLoss: begin
              if (IonIdxW'(i) >= a) begin
                if (IonCntW'(i) + 1'b1 < job_q.sites) begin
                  entry_q[i] <= entry_q[(i+1)%MaxIons];
                end else begin
                  entry_q[i] <= '0;
                end
              end
            end
            HypExchange, HypDoubleExch: begin
              if (IonIdxW'(i) == a) begin
                entry_q[i] <= pick_q[1];
              end else if (IonIdxW'(i) == b) begin
                entry_q[i] <= pick_q[0];
              end else if (best_q.code.kind == HypDoubleExch && IonIdxW'(i) == best_q.code.c) begin
                entry_q[i] <= pick_q[3];
              end else if (best_q.code.kind == HypDoubleExch && IonIdxW'(i) == best_q.code.d) begin
                entry_q[i] <= pick_q[2];
              end
            end
            default: begin
            end
          endcase
        end
      end

      // Acquire species on unconfirmed sites
      if (state_q == StAcquire) begin
        for (int unsigned i = 0; i < MaxIons; i++) begin
          if (IonCntW'(i) < job_q.sites && !entry_q[i].conf) begin
            logic [StreakW-1:0] count;
            logic [SpeciesW-1:0] species;
            count   = '0;
            species = acq_q[i].species;
            if (present_q[i] && margin_q[i] >= job_q.acquire_margin) begin
              if (acq_q[i].count != '0 && acq_q[i].species == species_q[i]) begin
                count = (acq_q[i].count == '1) ? acq_q[i].count : acq_q[i].count + 1'b1;
              end else begin
                species = species_q[i];
                count   = StreakW'(1);
              end
            end
            if (count != '0 && (count >= job_q.acquire_frames)) begin
              entry_q[i].conf    <= 1'b1;
              entry_q[i].species <= species;
              acq_q[i]           <= '0;
              acquired_q[i]      <= 1'b1;
            end else begin
              acq_q[i].species <= species;
              acq_q[i].count   <= count;
            end
          end else begin
            acq_q[i] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StIdle && track_perm_job_valid) begin
      term_q <= '0;
    end
    if (in_valid_s2) begin
      species_q[in_site_s2.site] <= in_site_s2.species;
      margin_q[in_site_s2.site]  <= in_site_s2.margin;
      term_q[in_site_s2.site]    <= in_row;
    end
  end

  pxt_perm_linear u_linear (
      .clk           (clk),
      .rst_n         (rst_n),
      .linear_start  (linear_start),
      .linear_sites  (job_q.sites),
      .linear_entry  (entry_q),
      .linear_present(present_q),
      .linear_term   (term_q),
      .linear_lane   (linear_lane),
      .linear_done   (linear_done)
  );

  pxt_perm_exchange u_exchange (
      .clk                (clk),
      .rst_n              (rst_n),
      .exchange_clear     (state_q == StIdle),
      .exchange_cand_valid(in_cand),
      .exchange_cand_site (in_site_s2.site),
      .exchange_cand_gain (in_cand_gain),
      .exchange_cand_entry(in_entry_s2),
      .exchange_cand_row  (in_row),
      .exchange_start     (exchange_start),
      .exchange_lane      (exchange_lane),
      .exchange_done      (exchange_done)
  );

  // Only one search runs at a time, and an idle one drives empty lanes
  always_comb begin
    for (int unsigned k = 0; k < NumLanes; k++) begin
      rank_lane[k] = (job_q.mode == ModeLinear) ? linear_lane[k] : exchange_lane[k];
    end
  end

  pxt_perm_rank u_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .rank_clear (state_q == StIdle),
      .rank_lane  (rank_lane),
      .rank_best  (best),
      .rank_runner(runner)
  );

  // Reorder rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streak_q        <= '0;
      prev_code_q     <= '0;
      streak_report_q <= '0;
      declare_q       <= 1'b0;
      best_q          <= '0;
      runner_q        <= '0;
      pick_q          <= '0;
      count_reorder_q <= 1'b0;
    end else begin
      count_reorder_q <= 1'b0;
      if (state_q == StIdle && track_perm_job_valid && track_perm_job.clear) begin
        streak_q    <= '0;
        prev_code_q <= '0;
      end
      if (state_q == StDecide) begin
        logic qualify;
        logic same;
        logic [StreakW-1:0] streak;
        qualify = best.valid && best.eligible &&
            (best.gain > signed'(HypGainW'({1'b0, job_q.reorder_margin})));
        same = (streak_q != '0) && !edit_q && (best.code == prev_code_q);
        if (qualify && same) begin
          streak = (streak_q == '1) ? streak_q : streak_q + 1'b1;
        end else if (qualify) begin
          streak = StreakW'(1);
        end else begin
          streak = '0;
        end
        prev_code_q     <= best.valid ? best.code : '0;
        streak_report_q <= streak;
        best_q          <= best;
        runner_q        <= runner;
        if (qualify && streak >= job_q.reorder_frames) begin
          declare_q       <= 1'b1;
          streak_q        <= '0;
          count_reorder_q <= 1'b1;
        end else begin
          declare_q <= 1'b0;
          streak_q  <= streak;
        end
        pick_q[0] <= entry_q[best.code.a];
        pick_q[1] <= entry_q[best.code.b];
        pick_q[2] <= entry_q[best.code.c];
        pick_q[3] <= entry_q[best.code.d];
      end
    end
  end

  // Answer and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q   <= 1'b0;
      acquired_cnt_q   <= '0;
      confirmed_cnt_q  <= '0;
      frame_done_q     <= 1'b0;
      count_acquired_q <= 1'b0;
    end else begin
      frame_done_q     <= 1'b0;
      count_acquired_q <= 1'b0;
      if (state_q == StAcquire) begin
        answer_valid_q <= 1'b0;
      end
      if (state_q == StAnswer && !answer_valid_q && !frame_done_q) begin
        logic [IonCntW-1:0] acquired;
        logic [IonCntW-1:0] confirmed;
        acquired  = '0;
        confirmed = '0;
        for (int unsigned i = 0; i < MaxIons; i++) begin
          acquired  = acquired + IonCntW'(acquired_q[i]);
          confirmed = confirmed + IonCntW'(entry_q[i].conf);
        end
        acquired_cnt_q   <= acquired;
        confirmed_cnt_q  <= confirmed;
        answer_valid_q   <= 1'b1;
        frame_done_q     <= 1'b1;
        count_acquired_q <= (acquired != '0);
      end else if (perm_track_answer_ready && answer_valid_q) begin
        answer_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    perm_track_answer              = '0;
    perm_track_answer.word2[26:0]  = best_q.valid ? best_q.code : '0;
    perm_track_answer.word2[27]    = best_q.valid && best_q.eligible;
    perm_track_answer.word2[31:28] = streak_report_q;
    perm_track_answer.word2[55:32] = best_q.valid ? best_q.gain : '0;
    perm_track_answer.word2[56]    = declare_q;
    perm_track_answer.word2[57]    = (acquired_cnt_q != '0);
    perm_track_answer.word3[26:0]  = runner_q.valid ? runner_q.code : '0;
    perm_track_answer.word3[55:32] = runner_q.valid ? runner_q.gain : '0;
    perm_track_answer.word3[62:56] = confirmed_cnt_q;
    for (int unsigned i = 0; i < MaxIons; i++) begin
      perm_track_answer.conf[i]    = entry_q[i].conf;
      perm_track_answer.species[i] = entry_q[i].species;
    end
  end

  assign perm_track_answer_valid = answer_valid_q;

  assign snap.sites = job_q.sites;
  assign snap.entry = entry_q;

  pxt_perm_events u_events (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .events_frame_valid        (frame_done_q),
      .events_frame_num          (job_q.frame_num),
      .events_declare            (declare_q),
      .events_code               (best_q.code),
      .events_acquired           (acquired_cnt_q),
      .events_confirmed          (confirmed_cnt_q),
      .events_snap               (snap),
      .perm_result_event_valid   (perm_result_event_valid),
      .perm_result_event         (perm_result_event),
      .perm_result_report_valid  (perm_result_report_valid),
      .perm_result_report_ready  (perm_result_report_ready),
      .perm_result_report        (perm_result_report),
      .result_perm_reorder_merged(result_perm_reorder_merged)
  );

  assign perm_count_reorder        = count_reorder_q;
  assign perm_count_order_acquired = count_acquired_q;

endmodule
