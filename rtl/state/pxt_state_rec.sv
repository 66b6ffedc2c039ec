// State record fields

module pxt_state_rec
  import pxt_pkg::*;
  import pxt_state_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fields_wr_en,
    input  logic              [   TrackW-1:0] fields_wr_addr,
    input  pxt_state_fields_t                 fields_wr_data,
    input  logic                              fields_publish,
    input  logic              [  IonCntW-1:0] fields_sites,
    input  logic              [FrameNumW-1:0] fields_frame_num,
    output logic                              fields_held,
    input  logic                              track_state_rec_valid,
    output logic                              track_state_rec_ready,
    input  pxt_rec_word_t                     track_state_rec,
    output logic                              state_result_rec_valid,
    input  logic                              state_result_rec_ready,
    output pxt_rec_word_t                     state_result_rec
);

  localparam int unsigned RecWordsMax = RecHeaderWords + RecRotWords +
      (RecEntryWords + RecMotionWords) * MaxIons;
  localparam int unsigned WordIdxW = $clog2(RecWordsMax);
  localparam int unsigned FirstEntryWord = RecHeaderWords;

  pxt_state_fields_t                 fields_q     [TableDepth];
  logic                              held_q;
  logic              [  IonCntW-1:0] sites_q;
  // Compared with the record's frame number by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [FrameNumW-1:0] frame_num_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [ WordIdxW-1:0] word_q;
  logic                              in_valid;
  logic                              in_ready;
  logic                              in_fire;
  logic              [ WordIdxW-1:0] entry_word;
  logic              [ WordIdxW-1:0] entry;
  logic                              entry_merge;
  pxt_state_fields_t                 entry_fields;
  pxt_rec_word_t                     merged;

  // Field table
  always_ff @(posedge clk) begin
    if (fields_wr_en) begin
      fields_q[fields_wr_addr] <= fields_wr_data;
    end
  end

  // Hold the record until its fields are in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      sites_q     <= '0;
      frame_num_q <= '0;
    end else if (fields_publish) begin
      held_q      <= 1'b1;
      sites_q     <= fields_sites;
      frame_num_q <= fields_frame_num;
    end else if (in_fire && track_state_rec.last) begin
      held_q <= 1'b0;
    end
  end

  assign fields_held           = held_q;
  assign in_valid              = track_state_rec_valid && held_q;
  assign track_state_rec_ready = in_ready && held_q;
  assign in_fire               = in_valid && in_ready;

  // Count the words of the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (in_fire) begin
      if (track_state_rec.last) begin
        word_q <= '0;
      end else begin
        word_q <= word_q + WordIdxW'(1);
      end
    end
  end

  // Fill word 0 of each entry of a held site. The motion and rotation words
  // behind the entries are never touched, because held sites never exceed
  // ION_COUNT.
  assign entry_word = word_q - WordIdxW'(FirstEntryWord);
  assign entry = entry_word >> 1;
  assign entry_merge = (word_q >= WordIdxW'(FirstEntryWord)) && !entry_word[0] &&
      (entry < WordIdxW'(sites_q));
  assign entry_fields = fields_q[entry[TrackW-1:0]];

  always_comb begin
    merged = track_state_rec;
    if (entry_merge) begin
      merged.data[RecCountLsb+:StateRecCountW] = entry_fields.count;
      merged.data[RecFlagsLsb+:4] = {
        entry_fields.saturated,
        entry_fields.clipped,
        entry_fields.discriminated,
        entry_fields.bright
      };
    end
  end

  pxt_skid #(
      .Width($bits(pxt_rec_word_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (merged),
      .out_valid(state_result_rec_valid),
      .out_ready(state_result_rec_ready),
      .out_data (state_result_rec)
  );

endmodule
