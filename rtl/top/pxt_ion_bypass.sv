// Candidate to ion bypass

module pxt_ion_bypass
  import pxt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       det_match_valid,
    output logic                       det_match_ready,
    input  pxt_cand_beat_t             det_match_beat,
    output logic                       match_store_release,
    output logic           [BankW-1:0] match_store_release_bank,
    output logic                       fit_track_valid,
    input  logic                       fit_track_ready,
    output pxt_ion_beat_t              fit_track_beat
);

  pxt_ion_beat_t             ion_beat;
  logic                      release_q;
  logic          [BankW-1:0] release_bank_q;

  // Turn a candidate into an unfitted ion at its integer position
  always_comb begin
    ion_beat      = '0;
    ion_beat.kind = det_match_beat.kind;
    ion_beat.ctx  = det_match_beat.ctx;
    if (det_match_beat.kind == BeatItem) begin
      ion_beat.ion.x              = PosW'({det_match_beat.cand.x, PosFracW'(0)});
      ion_beat.ion.y              = PosW'({det_match_beat.cand.y, PosFracW'(0)});
      ion_beat.ion.flags.unfitted = 1'b1;
    end
  end

  pxt_skid #(
      .Width($bits(pxt_ion_beat_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (det_match_valid),
      .in_ready (det_match_ready),
      .in_data  (ion_beat),
      .out_valid(fit_track_valid),
      .out_ready(fit_track_ready),
      .out_data (fit_track_beat)
  );

  // Release the matcher's claim on the bank once the end of frame has passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= 1'b0;
      release_bank_q <= '0;
    end else begin
      release_q <= fit_track_valid && fit_track_ready && (fit_track_beat.kind == BeatEof);
      if (fit_track_valid && fit_track_ready) begin
        release_bank_q <= fit_track_beat.ctx.bank;
      end
    end
  end

  assign match_store_release      = release_q;
  assign match_store_release_bank = release_bank_q;

endmodule
