// State discriminator checker

module pxt_state_chk
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input logic                              clk,
    // The reset clears the checker's flops and disables its properties
    /* verilator lint_off SYNCASYNCNET */
    input logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                              ingest_state_ctx_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields named in the properties are watched
    input pxt_frame_ctx_t                    ingest_state_ctx,
    input pxt_bank_state_t   [ NumBanks-1:0] store_state_bank_state,
    input pxt_state_job_t                    track_state_job,
    input pxt_state_site_t                   track_state_site,
    input pxt_state_report_t                 state_result_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              state_store_req_valid,
    input logic                              state_store_req_ready,
    input pxt_seg_req_t                      state_store_req,
    input logic                              store_state_resp_valid,
    input logic                              state_store_release,
    input logic              [    BankW-1:0] state_store_release_bank,
    input logic                              track_state_job_valid,
    input logic                              track_state_job_ready,
    input logic                              track_state_site_valid,
    input logic                              track_state_site_ready,
    input logic                              track_state_rec_valid,
    input logic                              track_state_rec_ready,
    input pxt_rec_word_t                     track_state_rec,
    input logic                              state_result_rec_valid,
    input logic                              state_result_rec_ready,
    input pxt_rec_word_t                     state_result_rec,
    input logic                              state_result_report_valid,
    input logic                              regs_state_level_req,
    input logic              [  IonIdxW+1:0] regs_state_level_addr,
    input logic                              state_regs_level_ack,
    input logic              [ ApbDataW-1:0] state_regs_level_data,
    input logic                              ctx_room,
    input logic                              desc_push,
    input logic                              desc_room,
    input logic                              tag_valid,
    input logic              [FrameNumW-1:0] frame_num,
    input logic              [   TrackW-1:0] site_next,
    input logic              [  IonCntW-1:0] job_sites,
    input logic              [FrameNumW-1:0] fields_frame_num,
    input pxt_rec_word_t                     rec_merged,
    input logic                              frame_stale
);

  // Window reads wait at most one pass of classification or of the site beats
  localparam int unsigned LevelWaitMax = MaxIons + 8;

  localparam logic [AxiDataW-1:0] StateBits =
      (AxiDataW'((1 << StateRecCountW) - 1) << RecCountLsb) | (AxiDataW'(4'hf) << RecFlagsLsb);

  logic                 rec_in_fire;
  logic                 job_fire;
  logic                 site_fire;
  logic [          1:0] frames_q;
  logic [ NumBanks-1:0] held_q;
  logic                 released_any_q;
  logic                 released_aborted_q;
  logic [FrameNumW-1:0] released_frame_q;
  logic [          3:0] in_flight_q;

  assign rec_in_fire = track_state_rec_valid && track_state_rec_ready;
  assign job_fire    = track_state_job_valid && track_state_job_ready;
  assign site_fire   = track_state_site_valid && track_state_site_ready;

  // Handshakes hold until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_store_req_valid && !state_store_req_ready |=> state_store_req_valid &&
      $stable(
      state_store_req
  ))
  else $error("pxt_state_chk: read request changed before ready");

  a_req_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_store_req_valid |-> !state_store_req.x[0])
  else $error("pxt_state_chk: read request at an odd x");

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_result_rec_valid && !state_result_rec_ready |=> state_result_rec_valid &&
      $stable(
      state_result_rec
  ))
  else $error("pxt_state_chk: record word changed before ready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        state_store_req_valid,
        state_store_release,
        track_state_job_ready,
        track_state_site_ready,
        track_state_rec_ready,
        state_result_rec_valid,
        state_result_report_valid
      }
  ))
  else $error("pxt_state_chk: X on a control output");

  // At most two frames in flight, one a bank, each released once after its marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
      held_q   <= '0;
    end else begin
      frames_q <= frames_q + 2'(ingest_state_ctx_take) - 2'(state_store_release);
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (ingest_state_ctx_take && ingest_state_ctx.bank == BankW'(bank)) begin
          held_q[bank] <= 1'b1;
        end else if (state_store_release && state_store_release_bank == BankW'(bank)) begin
          held_q[bank] <= 1'b0;
        end
      end
    end
  end

  a_two_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_state_ctx_take |-> ctx_room && (frames_q < 2'd2 || state_store_release))
  else $error("pxt_state_chk: a third frame taken");

  a_take_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_state_ctx_take |-> !held_q[ingest_state_ctx.bank])
  else $error("pxt_state_chk: frame taken in bank %0d before its release", ingest_state_ctx.bank);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_store_release |-> held_q[state_store_release_bank])
  else $error("pxt_state_chk: bank %0d released twice or never taken", state_store_release_bank);

  a_release_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_store_release |-> store_state_bank_state[state_store_release_bank].complete)
  else $error("pxt_state_chk: bank %0d released before its marker", state_store_release_bank);

  // No report for an aborted frame, and only for the frame last released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_any_q     <= 1'b0;
      released_aborted_q <= 1'b0;
      released_frame_q   <= '0;
    end else if (state_store_release) begin
      released_any_q     <= 1'b1;
      released_aborted_q <= store_state_bank_state[state_store_release_bank].aborted;
      released_frame_q   <= frame_num;
    end
  end

  a_report_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_result_report_valid |-> released_any_q && !released_aborted_q &&
      state_result_report.frame_num == released_frame_q)
  else
    $error(
        "pxt_state_chk: report of frame %0d not the last complete frame",
        state_result_report.frame_num
    );

  a_report_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_result_report_valid |-> state_result_report.beats != '0)
  else $error("pxt_state_chk: empty report series");

  // Job and sites belong to the frame being finished, sites in order
  a_job_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> track_state_job.frame_num == frame_num)
  else
    $error(
        "pxt_state_chk: job of frame %0d taken for frame %0d", track_state_job.frame_num, frame_num
    );

  a_site_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      site_fire |-> track_state_site.site == site_next &&
      track_state_site.last == (IonCntW'(site_next) + IonCntW'(1) == job_sites))
  else $error("pxt_state_chk: site %0d out of order", track_state_site.site);

  // Record words pass unchanged except the state bits, with the fields of their frame
  a_rec_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_in_fire |-> track_state_rec.frame_num == fields_frame_num)
  else
    $error(
        "pxt_state_chk: record of frame %0d merged with fields of frame %0d",
        track_state_rec.frame_num,
        fields_frame_num
    );

  a_rec_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_in_fire |-> rec_merged.frame_num == track_state_rec.frame_num &&
      rec_merged.header == track_state_rec.header && rec_merged.last == track_state_rec.last &&
      ((rec_merged.data ^ track_state_rec.data) & ~StateBits) == '0)
  else $error("pxt_state_chk: record word changed outside the state bits");

  // Take each record's ion count from its job, which always comes first, so
  // that the entries are told from the motion words behind them
  localparam int unsigned RecWordW = 8;
  localparam int unsigned JobQueueDepth = 4;
  localparam int unsigned JobPtrW = $clog2(JobQueueDepth);

  logic [JobQueueDepth-1:0][FrameNumW-1:0] job_frame_q;
  logic [JobQueueDepth-1:0][  IonCntW-1:0] job_ions_q;
  logic [      JobPtrW-1:0]                job_wr_q;
  logic [      JobPtrW-1:0]                job_rd_q;
  logic [        JobPtrW:0]                job_count_q;
  logic                                    rec_done;
  logic [     RecWordW-1:0]                rec_word_q;
  logic [     RecWordW-1:0]                rec_entry_offset;
  logic                                    rec_entry_first;

  assign rec_done = rec_in_fire && track_state_rec.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_frame_q <= '0;
      job_ions_q  <= '0;
      job_wr_q    <= '0;
      job_rd_q    <= '0;
      job_count_q <= '0;
      rec_word_q  <= '0;
    end else begin
      if (job_fire) begin
        job_frame_q[job_wr_q] <= track_state_job.frame_num;
        job_ions_q[job_wr_q]  <= track_state_job.ion_count;
        job_wr_q              <= job_wr_q + 1'b1;
      end
      if (rec_done) begin
        job_rd_q <= job_rd_q + 1'b1;
      end
      job_count_q <= job_count_q + (JobPtrW + 1)'(job_fire) - (JobPtrW + 1)'(rec_done);
      if (rec_in_fire) begin
        rec_word_q <= track_state_rec.last ? '0 : rec_word_q + 1'b1;
      end
    end
  end

  assign rec_entry_offset = rec_word_q - RecWordW'(RecHeaderWords);
  assign rec_entry_first = rec_word_q >= RecWordW'(RecHeaderWords) && !rec_entry_offset[0] &&
      32'(rec_entry_offset) < RecEntryWords * 32'(job_ions_q[job_rd_q]);

  // Header, entries, motion words and the two rotation words
  a_rec_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_done |-> 32'(rec_word_q) + 1 == RecHeaderWords + RecRotWords +
      (RecEntryWords + RecMotionWords) * 32'(job_ions_q[job_rd_q]))
  else $error("pxt_state_chk: record of %0d ions ends after %0d words", job_ions_q[job_rd_q],
              32'(rec_word_q) + 1);

  // A rotating frame bound to an older job reads nothing and reports no
  // track discriminated
  a_stale_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) frame_stale |-> !state_store_req_valid)
  else $error("pxt_state_chk: read request for frame %0d, whose job is not from frame %0d",
              frame_num, frame_num - 1);

  for (genvar b = 0; b < StateMaxEvents; b++) begin : g_stale_report
    for (genvar t = 0; t < StateTracksPerEvent; t++) begin : g_track
      a_stale_report :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_result_report_valid && frame_stale |-> !state_result_report.payload[b][2*t+1])
      else $error("pxt_state_chk: track %0d of frame %0d discriminated with an older job",
                  StateTracksPerEvent * b + t, frame_num);
    end
  end

  a_rec_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_in_fire |-> job_count_q != '0 && job_frame_q[job_rd_q] == track_state_rec.frame_num)
  else $error("pxt_state_chk: record word of frame %0d without its job", track_state_rec.frame_num);

  a_job_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> 32'(job_count_q) < JobQueueDepth || rec_done)
  else $error("pxt_state_chk: more than %0d jobs ahead of their records", JobQueueDepth);

  // Header words, word 1 of an entry and the motion words pass whole
  a_rec_only_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_in_fire && !rec_entry_first |-> rec_merged == track_state_rec)
  else $error("pxt_state_chk: record word %0d changed outside word 0 of an entry", rec_word_q);

  // Level window: one answer a request, in bounded time, while the address holds
  a_level_ack_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_regs_level_ack |-> regs_state_level_req)
  else $error("pxt_state_chk: level window answer without a request");

  a_level_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_state_level_req && !state_regs_level_ack |=> regs_state_level_req &&
      $stable(
      regs_state_level_addr
  ))
  else $error("pxt_state_chk: level window request dropped or moved before its answer");

  a_level_ack_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(regs_state_level_req) |-> ##[1:LevelWaitMax] state_regs_level_ack)
  else $error("pxt_state_chk: level window read not answered in %0d cycles", LevelWaitMax);

  a_level_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(state_regs_level_ack) &&
      (state_regs_level_ack -> !$isunknown(state_regs_level_data)))
  else $error("pxt_state_chk: X on the level window answer");

  // Internal queues never overfill, and every response was asked for
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_room)
  else $error("pxt_state_chk: track descriptor queue full");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 4'(state_store_req_valid && state_store_req_ready) -
          4'(store_state_resp_valid);
    end
  end

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_state_resp_valid |-> tag_valid && in_flight_q != '0)
  else $error("pxt_state_chk: response without a request");

endmodule
