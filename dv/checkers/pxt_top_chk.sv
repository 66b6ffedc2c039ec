// Top-level frame invariants

module pxt_top_chk
  import pxt_pkg::*;
#(
    parameter int unsigned OwedW = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          frame_accepted,
    input logic          record_written,
    input logic          record_overflow,
    input logic          rec_valid,
    input logic          rec_ready,
    input pxt_rec_word_t rec,
    input logic          ring_busy,
    input logic [OwedW-1:0] records_owed_count
);

  localparam int unsigned MaxFramesInFlight = 8;
  localparam int unsigned RecIonsLsb = 32;

  int unsigned          frames_open;
  logic                 rec_first;
  logic                 rec_seen;
  logic [FrameNumW-1:0] rec_last_frame;
  int unsigned          rec_words;
  logic [  IonCntW-1:0] rec_ions;
  logic [  IonCntW-1:0] rec_ions_q;

  // Count accepted frames not yet reported
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= 0;
    end else begin
      frames_open <= frames_open + 32'(frame_accepted) - 32'(record_written) - 32'(record_overflow);
    end
  end

  // Track the first word of each record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_first      <= 1'b1;
      rec_seen       <= 1'b0;
      rec_last_frame <= '0;
    end else if (rec_valid && rec_ready) begin
      rec_first <= rec.last;
      if (rec_first) begin
        rec_seen       <= 1'b1;
        rec_last_frame <= rec.frame_num;
      end
    end
  end

  // Count the words of each record against its ION_COUNT
  assign rec_ions = rec_first ? rec.data[RecIonsLsb+:IonCntW] : rec_ions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_words  <= 0;
      rec_ions_q <= '0;
    end else if (rec_valid && rec_ready) begin
      rec_words  <= rec.last ? 0 : rec_words + 1;
      rec_ions_q <= rec_ions;
    end
  end

  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_valid && rec_ready && rec.last) |->
    rec_words + 1 == RecHeaderWords + (RecEntryWords + RecMotionWords) * 32'(rec_ions) + RecRotWords)
  else $error("pxt_top_chk: record of %0d ions ends after %0d words", rec_ions, rec_words + 1);

  // Every report belongs to an accepted frame
  a_report_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(record_written && record_overflow));

  a_frames_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    frames_open <= MaxFramesInFlight);

  a_no_report_without_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_written || record_overflow) |-> (frames_open != 0 || frame_accepted));

  // The ring stays busy while a frame owes its record
  a_ring_busy_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frames_open != 0 || frame_accepted) |-> ring_busy);

  a_ring_owed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(records_owed_count) == frames_open);

  // Records leave in frame order
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_valid && rec_ready && rec_first && rec_seen) |-> (rec.frame_num > rec_last_frame));

  a_record_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rec_valid && rec_first) |-> rec.header);

endmodule
