// Record emitter

module pxt_track_record
  import pxt_pkg::*;
  import pxt_track_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              record_start,
    input  pxt_track_head_t                   record_head,
    input  pxt_track_pos_t   [   MaxIons-1:0] record_track_pos,
    input  pxt_track_state_t [   MaxIons-1:0] record_track_state,
    input  pxt_track_attr_t  [   MaxIons-1:0] record_attr,
    input  pxt_perm_answer_t                  record_answer,
    input  logic             [MaxSpecies-1:0] record_motion_on,
    input  logic                              record_rotating,
    input  pxt_track_pos_t   [   MaxIons-1:0] record_lab_pos,
    input  logic                              record_hold,
    input  pxt_rot_word0_t                    record_rot0,
    input  pxt_rot_word1_t                    record_rot1,
    output logic                              record_done,
    output logic                              track_result_rec_valid,
    input  logic                              track_result_rec_ready,
    output pxt_rec_word_t                     track_result_rec
);

  localparam int unsigned WordW = 8;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);
  localparam int unsigned FlagPresent = 0;
  localparam int unsigned FlagCoasting = 1;
  localparam int unsigned FlagNew = 2;
  localparam int unsigned FlagUnfitted = 3;
  localparam int unsigned FlagConverged = 4;
  localparam int unsigned FlagClipped = 5;
  localparam int unsigned FlagEmpty = 6;
  localparam int unsigned FlagConfirmed = 7;

  pxt_track_head_t                 head_q;
  pxt_rot_word0_t                  rot0_q;
  pxt_rot_word1_t                  rot1_q;
  logic                            issuing_q;
  logic             [   WordW-1:0] word_q;
  logic             [   WordW-1:0] word_total;
  logic             [   WordW-1:0] motion_first;
  logic             [   WordW-1:0] rot_first;
  logic             [ IonCntW-1:0] site_q;
  logic                            motion_q;
  logic                            issue;
  logic                            done_q;

  logic                            valid_s1;
  logic             [   WordW-1:0] word_s1;
  logic             [ IonIdxW-1:0] site_s1;
  logic                            held_s1;
  pxt_track_pos_t                  pos_s1;
  logic             [  CoastW-1:0] coast_s1;
  logic             [SpeciesW-1:0] species_s1;
  logic                            seen_s1;
  logic                            new_s1;
  logic             [ IonIdxW-1:0] ion_s1;
  logic                            conf_s1;
  logic             [SpeciesW-1:0] conf_species_s1;
  logic                            motion_s1;
  logic                            rot_s1;
  logic                            on_s1;
  logic signed      [   MeanW-1:0] mean_x_s1;
  logic signed      [   MeanW-1:0] mean_y_s1;
  logic                            alarm_s1;

  logic                            valid_s2;
  pxt_rec_word_t                   rec_s2;
  pxt_rec_word_t                   rec_compose;
  logic             [  ScoreW-1:0] score;
  logic             [  ScoreW-1:0] margin;
  logic                            seen;
  logic             [    PosW-1:0] clamp_x;
  logic             [    PosW-1:0] clamp_y;
  logic             [         7:0] flags;
  pxt_motion_word_t                motion_word;

  logic             [FifoCntW-1:0] fifo_count;

  // Words are issued against the FIFO count, so in_ready is high on every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic             [ IonIdxW-1:0] site_next;
  assign site_next = IonIdxW'(site_q);
  assign motion_first = WordW'(RecHeaderWords) + WordW'({head_q.ion_count, 1'b0});
  assign rot_first = motion_first + WordW'(head_q.ion_count);
  assign word_total = rot_first + WordW'(RecRotWords);

  // Issue a word when the FIFO has room for it and the words under way
  assign issue = issuing_q &&
      (FifoCntW'(fifo_count) + FifoCntW'(valid_s1) + FifoCntW'(valid_s2) < FifoCntW'(FifoDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      rot0_q    <= '0;
      rot1_q    <= '0;
      issuing_q <= 1'b0;
      word_q    <= '0;
      site_q    <= '0;
      motion_q  <= 1'b0;
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      done_q   <= 1'b0;
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      if (record_start) begin
        head_q    <= record_head;
        rot0_q    <= record_rot0;
        rot1_q    <= record_rot1;
        issuing_q <= 1'b1;
        word_q    <= '0;
        site_q    <= '0;
        motion_q  <= 1'b0;
      end else if (issue) begin
        word_q <= word_q + 1'b1;
        // Step the site after the second word of an entry and after every motion word
        if (word_q + 1'b1 == motion_first) begin
          site_q   <= '0;
          motion_q <= 1'b1;
        end else if (motion_q || (word_q >= WordW'(RecHeaderWords) && word_q[0])) begin
          site_q <= site_q + 1'b1;
        end
        if (word_q == word_total - 1'b1) begin
          issuing_q <= 1'b0;
        end
      end
      if (valid_s2 && rec_s2.last) begin
        done_q <= 1'b1;
      end
    end
  end

  // Fetch the site of an entry word
  always_ff @(posedge clk) begin
    if (issue) begin
      word_s1         <= word_q;
      site_s1         <= site_next;
      held_s1         <= (word_q >= WordW'(RecHeaderWords)) && (IonCntW'(site_next) < head_q.held);
      pos_s1          <= record_rotating ? record_lab_pos[site_next] : record_track_pos[site_next];
      coast_s1        <= record_track_state[site_next].coast;
      species_s1      <= record_track_state[site_next].species;
      // A held frame shows every track coasting, without its stale ion
      seen_s1         <= !record_hold && (record_track_state[site_next].kind != KindCoast);
      new_s1          <= !record_hold && (record_track_state[site_next].kind == KindNew);
      ion_s1          <= record_track_state[site_next].ion;
      conf_s1         <= record_answer.conf[site_next];
      conf_species_s1 <= record_answer.species[site_next];
      motion_s1       <= motion_q;
      rot_s1          <= (word_q >= rot_first);
      on_s1           <= record_motion_on[record_track_state[site_next].species];
      mean_x_s1       <= record_track_state[site_next].motion.mean_x;
      mean_y_s1       <= record_track_state[site_next].motion.mean_y;
      alarm_s1        <= record_track_state[site_next].motion.alarm;
    end
  end

  // Clamp to the window
  always_comb begin
    logic signed [TrackPosW-1:0] max_x;
    logic signed [TrackPosW-1:0] max_y;
    max_x = TrackPosW'({head_q.win_width, 8'hff}) - TrackPosW'(256);
    max_y = TrackPosW'({head_q.win_height, 8'hff}) - TrackPosW'(256);
    if (pos_s1.x < 0) begin
      clamp_x = '0;
    end else if (pos_s1.x > max_x) begin
      clamp_x = PosW'(max_x);
    end else begin
      clamp_x = PosW'(pos_s1.x);
    end
    if (pos_s1.y < 0) begin
      clamp_y = '0;
    end else if (pos_s1.y > max_y) begin
      clamp_y = PosW'(max_y);
    end else begin
      clamp_y = PosW'(pos_s1.y);
    end
  end

  // Compose the word
  always_comb begin
    seen = seen_s1;
    score = seen ? record_attr[ion_s1].best_score : '0;
    margin = seen ? record_attr[ion_s1].margin : '0;
    flags = '0;
    flags[FlagPresent] = seen;
    flags[FlagCoasting] = !seen;
    flags[FlagNew] = new_s1;
    flags[FlagUnfitted] = seen && record_attr[ion_s1].unfitted;
    flags[FlagConverged] = seen && record_attr[ion_s1].converged;
    flags[FlagClipped] = seen && record_attr[ion_s1].clipped;
    flags[FlagConfirmed] = conf_s1;

    motion_word = '0;
    if (on_s1) begin
      motion_word.avg_vx = MotionW'(mean_x_s1 >>> MeanShift);
      motion_word.avg_vy = MotionW'(mean_y_s1 >>> MeanShift);
      motion_word.alarm  = alarm_s1;
      if (seen) begin
        motion_word.frame_vx = record_attr[ion_s1].motion.vx;
        motion_word.frame_vy = record_attr[ion_s1].motion.vy;
        motion_word.flags    = record_attr[ion_s1].motion.flags;
      end
    end

    rec_compose = '0;
    rec_compose.frame_num = head_q.frame_num;
    rec_compose.header = (word_s1 < WordW'(RecHeaderWords));
    rec_compose.last = (word_s1 == word_total - 1'b1);
    case (word_s1)
      WordW'(0): begin
        rec_compose.data[31:0]  = head_q.frame_num;
        rec_compose.data[39:32] = 8'(head_q.ion_count);
        rec_compose.data[47:40] = 8'(head_q.held);
        rec_compose.data[55:48] = 8'(head_q.kept);
        rec_compose.data[57:56] = head_q.mode;
      end
      WordW'(1): begin
        rec_compose.data[7:0]   = 8'(head_q.status);
        rec_compose.data[15:8]  = 8'(head_q.matched);
        rec_compose.data[39:16] = head_q.total;
      end
      WordW'(2): begin
        rec_compose.data = record_answer.word2;
      end
      WordW'(3): begin
        rec_compose.data = record_answer.word3;
      end
      default: begin
        if (rot_s1) begin
          rec_compose.data = rec_compose.last ? rot1_q : rot0_q;
        end else if (motion_s1) begin
          if (held_s1) begin
            rec_compose.data = motion_word;
          end
        end else if (!held_s1) begin
          if (word_s1[0]) begin
            rec_compose.data[37:32] = site_s1;
            rec_compose.data[40+FlagEmpty] = 1'b1;
          end
        end else if (!word_s1[0]) begin
          rec_compose.data[17:0]  = clamp_x;
          rec_compose.data[49:32] = clamp_y;
        end else begin
          rec_compose.data[15:0]  = score;
          rec_compose.data[31:16] = margin;
          rec_compose.data[37:32] = site_s1;
          rec_compose.data[39:38] = species_s1;
          rec_compose.data[47:40] = flags;
          rec_compose.data[55:48] = coast_s1;
          rec_compose.data[57:56] = conf_s1 ? conf_species_s1 : '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rec_s2 <= rec_compose;
    end
  end

  pxt_fifo #(
      .Width($bits(pxt_rec_word_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_ready (fifo_in_ready),
      .in_data  (rec_s2),
      .out_valid(track_result_rec_valid),
      .out_ready(track_result_rec_ready),
      .out_data (track_result_rec),
      .count    (fifo_count)
  );

  assign record_done = done_q;

endmodule
