// Fitter output beats

module pxt_fit_out
  import pxt_pkg::*;
  import pxt_fit_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          active,
    input  logic            [IonCntW-1:0] ion_count,
    // Round table and pass-through reads, data a cycle later
    output logic                          rd_en,
    output logic            [IonIdxW-1:0] rd_ion,
    input  logic signed     [FitPosW-1:0] pos_x,
    input  logic signed     [FitPosW-1:0] pos_y,
    input  pxt_fit_info_t                 info_rd_data,
    input  logic            [MaxIons-1:0] converged,
    input  logic            [MaxIons-1:0] clipped,
    input  pxt_motion_est_t               motion,
    input  pxt_frame_ctx_t                ctx_sof,
    input  pxt_frame_ctx_t                ctx_eof,
    output logic                          fit_track_valid,
    input  logic                          fit_track_ready,
    output pxt_ion_beat_t                 fit_track_beat,
    output logic                          release_half
);

  localparam int unsigned OutDepth = 4;

  typedef struct packed {
    pxt_beat_e kind;
    pxt_ion_t  ion;
  } out_entry_t;

  logic out_push;
  out_entry_t out_entry;
  logic out_fifo_valid;
  out_entry_t out_head;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [$clog2(OutDepth+1)-1:0] out_inflight;
  logic [IonCntW-1:0] out_next_q;
  logic out_sof_sent_q;
  logic out_eof_sent_q;
  logic out_rd_q;
  logic [IonIdxW-1:0] rd_ion_q;
  logic out_room;
  logic out_pop;
  logic push_sof;
  logic push_eof;
  // Reads are issued only while the queue has room, so it never refuses
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_room = (32'(out_count) + 32'(out_inflight)) < OutDepth;
  assign push_sof = active && !out_sof_sent_q && out_room;
  assign rd_en = active && out_sof_sent_q && !push_sof && (out_next_q < ion_count) && out_room;
  assign rd_ion = IonIdxW'(out_next_q);
  assign push_eof = active && out_sof_sent_q && (out_next_q == ion_count) &&
      !out_rd_q && !out_eof_sent_q && out_room && (out_inflight == '0);
  assign out_inflight = $bits(out_inflight)'(out_rd_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_next_q     <= '0;
      out_sof_sent_q <= 1'b0;
      out_eof_sent_q <= 1'b0;
      out_rd_q       <= 1'b0;
      rd_ion_q       <= '0;
    end else begin
      out_rd_q <= rd_en;
      if (rd_en) begin
        rd_ion_q   <= rd_ion;
        out_next_q <= out_next_q + 1'b1;
      end
      if (push_sof) begin
        out_sof_sent_q <= 1'b1;
      end
      if (push_eof) begin
        out_eof_sent_q <= 1'b1;
      end
      if (!active) begin
        out_next_q     <= '0;
        out_sof_sent_q <= 1'b0;
        out_eof_sent_q <= 1'b0;
      end
    end
  end

  always_comb begin
    out_push  = push_sof || push_eof || out_rd_q;
    out_entry = '0;
    if (push_sof) begin
      out_entry.kind = BeatSof;
    end else if (push_eof) begin
      out_entry.kind = BeatEof;
    end else begin
      out_entry.kind                = BeatItem;
      out_entry.ion.x               = PosW'((pos_x + FitPosW'(OutPosHalf)) >>> OutPosShift);
      out_entry.ion.y               = PosW'((pos_y + FitPosW'(OutPosHalf)) >>> OutPosShift);
      out_entry.ion.species         = info_rd_data.species;
      out_entry.ion.best_score      = info_rd_data.best_score;
      out_entry.ion.margin          = info_rd_data.margin;
      out_entry.ion.scores          = info_rd_data.scores;
      out_entry.ion.flags.unfitted  = 1'b0;
      out_entry.ion.flags.converged = converged[rd_ion_q];
      out_entry.ion.flags.clipped   = clipped[rd_ion_q];
      out_entry.ion.flags.reserved  = 1'b0;
      out_entry.ion.motion          = motion;
    end
  end

  pxt_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_entry),
      .out_valid(out_fifo_valid),
      .out_ready(fit_track_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  always_comb begin
    fit_track_valid = out_fifo_valid;
    fit_track_beat.kind = out_head.kind;
    fit_track_beat.ion = out_head.ion;
    fit_track_beat.ctx = ctx_sof;
    if (out_head.kind == BeatEof) begin
      fit_track_beat.ctx = ctx_eof;
    end
  end

  assign out_pop = fit_track_valid && fit_track_ready;
  assign release_half = out_pop && (out_head.kind == BeatEof);

endmodule
